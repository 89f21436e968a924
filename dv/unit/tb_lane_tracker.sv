// ============================================================================
// tb_lane_tracker.sv : lane-time tracker unit testbench
// ============================================================================

`timescale 1ns / 1fs

module tb;
  import mtsu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam real CORE_PERIOD = 1.0e3 / 575.0;
  localparam real LANE_NOMINAL = 1.0e3 / 402.83203125;
  localparam int HIST = 4096;
  localparam int WATCHDOG = 2_000_000;

  // limits on the tracker's own error
  localparam real PHASE_RMS_MAX = 0.020;
  localparam real PHASE_ABS_MAX = 0.080;
  localparam real PERIOD_ABS_MAX = 2.0e-5;
  localparam int SETTLE_MARGIN = 16384;

  // ==========================================================================
  // Clocks and time base model
  // ==========================================================================

  logic                          clk;
  logic                          rst_n;
  logic            [   TB_W-1:0] tb_val;
  logic            [ RATE_W-1:0] rate;
  logic            [CYCLE_W-1:0] lane_gray;
  trk_cfg_t                      trk_cfg;
  trk_t                          trk;
  logic                          reacq;
  logic                          gray_jump;

  logic            [      127:0] e_model;
  logic            [      127:0] e_prev;
  realtime                       t_core;
  realtime                       t_core_prev;
  longint unsigned               cycle;

  real                           lane_period;
  real                           lane_phase;
  longint                        lane_index;
  logic            [CYCLE_W-1:0] lane_cnt;
  bit                            lane_stop;
  bit                            lane_hold_zero;
  int                            lane_jump;

  bit                            edge_pending;
  realtime                       edge_time;
  logic            [CYCLE_W-1:0] edge_cnt;

  logic            [      127:0] hist_base      [HIST];
  real                           hist_frac      [HIST];
  logic            [CYCLE_W-1:0] hist_cnt       [HIST];
  bit                            hist_ok        [HIST];

  initial begin
    clk = 1'b0;
    forever #(CORE_PERIOD / 2.0) clk = ~clk;
  end

  // E advances by the rate word at every core edge
  always @(posedge clk) begin
    real span;
    real share;
    e_prev      = e_model;
    e_model     = e_model + 128'(rate);
    t_core_prev = t_core;
    t_core      = $realtime;
    cycle       = cycle + 1;
    tb_val <= e_model[87:24];

    // interpolate the pending lane edge between the two core edges
    if (edge_pending) begin
      span                     = t_core - t_core_prev;
      share                    = (edge_time - t_core_prev) / span;
      hist_base[edge_cnt%HIST] = e_prev;
      hist_frac[edge_cnt%HIST] = share * real'(e_model - e_prev) / (2.0 ** 40);
      hist_cnt[edge_cnt%HIST]  = edge_cnt;
      hist_ok[edge_cnt%HIST]   = 1'b1;
      edge_pending             = 1'b0;
    end

    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Lane clock and counter
  // ==========================================================================

  initial begin
    lane_cnt  = '0;
    lane_gray = '0;
    forever begin
      realtime next;
      next = lane_phase + real'(lane_index) * lane_period;
      #(next - $realtime);
      lane_index = lane_index + 1;
      if (lane_hold_zero) begin
        lane_cnt = '0;
      end else if (!lane_stop) begin
        lane_cnt  = lane_cnt + CYCLE_W'(1 + lane_jump);
        lane_jump = 0;
        if (edge_pending) begin
          $fatal(1, "two lane edges within one core cycle");
        end
        edge_pending = 1'b1;
        edge_time    = $realtime;
        edge_cnt     = lane_cnt;
      end
      lane_gray <= lane_cnt ^ (lane_cnt >> 1);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  mtsu_lane_tracker u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .trk_cfg  (trk_cfg),
    .tb       (tb_val),
    .rate     (rate),
    .lane_gray(lane_gray),
    .trk      (trk),
    .reacq    (reacq),
    .gray_jump(gray_jump)
  );

  // ==========================================================================
  // Error measurement
  // ==========================================================================

  bit  measuring;
  int  n_meas;
  real sum_sq;
  real max_abs;
  real max_period;
  int  n_reacq;
  int  n_jump;
  int  n_fail;

  // ui follows a rate change after the multiply and output pipeline
  localparam int RATE_LATENCY = 16;
  longint unsigned rate_changed;

  function automatic real lane_period_e();
    return lane_period / CORE_PERIOD * real'(rate) / (2.0 ** 40);
  endfunction

  always @(negedge clk) begin
    if (reacq) n_reacq++;
    if (gray_jump) n_jump++;
    if (measuring) begin
      int           idx;
      real          err;
      real          perr;
      logic [127:0] diff;
      idx = int'(trk.c_last) % HIST;
      if (!trk.acquired || trk.degraded) begin
        $error("tracker not acquired or degraded while measuring (cycle %0d)", cycle);
        n_fail++;
      end else if (!hist_ok[idx] || hist_cnt[idx] != trk.c_last) begin
        $error("no lane edge recorded for count %0d", trk.c_last);
        n_fail++;
      end else begin
        diff = {40'd0, trk.t_last, 24'd0} - hist_base[idx];
        if (diff[127:63] != '0 && diff[127:63] != '1) begin
          err = 1.0e6;
        end else begin
          err = real'($signed(diff[63:0])) / (2.0 ** 40) - hist_frac[idx];
        end
        perr = real'(trk.ui) * 64.0 / (2.0 ** 40) - lane_period_e();
        n_meas++;
        sum_sq += err * err;
        if (err > max_abs) max_abs = err;
        if (-err > max_abs) max_abs = -err;
        if (cycle > rate_changed + RATE_LATENCY) begin
          if (perr > max_period) max_period = perr;
          if (-perr > max_period) max_period = -perr;
        end
      end
    end
  end

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic measure(input string label, input int n);
    real rms;
    n_meas     = 0;
    sum_sq     = 0.0;
    max_abs    = 0.0;
    max_period = 0.0;
    @(negedge clk);
    measuring = 1'b1;
    cycles(n);
    @(negedge clk);
    measuring = 1'b0;
    rms       = (n_meas > 0) ? $sqrt(sum_sq / real'(n_meas)) : 1.0e9;
    $display("%s: samples %0d, phase rms %.2f ps, max %.2f ps, period max %.3f fs", label, n_meas,
             rms * 1.0e3, max_abs * 1.0e3, max_period * 1.0e6);
    if (n_meas < n / 2) begin
      $error("%s: too few samples", label);
      n_fail++;
    end
    if (rms > PHASE_RMS_MAX || max_abs > PHASE_ABS_MAX) begin
      $error("%s: phase error out of limits", label);
      n_fail++;
    end
    if (max_period > PERIOD_ABS_MAX) begin
      $error("%s: period error out of limits", label);
      n_fail++;
    end
  endtask

  task automatic expect_acquired(input string label, input int limit);
    int waited;
    waited = 0;
    while (!trk.acquired && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!trk.acquired) begin
      $error("%s: not acquired after %0d cycles", label, limit);
      n_fail++;
    end else begin
      $display("%s: acquired after %0d cycles", label, waited);
    end
  endtask

  task automatic expect_drop(input string label, input int limit);
    int waited;
    waited = 0;
    while (trk.acquired && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (trk.acquired || !trk.degraded) begin
      $error("%s: acquisition not dropped within %0d cycles", label, limit);
      n_fail++;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int                seed;
    int                ppb;
    int                jumps;
    int                reacqs;
    logic [RATE_W-1:0] rate_fast;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("ppb=%d", ppb)) begin
      ppb = int'($urandom_range(200_000)) - 100_000;
    end

    // a lane at +ppm runs faster, so its period is shorter
    lane_period = LANE_NOMINAL / (1.0 + real'(ppb) * 1.0e-9);
    lane_phase  = 5.0 + real'($urandom_range(1_000_000)) * 1.0e-6 * lane_period;
    lane_index  = 0;
    $display("lane offset %0d ppb, phase %.6f ns", ppb, lane_phase);

    trk_cfg      = TRK_CFG_DEFAULT;
    rate         = RATE_NOMINAL;
    // start 200 us before a carry into the top time-base segment
    e_model      = {40'd0, 48'h1_0000_0000 - 48'd200_000 - 48'($urandom_range(4095)), 40'd0};
    e_model      = {e_model[127:40], 8'($urandom), 32'($urandom)};
    cycle        = 0;
    rate_changed = 0;
    measuring    = 1'b0;
    n_fail       = 0;
    rst_n        = 1'b0;
    tb_val       = '0;
    t_core       = 0.0;

    // reset, acquisition and the first fit
    cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (trk.acquired || !trk.degraded) begin
      $error("tracker status not cleared in the first cycle after reset");
      n_fail++;
    end
    expect_acquired("acquisition", 65536);
    if (cycle > 65536) begin
      $error("acquisition took longer than 65536 cycles");
      n_fail++;
    end
    cycles(65536 - int'(cycle));
    measure("locked", 40000);
    if (n_jump != 0 || n_reacq != 0) begin
      $error("restart or Gray jump without a cause");
      n_fail++;
    end

    // rate word change by 50 ppm
    reacqs    = n_reacq;
    rate_fast = rate + (rate / 20000);
    @(posedge clk);
    rate <= rate_fast;
    rate_changed = cycle;
    measure("rate +50 ppm", 40000);
    if (n_reacq != reacqs) begin
      $error("rate change restarted acquisition");
      n_fail++;
    end

    // Gray jump
    jumps     = n_jump;
    reacqs    = n_reacq;
    lane_jump = 6;
    cycles(16);
    if (n_jump != jumps + 1 || n_reacq != reacqs + 1) begin
      $error("Gray jump not flagged once with a restart");
      n_fail++;
    end
    expect_drop("gray jump", 16);
    expect_acquired("after jump", int'(trk_cfg.settle) + SETTLE_MARGIN);
    measure("after jump", 20000);

    // recovered clock stops for 100 us without a jump
    jumps     = n_jump;
    reacqs    = n_reacq;
    lane_stop = 1'b1;
    expect_drop("clock stop", 24);
    cycles(57500);
    if (trk.acquired || n_reacq != reacqs) begin
      $error("tracker reacquired while the lane clock was stopped");
      n_fail++;
    end
    lane_stop = 1'b0;
    cycles(16);
    if (n_reacq != reacqs + 1 || n_jump != jumps) begin
      $error("release after a stop must restart once without a Gray jump");
      n_fail++;
    end
    expect_acquired("after stop", int'(trk_cfg.settle) + SETTLE_MARGIN);
    measure("after stop", 20000);

    // lane held in reset for 100 us
    jumps          = n_jump;
    reacqs         = n_reacq;
    lane_hold_zero = 1'b1;
    expect_drop("lane reset", 24);
    cycles(57500);
    if (trk.acquired) begin
      $error("tracker acquired while the lane was held in reset");
      n_fail++;
    end
    lane_hold_zero = 1'b0;
    cycles(16);
    if (n_reacq < reacqs + 1) begin
      $error("lane reset release did not restart acquisition");
      n_fail++;
    end
    expect_acquired("after lane rst", int'(trk_cfg.settle) + SETTLE_MARGIN);
    measure("after lane rst", 20000);

    // core reset in mid-run
    cycles(1234);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(1);
    @(negedge clk);
    if (trk.acquired || !trk.degraded || reacq || gray_jump) begin
      $error("outputs not cleared in reset");
      n_fail++;
    end
    cycles(10);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (trk.acquired || !trk.degraded || reacq || gray_jump) begin
      $error("outputs not cleared in the first cycle after reset");
      n_fail++;
    end
    expect_acquired("after core rst", int'(trk_cfg.settle) + SETTLE_MARGIN);
    measure("after core rst", 20000);

    if (n_fail != 0) begin
      $fatal(1, "%0d checks failed", n_fail);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
