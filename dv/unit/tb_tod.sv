// ============================================================================
// tb_tod.sv : time-of-day counter unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import mtsu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam longint NS_SEC = 64'd1_000_000_000;
  localparam int WATCHDOG = 700_000;
  localparam int SKIP_AFTER = 200;

  // the unstepped counter starts 60 us before its own rollover
  localparam logic [NS_W-1:0] NS_START = 30'd999_940_000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                  clk;
  logic                  rst_n;
  tod_cfg_t              tod_cfg;
  logic                  step_valid;
  step_t                 step;
  logic                  zstep_req;
  tod_t                  tod;
  logic     [RATE_W-1:0] rate;
  logic                  pps_out;
  logic     [       7:0] pps_code;

  initial begin
    clk = 1'b0;
    forever #0.87 clk = ~clk;
  end

  mtsu_tod #(
    .NS_RESET(NS_START)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .tod_cfg   (tod_cfg),
    .step_valid(step_valid),
    .step      (step),
    .zstep_req (zstep_req),
    .tod       (tod),
    .rate      (rate),
    .pps_out   (pps_out),
    .pps_code  (pps_code)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Time of day must equal the time base plus the sum of the applied steps.
  // Steps are queued in request order and matched to epoch increments.
  longint                offset_ns;
  longint                step_queue      [$];
  int                    n_fail;
  longint unsigned       cycle;
  longint unsigned       last_step_cycle;
  int                    n_pps;
  int                    n_missing;

  tod_t                  prev;
  logic                  prev_pps;
  bit                    prev_ok;
  bit                    pend_rise;
  logic            [7:0] pend_code;
  bit                    high;
  longint                rise_tb;

  // the applied rate leads the published time base by RATE_LEAD cycles
  localparam int RATE_LEAD = 28;
  logic [RATE_W-1:0] rate_hist [RATE_LEAD+1];
  int                rate_seen;

  function automatic longint tod_ns(input tod_t t);
    return longint'(t.sec) * NS_SEC + longint'(t.ns);
  endfunction

  function automatic longint tb_ns(input tod_t t);
    return longint'(t.tb[TB_W-1:TB_FRAC_W]);
  endfunction

  task automatic fail(input string msg);
    $error("%s (cycle %0d)", msg, cycle);
    n_fail++;
  endtask

  always @(negedge clk) begin
    cycle++;
    if (cycle > longint'(WATCHDOG)) begin
      $fatal(1, "watchdog");
    end
    for (int i = RATE_LEAD; i > 0; i--) begin
      rate_hist[i] = rate_hist[i-1];
    end
    rate_hist[0] = rate;
    rate_seen    = rst_n ? rate_seen + 1 : 0;
    if (!rst_n) begin
      prev_ok   = 1'b0;
      high      = 1'b0;
      pend_rise = 1'b0;
      if (pps_out || tod != '0) fail("outputs not cleared in reset");
    end else if (tod.tb == '0) begin
      prev_ok = 1'b0;
    end else begin
      // epoch and offset
      if (prev_ok && tod.epoch != prev.epoch) begin
        if (tod.epoch != prev.epoch + 1'b1) fail("epoch skipped");
        if (step_queue.size() == 0) begin
          fail("epoch changed without a request");
        end else begin
          offset_ns += step_queue.pop_front();
        end
        last_step_cycle = cycle;
      end
      // increment against the applied rate, within the 16-bit truncation
      if (prev_ok && rate_seen > RATE_LEAD + 1) begin
        longint step_units;
        longint rate_units;
        step_units = longint'(tod.tb - prev.tb) <<< 24;
        rate_units = longint'(rate_hist[RATE_LEAD]);
        if (step_units - rate_units >= (64'sd1 <<< 24) || rate_units - step_units >= (64'sd1 <<< 24)) begin
          fail($sformatf("time base advanced by %0d, rate %0d", step_units, rate_units));
        end
      end

      if (tod_ns(tod) != tb_ns(tod) + offset_ns) begin
        fail($sformatf(
             "time of day %0d.%09d off the time base by %0d ns",
             tod.sec,
             tod.ns,
             tod_ns(
                 tod
             ) - tb_ns(
                 tod
             ) - offset_ns
             ));
      end
      if (tod.frac != tod.tb[TB_FRAC_W-1:0]) fail("fraction differs from the time base");
      if (tod.ns >= NS_PER_SEC) fail("nanoseconds out of range");
      if (prev_ok && tod.epoch == prev.epoch
          && {tod.sec, tod.ns, tod.frac} <= {prev.sec, prev.ns, prev.frac}) begin
        fail("time did not advance");
      end

      // PPS rise expected at prev when a tick falls in (prev, tod]
      if (prev_ok) begin
        longint p_ns;
        longint c_ns;
        longint tick;
        longint rem;
        int     code;
        p_ns = longint'(prev.ns);
        c_ns = longint'(tod.ns) + ((tod.sec != prev.sec) ? NS_SEC : 0);
        tick = (p_ns / longint'(tod_cfg.period) + 1) * longint'(tod_cfg.period);
        if (tod.epoch == prev.epoch && tick <= c_ns) begin
          rem  = (tick - p_ns) * 65536 - longint'(prev.frac);
          code = (tod_cfg.delay_step == 0) ? 255 : int'(rem / longint'(tod_cfg.delay_step));
          if (code > 255) code = 255;
          if (!pend_rise) begin
            if (cycle - last_step_cycle > longint'(SKIP_AFTER)) begin
              fail($sformatf("no PPS rise for tick %0d", tick));
            end else begin
              n_missing++;
            end
          end else if (pend_code != 8'(code)) begin
            fail($sformatf("PPS code %0d, expected %0d", pend_code, code));
          end
          n_pps++;
        end else if (pend_rise) begin
          fail("PPS rise without a tick");
        end
      end
      pend_rise = 1'b0;

      // pulse width, counted in whole nanoseconds of the time base
      if (pps_out && !prev_pps) begin
        pend_rise = 1'b1;
        pend_code = pps_code;
        high      = 1'b1;
        rise_tb   = tb_ns(tod);
      end else if (high) begin
        bit due;
        due = (tb_ns(tod) - rise_tb) >= longint'(tod_cfg.pps_width);
        if (due && pps_out) fail("PPS high past its width");
        if (!due && !pps_out) fail("PPS fell early");
        if (!pps_out) high = 1'b0;
      end

      prev    = tod;
      prev_ok = 1'b1;
    end
    prev_pps = pps_out;
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_step(input bit neg, input longint sec, input longint ns, input bit zero_too);
    @(negedge clk);
    step_valid = 1'b1;
    step.neg   = neg;
    step.sec   = SEC_W'(sec);
    step.ns    = NS_W'(ns);
    zstep_req  = zero_too;
    step_queue.push_back(neg ? -(sec * NS_SEC + ns) : (sec * NS_SEC + ns));
    @(negedge clk);
    step_valid = 1'b0;
    zstep_req  = 1'b0;
  endtask

  task automatic do_zero();
    @(negedge clk);
    zstep_req = 1'b1;
    step_queue.push_back(0);
    @(negedge clk);
    zstep_req = 1'b0;
  endtask

  task automatic check_rate(input logic [RATE_W-1:0] expect_rate);
    cycles(12);
    if (rate != expect_rate) fail($sformatf("applied rate %0d, expected %0d", rate, expect_rate));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int                  seed;
    logic   [RATE_W-1:0] lim;
    longint              t_now;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    tod_cfg           = TOD_CFG_DEFAULT;
    tod_cfg.period    = 30'd100_000;
    tod_cfg.pps_width = 30'd1_000;
    step_valid        = 1'b0;
    step              = '0;
    zstep_req         = 1'b0;
    offset_ns         = longint'(NS_START);
    n_fail            = 0;
    cycle             = 0;
    last_step_cycle   = 0;
    rst_n             = 1'b0;
    prev_pps          = 1'b0;
    high              = 1'b0;
    pend_rise         = 1'b0;
    cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (pps_out || tod != '0) fail("outputs not cleared in the first cycle after reset");

    // rate clamp
    lim = RATE_W'(tod_cfg.rate_limit);
    check_rate(tod_cfg.nominal);
    tod_cfg.rate = tod_cfg.nominal + lim + 44'd1000;
    check_rate(tod_cfg.nominal + lim);
    tod_cfg.rate = tod_cfg.nominal - lim - 44'd1;
    check_rate(tod_cfg.nominal - lim);
    tod_cfg.rate = tod_cfg.nominal + (lim >> 1);
    check_rate(tod_cfg.rate);
    tod_cfg.rate = tod_cfg.nominal + lim - 44'd1;
    check_rate(tod_cfg.rate);
    tod_cfg.rate = tod_cfg.nominal - lim + 44'd1;
    check_rate(tod_cfg.rate);

    // PPS and the unstepped rollover at the fast rate
    cycles(130_000);
    if (tod.sec != 48'd1) fail("unstepped seconds did not roll over");

    // step close to the end of a second, then the rollover
    t_now = tod_ns(tod);
    do_step(1'b0, 41, NS_SEC - 64'd2_000 - t_now % NS_SEC, 1'b0);
    cycles(4000);
    if (tod.sec < 48'd42) fail("seconds did not roll over");

    // negative steps with a borrow, a merged zero step, zero steps alone
    do_step(1'b1, 3, 999_999_999, 1'b1);
    cycles(300);
    do_step(1'b1, 0, 1, 1'b0);
    cycles(300);
    do_zero();
    cycles(300);
    repeat (8) begin
      bit     neg;
      longint s;
      longint n;
      neg = 1'($urandom);
      s   = longint'($urandom_range(5));
      n   = longint'($urandom_range(999_999_999));
      if (neg && tod_ns(tod) < (s + 2) * NS_SEC) neg = 1'b0;
      do_step(neg, s, n, 1'($urandom));
      cycles(int'($urandom_range(3000, 300)));
    end
    tod_cfg.rate = tod_cfg.nominal;
    cycles(140_000);

    // core reset in mid-run
    @(posedge clk);
    #0.2 rst_n = 1'b0;
    cycles(3);
    @(negedge clk);
    rst_n     = 1'b1;
    offset_ns = longint'(NS_START);
    step_queue.delete();
    last_step_cycle = cycle;
    @(negedge clk);
    if (pps_out || tod != '0) fail("outputs not cleared in the first cycle after reset");
    cycles(110_000);

    if (step_queue.size() != 0) fail("a step was never applied");
    $display("PPS ticks checked %0d, skipped after a step %0d", n_pps, n_missing);
    if (n_pps < 4) fail("too few PPS ticks");
    if (n_fail != 0) begin
      $fatal(1, "%0d checks failed", n_fail);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
