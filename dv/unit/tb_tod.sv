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
  localparam int WATCHDOG = 1_500_000;
  localparam int SKIP_AFTER = 200;

  // core edges from the one that samples a nonzero step request to the one
  // after which the stepped time appears
  localparam int STEP_LATENCY = 58;

  // cycles from the landing of a step to the edge before its first tick
  localparam int LEADS[4] = '{1, 50, 150, 250};

  // Tick searches of the PPS output, in edges from the one that samples the
  // request: a later search within REPLACE edges replaces one that is not
  // for a step, and a period change waits STEP_HOLD edges after a step.
  localparam int REPLACE = 33;
  localparam int STEP_HOLD = 42;

  // edges from the one that samples a PPS_WIDTH change to the first rise
  // that takes it
  localparam int WIDTH_LEAD = 13;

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
  logic            [7:0] prev_code;
  bit                    prev_ok;
  bit                    ref_high;
  longint                ref_fall_tb;
  longint                last_rise_cycle;
  longint                last_rise_tick;
  longint unsigned       reset_cycle;
  int                    n_fall;
  bit                    case_mode;
  bit                    pps_model_off;

  // Period and width in force at the PPS output, from the rules of the
  // specification. Edge E is the one that samples the inputs, and ToD(E)
  // is seen at the following falling edge.
  typedef struct {
    longint start;
    longint period;
    bit     for_step;
  } search_t;

  search_t searches     [$];
  longint  model_edge;
  longint  model_period;
  longint  last_period;
  longint  step_start;
  longint  width_edges  [$];
  longint  width_values [$];

  function automatic longint width_for_rise(input longint rise_edge);
    longint width;
    width = width_values[0];
    foreach (width_edges[i]) begin
      if (width_edges[i] <= rise_edge - WIDTH_LEAD) width = width_values[i];
    end
    return width;
  endfunction

  // searches that land by edge n set the period in force there
  function automatic longint period_at(input longint n);
    while (searches.size() != 0 && searches[0].start + STEP_LATENCY <= n) begin
      model_period = searches[0].period;
      void'(searches.pop_front());
    end
    return model_period;
  endfunction

  task automatic start_search(input longint start, input bit for_step);
    search_t kept[$];
    foreach (searches[i]) begin
      if (searches[i].for_step || searches[i].start + REPLACE < start) kept.push_back(searches[i]);
    end
    kept.push_back('{start, longint'(tod_cfg.period), for_step});
    searches    = kept;
    last_period = longint'(tod_cfg.period);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      searches.delete();
      model_period = longint'(tod_cfg.period);
      last_period  = longint'(tod_cfg.period);
      step_start   = -1000;
      width_edges  = '{-1000};
      width_values = '{longint'(tod_cfg.pps_width)};
    end else begin
      if (step_valid) begin
        start_search(model_edge, 1'b1);
        step_start = model_edge;
      end else if (longint'(tod_cfg.period) != last_period
                   && !(model_edge > step_start && model_edge <= step_start + STEP_HOLD)) begin
        start_search(model_edge, 1'b0);
      end
      if (longint'(tod_cfg.pps_width) != width_values[$]) begin
        width_edges.push_back(model_edge);
        width_values.push_back(longint'(tod_cfg.pps_width));
      end
    end
    model_edge++;
  end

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

  // Edge n is prev and edge n + 1 is now. The time of day reaches prev
  // plus the time-base advance by the rate alone, so a tick in between
  // gives a rise at prev unless the pulse is still high.
  task automatic check_pps(input tod_t p, input tod_t now, input logic seen, input logic [7:0] code_seen,
                           input longint p_edge);
    longint p_ns;
    longint period;
    longint reach;
    longint tick;
    longint rem;
    int     code;
    bit     fall;
    bit     rise;
    bit     expect_high;

    p_ns   = longint'(p.ns);
    period = period_at(p_edge);
    reach  = p_ns + tb_ns(now) - tb_ns(p);
    tick   = (p_ns / period + 1) * period;
    fall  = ref_high && tb_ns(p) < ref_fall_tb && ref_fall_tb <= tb_ns(now);
    rise  = (tick <= reach) && (!ref_high || fall);

    // the window after the reset release
    if (cycle - reset_cycle <= longint'(SKIP_AFTER) && rise && !seen) begin
      n_missing++;
      return;
    end

    expect_high = rise || (ref_high && !fall);
    if (rise) begin
      rem  = (tick - p_ns) * 65536 - longint'(p.frac);
      code = (tod_cfg.delay_step == 0) ? 255 : int'(rem / longint'(tod_cfg.delay_step));
      if (code > 255) code = 255;
      if (!seen) begin
        fail($sformatf("no PPS rise for tick %0d.%09d", p.sec, tick));
      end else if (code_seen != 8'(code)) begin
        fail($sformatf("PPS code %0d, expected %0d", code_seen, code));
      end
      ref_fall_tb     = tb_ns(p) + (tick - p_ns) + width_for_rise(p_edge);
      last_rise_cycle = cycle;
      last_rise_tick  = tick;
      n_pps++;
    end else if (fall) begin
      n_fall++;
    end
    if (!rise && seen != expect_high) begin
      fail(seen ? "PPS high without a tick or past its width" : "PPS low inside its width");
    end
    ref_high = expect_high;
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
      prev_ok     = 1'b0;
      ref_high    = 1'b0;
      reset_cycle = cycle;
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

      // PPS at prev from the ticks in (prev, prev + rate] and the width
      // counted on the time base from the tick
      if (prev_ok && !pps_model_off) begin
        check_pps(prev, tod, prev_pps, prev_code, model_edge - 2);
      end

      prev    = tod;
      prev_ok = 1'b1;
    end
    prev_pps  = pps_out;
    prev_code = pps_code;
  end

  // ==========================================================================
  // Step latency and rises, counted in core edges
  // ==========================================================================

  longint          edge_count;
  longint          issue_edge;
  longint          land_edge;
  longint          rise_edge;
  logic   [15:0]   epoch_seen;
  logic            pps_seen;
  bit              issue_open;
  bit              zero_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen <= '0;
      pps_seen   <= 1'b0;
    end else begin
      if (tod.epoch != epoch_seen) begin
        land_edge = edge_count - 1;
        if (issue_open && !case_mode && land_edge - issue_edge != STEP_LATENCY) begin
          fail($sformatf("step landed %0d edges after its request, expected %0d", land_edge - issue_edge,
                         STEP_LATENCY));
        end
        if (zero_open) begin
          $display("zero-size step alone landed %0d edges after its request", land_edge - issue_edge);
        end
        issue_open = 1'b0;
        zero_open  = 1'b0;
      end
      if (pps_out && !pps_seen) begin
        rise_edge = edge_count - 1;
      end
      epoch_seen <= tod.epoch;
      pps_seen   <= pps_out;
    end
    if (step_valid) begin
      issue_edge = edge_count;
      issue_open = 1'b1;
    end else if (zstep_req && !issue_open) begin
      issue_edge = edge_count;
      zero_open  = 1'b1;
    end
    edge_count++;
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_step(input bit neg, input longint sec, input longint ns, input bit zero_too);
    @(negedge clk);
    drive_step(neg, sec, ns, zero_too);
  endtask

  // one cycle of step request, from the falling edge the caller stands on
  task automatic drive_step(input bit neg, input longint sec, input longint ns, input bit zero_too);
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

  // A step timed from the current time so that the stepped time lands lead
  // cycles before the tick at_tick (ns since second zero), at the nominal
  // rate. The tick then falls in the middle of a cycle.
  task automatic aimed_step(input string name, input longint at_tick, input int lead);
    longint r16;
    longint now16;
    longint land16;
    longint target16;
    longint delta;
    longint issue;
    bit     neg;

    r16 = longint'(tod_cfg.nominal >> (RATE_FRAC_W - 16));
    @(negedge clk);
    now16    = tod_ns(tod) * 65536 + longint'(tod.frac);
    land16   = now16 + longint'(STEP_LATENCY + 1) * r16;
    target16 = at_tick * 65536 - longint'(lead) * r16 + r16 / 2;
    delta    = (target16 - land16 + 32768) >>> 16;
    neg      = (delta < 0);
    if (neg) delta = -delta;
    drive_step(neg, delta / NS_SEC, delta % NS_SEC, 1'b0);
    issue = issue_edge;
    cycles(STEP_LATENCY + lead + 20);
    if (rise_edge - issue - STEP_LATENCY != longint'(lead - 1)) begin
      fail($sformatf("%s: rise %0d edges after the landing, expected %0d", name,
                     rise_edge - issue - STEP_LATENCY, lead - 1));
    end else begin
      $display("%s: %s%0d ns, rise on edge %0d of the new time", name, neg ? "-" : "+", delta, lead - 1);
    end
    cycles(1500);
  endtask

  // a step with its stepped time given in whole nanoseconds
  task automatic step_to(input longint target);
    longint delta;
    bit     neg;
    @(negedge clk);
    delta = target - tod_ns(tod) - longint'(STEP_LATENCY + 1) * 2;
    neg   = (delta < 0);
    if (neg) delta = -delta;
    do_step(neg, delta / NS_SEC, delta % NS_SEC, 1'b0);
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
  // Directed cases
  // ==========================================================================

  // Steps in request order with the edge that sampled each, for a latency
  // check that holds with two steps in flight
  longint case_issue   [$];
  longint case_latency [$];
  longint case_edge;

  // Rise grid: from ToD grid_from on, every rise must come on the last edge
  // before a whole multiple of grid_period, and every such tick must rise.
  bit     grid_on;
  longint grid_period;
  longint grid_from;
  longint grid_next;
  int     grid_rises;
  longint rise_tod16;
  longint rise_count;

  // Pulse width on the time base, from the tick to the first instant at or
  // after the fall edge's time base plus the rate
  longint pulse_tick_tb16;
  longint pulse_width16;
  longint pulse_fall_count;

  function automatic longint tod16(input tod_t t);
    return tod_ns(t) * 65536 + longint'(t.frac);
  endfunction

  function automatic longint tb16(input tod_t t);
    return longint'(t.tb);
  endfunction

  function automatic longint rate16();
    return longint'(rate >> (RATE_FRAC_W - 16));
  endfunction

  always @(posedge clk) begin
    if (rst_n && case_mode) begin
      if (step_valid) begin
        case_issue.push_back(case_edge);
      end
      if (tod.epoch != epoch_seen && case_issue.size() != 0) begin
        case_latency.push_back(case_edge - 1 - case_issue.pop_front());
      end

      // rise on the previous edge, with that edge's time of day
      if (pps_out && !pps_seen) begin
        longint tick;
        longint remain;
        rise_tod16 = tod16(tod);
        rise_count++;
        if (grid_on && rise_tod16 >= grid_from * 65536) begin
          tick   = (tod_ns(tod) / grid_period + 1) * grid_period;
          remain = tick * 65536 - rise_tod16;
          if (remain > rate16() + 1) begin
            fail($sformatf("PPS rose at ToD %0d.%09d, %0d ns past a whole multiple of the period %0d ns",
                           tod.sec, tod.ns, tod_ns(tod) % grid_period, grid_period));
          end else begin
            grid_rises++;
            if (tick >= grid_next) grid_next = tick + grid_period;
          end
        end
        pulse_tick_tb16 = tb16(tod) + ((tod_ns(tod) / longint'(tod_cfg.period) + 1) * longint'(tod_cfg.period)) *
            65536 - rise_tod16;
      end
      if (!pps_out && pps_seen) begin
        pulse_width16 = tb16(tod) + rate16() - pulse_tick_tb16;
        pulse_fall_count++;
      end

      // a tick of the grid passed with no rise
      if (grid_on && tod_ns(tod) >= grid_from && tod16(tod) > grid_next * 65536 + 2 * rate16()) begin
        fail($sformatf("no PPS rise for the tick at ToD %0d.%09d", grid_next / NS_SEC, grid_next % NS_SEC));
        grid_next += grid_period;
      end
    end
    case_edge++;
  end

  task automatic start_grid(input longint period, input longint from);
    grid_period = period;
    grid_from   = from;
    grid_next   = (from / period + 1) * period;
    grid_rises  = 0;
    grid_on     = 1'b1;
  endtask

  task automatic case_release();
    cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // one-cycle step request at the next edge, queued for the model
  task automatic case_step(input longint ns);
    drive_step(1'b0, 0, ns, 1'b0);
  endtask

  task automatic wait_tod(input longint target);
    while (tod_ns(tod) < target) @(negedge clk);
  endtask

  task automatic wait_rise();
    longint seen;
    seen = rise_count;
    while (rise_count == seen) @(negedge clk);
  endtask

  // A step in the fourth cycle after the release and a second one as soon
  // as BUSY allows, 65 cycles after the first pulse. Both land at the step
  // latency, the first while the first tick search is still running.
  task automatic case_second_step();
    tod_cfg.period    = 30'd10_000;
    tod_cfg.pps_width = 30'd1_000;
    case_release();
    repeat (3) @(negedge clk);
    case_step(3_000);
    repeat (63) @(negedge clk);
    if (case_latency.size() == 0) begin
      fail("first step not landed when BUSY clears, 64 cycles after its request");
    end
    @(negedge clk);
    case_step(1_000);
    cycles(400);

    // BUSY clears 64 cycles after a pulse, and a read from then on sees the
    // stepped time. The second step comes with no other step in progress.
    if (case_latency.size() != 2) begin
      fail($sformatf("%0d of 2 steps landed", case_latency.size()));
    end else begin
      if (case_latency[0] != STEP_LATENCY) begin
        fail($sformatf("first step landed %0d edges after its request, expected %0d", case_latency[0],
                       STEP_LATENCY));
      end
      if (case_latency[1] != STEP_LATENCY) begin
        fail($sformatf("second step landed %0d edges after its request, expected %0d", case_latency[1],
                       STEP_LATENCY));
      end
    end
    start_grid(longint'(tod_cfg.period), tod_ns(tod));
    cycles(40_000);
    if (grid_rises < 6) fail($sformatf("%0d PPS rises on the period grid", grid_rises));
  endtask

  // REF_PERIOD changed so that a tick lies in the cycle of edge n. The
  // change is sampled at the next edge E, and n is E + after.
  task automatic aimed_period(input longint period, input longint tick, input int after);
    while (tod16(tod) + longint'(after + 2) * rate16() < tick * 65536) @(negedge clk);
    tod_cfg.period = 30'(period);
    while (tod_ns(tod) < tick + 2_000) @(negedge clk);
  endtask

  // A step timed so that the stepped time has a tick in the cycle of edge n,
  // then a REF_PERIOD change sampled hold edges after the step. Edge n is E
  // + after, E being the edge that samples the step.
  task automatic aimed_step_period(input longint period, input longint tick, input int after, input int hold);
    longint delta;
    bit     neg;
    @(negedge clk);
    delta = (tick * 65536 - longint'(after + 1) * rate16() - rate16() / 2 - tod16(tod) + 32768) >>> 16;
    neg   = (delta < 0);
    if (neg) delta = -delta;
    drive_step(neg, delta / NS_SEC, delta % NS_SEC, 1'b0);
    repeat (hold - 1) @(negedge clk);
    tod_cfg.period = 30'(period);
    while (tod_ns(tod) < tick + 2_000) @(negedge clk);
  endtask

  // REF_PERIOD changed while the output runs, alone or during a step's
  // search for its first tick. The model gives the period of every edge from
  // the rules of the specification. The aimed changes put a tick of the new
  // period on the first edge of its landing and one of the old period on the
  // last edge before it, for a change alone and for one that waits for a
  // step.
  task automatic case_period_change(input bit with_step);
    longint apply_tod;
    longint base;
    tod_cfg.period    = 30'd200_000;
    tod_cfg.pps_width = 30'd1_000;
    case_release();
    if (with_step) begin
      cycles(300);
      case_step(3_000);
      repeat (29) @(negedge clk);
    end else begin
      wait_tod(64'd1_000_250_000);
    end
    tod_cfg.period = 30'd500_000;
    wait_rise();
    apply_tod = rise_tod16 / 65536;
    if ((apply_tod / 200_000 + 1) * 200_000 - apply_tod > 2 && (apply_tod / 500_000 + 1) * 500_000 - apply_tod > 2)
        begin
      fail($sformatf("first PPS rise after the change at ToD %0d.%09d, on neither period", apply_tod / NS_SEC,
                     apply_tod % NS_SEC));
    end
    apply_tod += 2;
    start_grid(500_000, apply_tod);
    wait_tod((apply_tod / 500_000 + 1) * 500_000 + 2_000);
    if (grid_rises < 1) fail($sformatf("%0d PPS rises on the new period grid", grid_rises));
    grid_on = 1'b0;

    // Ticks of 200 us that are not ticks of 500 us, and the reverse. Ticks
    // fall on edges at the nominal rate, so a step of 1 ns first moves them
    // into the middle of a cycle.
    if (!with_step) begin
      case_step(1);
      cycles(200);
    end
    base = tod_ns(tod) / 1_000_000 * 1_000_000;
    if (with_step) begin
      aimed_step_period(200_000, base + 400_000, STEP_LATENCY + STEP_HOLD + 1, 10);
      cycles(100);
      aimed_step_period(500_000, base + 1_800_000, STEP_LATENCY + STEP_HOLD, 20);
    end else begin
      aimed_period(200_000, base + 200_000, STEP_LATENCY);
      aimed_period(500_000, base + 400_000, STEP_LATENCY - 1);
    end
    cycles(2_000);
    $display("%0d PPS rises checked against the model", n_pps);
  endtask

  // PPS_WIDTH lowered 24 ns before a tick, about 13 cycles before its rise.
  // The pulse must last one of the two widths, and the model gives which.
  task automatic case_width_change();
    longint width16;
    tod_cfg.period    = 30'd1_000_000;
    tod_cfg.pps_width = 30'd100_000;
    case_release();
    wait_tod(64'd1_000_000_000 - 64'd24);
    tod_cfg.pps_width = 30'd20;
    while (pulse_fall_count == 0 && tod_ns(tod) < 64'd1_000_200_000) @(negedge clk);

    // whole nanoseconds, as the time base is counted
    width16 = pulse_width16;
    if (pulse_fall_count == 0) begin
      fail("pulse never fell");
    end else if ((width16 < 100_000 * 65536 - 65536 || width16 > 100_000 * 65536 + rate16() + 65536)
                 && (width16 < 20 * 65536 - 65536 || width16 > 20 * 65536 + rate16() + 65536)) begin
      fail($sformatf("PPS pulse lasted %0d ns, expected 100000 or 20 ns", width16 / 65536));
    end else begin
      $display("pulse lasted %0d ns", width16 / 65536);
    end
    cycles(100);
  endtask

  task automatic run_case(input string name);
    case_mode = 1'b1;
    case (name)
      "second_step":        case_second_step();
      "period_change":      case_period_change(1'b0);
      "period_change_step": case_period_change(1'b1);
      "width_change":       case_width_change();
      default:              fail($sformatf("unknown case %s", name));
    endcase
    if (step_queue.size() != 0) fail("a step was never applied");

    // A failing case ends with $finish, so its coverage data is still written.
    if (n_fail != 0) begin
      $display("TEST FAILED: %0d checks failed", n_fail);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int                  seed;
    logic   [RATE_W-1:0] lim;
    longint              t_now;
    string               case_name;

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
    prev_code         = '0;
    ref_high          = 1'b0;
    n_fall            = 0;
    if ($value$plusargs("case=%s", case_name)) begin
      run_case(case_name);
    end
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

    // steps landing just before a tick of the new time
    step_to(longint'(tod.sec) * NS_SEC + 64'd500_000_000);
    cycles(2000);
    foreach (LEADS[i]) begin
      longint base;
      base = tod_ns(tod) / longint'(tod_cfg.period) * longint'(tod_cfg.period);
      aimed_step($sformatf("forward, lead %0d", LEADS[i]), base + 3 * longint'(tod_cfg.period), LEADS[i]);
    end
    foreach (LEADS[i]) begin
      longint base;
      base = tod_ns(tod) / longint'(tod_cfg.period) * longint'(tod_cfg.period);
      aimed_step($sformatf("back over a tick, lead %0d", LEADS[i]), base, LEADS[i]);
    end
    foreach (LEADS[i]) begin
      aimed_step($sformatf("forward with carry, lead %0d", LEADS[i]),
                 (longint'(tod.sec) + 1) * NS_SEC + longint'(tod_cfg.period), LEADS[i]);
      aimed_step($sformatf("back with borrow, lead %0d", LEADS[i]),
                 longint'(tod.sec) * NS_SEC - longint'(tod_cfg.period), LEADS[i]);
    end
    aimed_step("forward to the second", (longint'(tod.sec) + 1) * NS_SEC, 50);
    aimed_step("back to the second", longint'(tod.sec) * NS_SEC, 150);

    // over ticks, onto a tick, and back over a tick inside the pulse
    step_to(tod_ns(tod) + 5 * longint'(tod_cfg.period) / 2);
    cycles(2000);
    step_to((tod_ns(tod) / longint'(tod_cfg.period) + 2) * longint'(tod_cfg.period));
    cycles(2000);
    while (!pps_out) cycles(1);
    cycles(20);
    do_step(1'b1, 0, 64'd200 + 64'd2 * (STEP_LATENCY + 1), 1'b0);
    cycles(STEP_LATENCY + 1200);

    // A period change takes effect at a step. Each change is made just
    // after a pulse, so no tick of either period falls before the step.
    while (!pps_out) cycles(1);
    while (pps_out) cycles(1);
    tod_cfg.period = 30'd10_000;
    aimed_step("shorter period, lead 50", (tod_ns(tod) / 10_000 + 3) * 10_000, 50);
    cycles(20_000);
    while (!pps_out) cycles(1);
    while (pps_out) cycles(1);
    tod_cfg.period = 30'd100_000;
    aimed_step("period restored, lead 150", (tod_ns(tod) / 100_000 + 2) * 100_000, 150);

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
