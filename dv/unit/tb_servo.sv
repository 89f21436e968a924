// ============================================================================
// tb_servo.sv : servo unit testbench against the C model
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import mtsu_pkg::*;

  // ==========================================================================
  // Model imports
  // ==========================================================================

  import "DPI-C" function void mtsu_servo_model_reset();
  import "DPI-C" function void mtsu_servo_model_config(
    input int en,
    input int src,
    input longint kp,
    input longint ki,
    input longint slope_gain,
    input longint step_thresh,
    input int step_count,
    input longint outlier_thresh,
    input int outlier_count,
    input longint interval,
    input longint holdover,
    input longint rate_limit,
    input longint tb_now
  );
  import "DPI-C" function int mtsu_servo_model_sample(
    input int src,
    input longint offset,
    input longint tb,
    input longint tb_now
  );
  import "DPI-C" function int mtsu_servo_model_poll(input longint tb_now);
  import "DPI-C" function void mtsu_servo_model_sw_step(input longint tb_now);
  import "DPI-C" function void mtsu_servo_model_ref_period(input longint period_ns);
  import "DPI-C" function int mtsu_servo_model_pending();
  import "DPI-C" function int mtsu_servo_model_check(
    input int kind,
    input longint freq,
    input longint adj,
    input longint offset,
    input int hold_leave
  );
  import "DPI-C" function int mtsu_servo_model_check_step(
    input int neg,
    input longint sec,
    input longint ns
  );
  import "DPI-C" function int mtsu_servo_model_kind();
  import "DPI-C" function real mtsu_servo_model_freq();
  import "DPI-C" function real mtsu_servo_model_adj();
  import "DPI-C" function longint mtsu_servo_model_step_ns();
  import "DPI-C" function int mtsu_servo_model_step_run();
  import "DPI-C" function int mtsu_servo_model_outlier_run();
  import "DPI-C" function void mtsu_servo_model_ref_set(
    input real t_ns,
    input real ref_ns,
    input real ppm,
    input real noise_ns,
    input int  seed
  );
  import "DPI-C" function real mtsu_servo_model_ref_noise();

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam real PERIOD_NS = 1000.0 / 575.0;
  localparam real TWO_40 = 1099511627776.0;
  localparam int WATCHDOG = 3_000_000;
  localparam int UPDATE_WAIT = 300;
  localparam int HOLD_SLACK = 64;
  localparam int LANDING_EDGES = 59;
  localparam int STALE_WAIT = 16;
  localparam int ACC_W = TB_W + 24;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                     clk;
  logic                     rst_n;
  servo_cfg_t               cfg;
  logic        [  NS_W-1:0] ref_period;
  logic        [RATE_W-1:0] nominal;
  logic        [      31:0] rate_limit;
  tod_t                     tod;
  logic                     pps_smp_valid;
  ref_sample_t              pps_smp;
  logic                     pps_smp_ready;
  logic                     mbx_smp_valid;
  ref_sample_t              mbx_smp;
  logic                     mbx_smp_ready;
  logic                     sw_step;
  logic                     step_req;
  step_t                    step;
  logic                     step_ack;
  logic        [RATE_W-1:0] rate;
  servo_stat_t              stat;
  servo_evt_t               evt;

  initial begin
    clk = 1'b0;
    forever #(PERIOD_NS / 2.0) clk = ~clk;
  end

  mtsu_servo u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .nominal      (nominal),
      .rate_limit   (rate_limit),
      .period       (ref_period),
      .tod          (tod),
      .pps_smp_valid(pps_smp_valid),
      .pps_smp      (pps_smp),
      .pps_smp_ready(pps_smp_ready),
      .mbx_smp_valid(mbx_smp_valid),
      .mbx_smp      (mbx_smp),
      .mbx_smp_ready(mbx_smp_ready),
      .sw_step      (sw_step),
      .step_req     (step_req),
      .step         (step),
      .step_ack     (step_ack),
      .rate         (rate),
      .stat         (stat),
      .evt          (evt)
  );

  // ==========================================================================
  // Time base
  // ==========================================================================

  // The time base counts the nominal rate from reset. Jumps are added from
  // the stimulus, so the longest update interval takes few cycles.
  logic [ACC_W-1:0] tb_count;
  logic [ACC_W-1:0] tb_jump;
  longint unsigned cycle = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_count <= '0;
      tod      <= '0;
    end else begin
      logic [ACC_W-1:0] acc;
      logic [     47:0] whole_ns;

      acc = tb_count + ACC_W'(nominal) + tb_jump;
      whole_ns = acc[ACC_W-1:40];
      tb_count <= tb_count + ACC_W'(nominal);
      tod.tb <= acc[ACC_W-1:24];
      tod.sec <= SEC_W'(whole_ns / 48'd1_000_000_000);
      tod.ns <= NS_W'(whole_ns % 48'd1_000_000_000);
      tod.frac <= acc[39:24];
      tod.epoch <= '0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic longint tb_now();
    return longint'(tod.tb);
  endfunction

  // ==========================================================================
  // Checks against the model
  // ==========================================================================

  int                          errors;
  int                          updates_seen;
  int                          updates_expected;
  int                          kinds               [4];
  int                          clamps;
  int                          hold_enters;
  int                          hold_leaves;
  int                          steps_checked;
  longint unsigned             model_hold_cycle;
  longint unsigned             rtl_hold_cycle;
  bit                          model_hold_pending;
  bit                          rtl_hold_pending;
  bit                          step_expected;
  longint unsigned             step_expected_cycle;
  longint unsigned             pending_since;
  int                          ready_in_reset;
  int                          adj_stable;
  int                          en_stable;
  logic            [ADJ_W-1:0] adj_prev;
  logic                        en_prev;
  servo_cfg_t                  cfg_seen;
  logic            [ NS_W-1:0] period_seen;
  logic            [     31:0] limit_seen;
  logic            [ADJ_W-1:0] freq_at_hold;
  bit                          in_holdover;

  // step landing and stale samples by the rule of the specification
  bit                          rule_flight;
  longint unsigned             step_seen_cycle;
  logic            [ TB_W-1:0] rule_landing;
  bit                          rule_landing_valid;
  bit                          last_take_stale;
  int                          stale_expected;
  int                          stale_seen;
  bit                          sw_step_since_take;
  bit                          cancel_expected;
  logic                        step_req_prev;
  int                          step_rises;

  function automatic void fail(string msg);
    errors++;
    $display("%0t ERROR: %s", $realtime, msg);
  endfunction

  function automatic real ppm_of(logic [ADJ_W-1:0] value);
    return real'($signed(value)) / real'(nominal) * 1e6;
  endfunction

  function automatic void tell_config();
    mtsu_servo_model_ref_period(longint'(ref_period));
    void'(mtsu_servo_model_config(
        int'(cfg.en),
        int'(cfg.src),
        longint'(cfg.kp),
        longint'(cfg.ki),
        longint'(cfg.slope_gain),
        longint'(cfg.step_thresh),
        int'(cfg.step_count),
        longint'(cfg.outlier_thresh),
        int'(cfg.outlier_count),
        longint'(cfg.interval),
        longint'(cfg.holdover),
        longint'(rate_limit),
        tb_now()
    ));
  endfunction

  // A sample of the selected source is stale when it is taken before the
  // landing of the last step, or later with a time base before it.
  function automatic bit rule_stale(input int src, input logic [TB_W-1:0] smp_tb);
    logic [TB_W-1:0] distance = smp_tb - rule_landing;

    if (!cfg.en || src != int'(cfg.src)) begin
      return 1'b0;
    end
    return rule_flight || (rule_landing_valid && distance[TB_W-1]);
  endfunction

  function automatic void take_sample(input int src, input logic [SOFS_W-1:0] offset,
                                      input logic [TB_W-1:0] smp_tb);
    last_take_stale = rule_stale(src, smp_tb);
    if (last_take_stale) begin
      stale_expected++;
      return;
    end
    if (cfg.en && src == int'(cfg.src)) begin
      sw_step_since_take = 1'b0;
      cancel_expected    = 1'b0;
    end
    void'(mtsu_servo_model_sample(src, longint'(offset), longint'(smp_tb), tb_now()));
  endfunction

  function automatic void check_update();
    int  bad;
    real adj_model;

    bad = mtsu_servo_model_check(
        int'(evt.kind),
        longint'($signed(
            stat.freq
        )),
        longint'($signed(
            stat.adj
        )),
        longint'($signed(
            stat.offset
        )),
        int'(evt.hold_leave)
    );
    if (bad != 0) begin
      fail($sformatf(
           {
             "update %0d: bad %h, kind %0d model %0d, F %0d model %.0f, ",
             "adj %0d model %.0f, offset %h, hold_leave %0d"
           },
           kinds[0] + kinds[1] + kinds[2] + kinds[3],
           bad,
           evt.kind,
           mtsu_servo_model_kind(),
           $signed(
               stat.freq
           ),
           mtsu_servo_model_freq(),
           $signed(
               stat.adj
           ),
           mtsu_servo_model_adj(),
           stat.offset,
           evt.hold_leave
           ));
      return;
    end
    kinds[evt.kind]++;
    updates_seen++;
    adj_model = mtsu_servo_model_adj();
    if (adj_model == real'(rate_limit) || adj_model == -real'(rate_limit)) begin
      clamps++;
    end
    if (evt.hold_leave) begin
      hold_leaves++;
    end

    // run counts and state after the decision
    if (evt.kind == UPD_STEP_COUNT && (int'(stat.step_run) != mtsu_servo_model_step_run() ||
                                       stat.state != SRV_STEP_RUN)) begin
      fail($sformatf(
           "step count update: run %0d state %0d, model run %0d",
           stat.step_run,
           stat.state,
           mtsu_servo_model_step_run()
           ));
    end
    if (evt.kind == UPD_REJECT && int'(stat.outlier_run) != mtsu_servo_model_outlier_run()) begin
      fail($sformatf(
           "rejected sample: outlier run %0d, model %0d",
           stat.outlier_run,
           mtsu_servo_model_outlier_run()
           ));
    end
    if ((evt.kind == UPD_PI || evt.kind == UPD_REJECT) && stat.state != SRV_TRACK) begin
      fail($sformatf("state %0d after a PI update or rejection", stat.state));
    end
    if (evt.kind == UPD_STEP && sw_step_since_take) begin
      cancel_expected = 1'b1;
    end else if (evt.kind == UPD_STEP) begin
      step_expected = 1'b1;
      step_expected_cycle = cycle;
    end
  endfunction

  function automatic void check_step();
    longint amount = longint'(step.sec) * 64'd1_000_000_000 + longint'(step.ns);
    longint signed_amount = step.neg ? -amount : amount;

    steps_checked++;
    if (mtsu_servo_model_check_step(
            int'(step.neg), longint'(step.sec), longint'(step.ns)
        ) != 0) begin
      fail($sformatf("step %0d ns, model %0d ns", signed_amount, mtsu_servo_model_step_ns()));
    end else if (signed_amount != mtsu_servo_model_step_ns()) begin
      // Rounding is exact in the loop description, tighter than the model bound.
      fail($sformatf(
           "step %0d ns is not the model's %0d ns rounded with ties away from zero",
           signed_amount,
           mtsu_servo_model_step_ns()
           ));
    end
    if (step.ns >= NS_PER_SEC || step.sec > 2) begin
      fail($sformatf("step fields out of range: %0d s %0d ns", step.sec, step.ns));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      model_hold_pending = 1'b0;
      rtl_hold_pending   = 1'b0;
      step_expected      = 1'b0;
      in_holdover        = 1'b0;
      rule_flight        = 1'b0;
      rule_landing_valid = 1'b0;
      sw_step_since_take = 1'b0;
      cancel_expected    = 1'b0;
      step_req_prev      = 1'b0;
      if (pps_smp_ready === 1'b1 || mbx_smp_ready === 1'b1) begin
        ready_in_reset++;
        if (ready_in_reset == 1) begin
          fail("sample ready high in reset");
        end
      end
    end else begin
      // settings as the servo sees them
      if (cfg !== cfg_seen || rate_limit !== limit_seen || ref_period !== period_seen) begin
        tell_config();
        cfg_seen    = cfg;
        limit_seen  = rate_limit;
        period_seen = ref_period;
      end

      // holdover, compared within a few cycles
      if (mtsu_servo_model_poll(tb_now()) != 0) begin
        model_hold_pending = 1'b1;
        model_hold_cycle   = cycle;
      end
      if (evt.hold_enter) begin
        hold_enters++;
        rtl_hold_pending = 1'b1;
        rtl_hold_cycle = cycle;
        freq_at_hold = stat.freq;
        in_holdover = 1'b1;
      end
      if (evt.hold_leave || !cfg.en) begin
        in_holdover = 1'b0;
      end
      if (model_hold_pending && rtl_hold_pending) begin
        model_hold_pending = 1'b0;
        rtl_hold_pending   = 1'b0;
      end else if (model_hold_pending && cycle > model_hold_cycle + HOLD_SLACK) begin
        fail("holdover due in the model, not entered");
        model_hold_pending = 1'b0;
      end else if (rtl_hold_pending && cycle > rtl_hold_cycle + HOLD_SLACK) begin
        fail("holdover entered, not due in the model");
        rtl_hold_pending = 1'b0;
      end

      // landing of the last step, then the steps of this cycle
      if (rule_flight && cycle == step_seen_cycle + LANDING_EDGES) begin
        rule_flight        = 1'b0;
        rule_landing       = tod.tb;
        rule_landing_valid = 1'b1;
      end
      if (sw_step || step_ack) begin
        rule_flight     = 1'b1;
        step_seen_cycle = cycle;
      end

      // Samples taken. Stale ones are kept from the model, which does not
      // know of landings.
      if (pps_smp_valid && pps_smp_ready) begin
        take_sample(0, pps_smp.offset, pps_smp.tb);
      end
      if (mbx_smp_valid && mbx_smp_ready) begin
        take_sample(1, mbx_smp.offset, mbx_smp.tb);
      end
      if (sw_step) begin
        mtsu_servo_model_sw_step(tb_now());
        sw_step_since_take = 1'b1;
      end
      if (evt.stale) begin
        stale_seen++;
      end

      // updates
      if (evt.update) begin
        check_update();
      end
      if (mtsu_servo_model_pending() == 0) begin
        pending_since = cycle;
      end else if (cycle > pending_since + UPDATE_WAIT) begin
        fail("used sample with no update");
        void'(mtsu_servo_model_check(-1, 0, 0, 0, 0));
        pending_since = cycle;
      end

      // step request
      if (step_req && step_expected) begin
        check_step();
        step_expected = 1'b0;
      end else if (step_expected && cycle > step_expected_cycle + 16) begin
        fail("step decided with no step request");
        step_expected = 1'b0;
      end
      if (step_req && !stat.step_wait) begin
        fail("step requested with STEP_WAIT clear");
      end
      if (step_req && !step_req_prev) begin
        step_rises++;
        if (cancel_expected || (sw_step_since_take && !step_expected)) begin
          fail("servo step from a sample taken before a software step");
        end
      end
      step_req_prev = step_req;

      // rate, and the adjustment while a step waits
      adj_stable = (stat.adj == adj_prev) ? adj_stable + 1 : 0;
      en_stable = (cfg.en == en_prev) ? en_stable + 1 : 0;
      adj_prev = stat.adj;
      en_prev = cfg.en;
      if (cfg.en && adj_stable > 4 && en_stable > 4 && rate != nominal + RATE_W'($signed(
              stat.adj
          ))) begin
        fail($sformatf("rate %h is not nominal plus adjustment %0d", rate, $signed(stat.adj)));
        adj_stable = 0;
      end
      if (step_req && !step_ack && stat.adj != stat.freq) begin
        fail("adjustment differs from F while a step waits");
      end
      if (in_holdover && cycle > rtl_hold_cycle + 2 &&
          (stat.adj != stat.freq || stat.freq != freq_at_hold || stat.state != SRV_HOLDOVER)) begin
        fail($sformatf(
             "holdover: state %0d, F %0d moved from %0d or adjustment %0d differs",
             stat.state,
             $signed(
                 stat.freq
             ),
             $signed(
                 freq_at_hold
             ),
             $signed(
                 stat.adj
             )
             ));
        in_holdover = 1'b0;
      end
    end
  end

  // step held constant until acknowledged or cancelled
  assert property (@(posedge clk) disable iff (!rst_n)
    step_req && !step_ack && !sw_step |=> step_req && $stable(
      step
  ))
  else fail("step request dropped or changed before its acknowledge");

  // a software step drops the request
  assert property (@(posedge clk) disable iff (!rst_n) sw_step |-> ##[1:2] !step_req)
  else fail("software step did not cancel the servo step");

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int     seed;
  int     ack_delay_max;
  bit     ack_hold;
  real    plant_x;
  real    plant_ppm;
  longint plant_tb;
  longint last_tb       [2];
  int     no_ready;

  // register block side of the step handshake, with the BUSY delay
  initial begin
    step_ack = 1'b0;
    forever begin
      @(negedge clk);
      step_ack = 1'b0;
      if (rst_n && step_req === 1'b1 && !ack_hold) begin
        int delay;
        longint amount;

        delay = (ack_delay_max > 0) ? $urandom_range(ack_delay_max, 0) : 0;
        repeat (delay) @(negedge clk);
        if (rst_n && step_req === 1'b1 && !ack_hold && !sw_step) begin
          amount = longint'(step.sec) * 64'd1_000_000_000 + longint'(step.ns);
          plant_x += step.neg ? -real'(amount) : real'(amount);
          step_ack = 1'b1;
        end
      end
    end
  end

  task automatic run_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // time base moved on to raw value target, jumping over long gaps
  task automatic advance_to(input longint target);
    longint gap = target - tb_now();
    longint per_cycle = longint'(nominal >> 24);

    if (gap > 400 * per_cycle) begin
      tb_jump = tb_jump + (ACC_W'(gap - 200 * per_cycle) << 24);
      run_cycles(2);
    end
    while (tb_now() < target) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_idle();
    int n = 0;

    run_cycles(4);
    while ((mtsu_servo_model_pending() != 0 || step_req === 1'b1) && n < 2 * UPDATE_WAIT) begin
      @(negedge clk);
      n++;
    end
    run_cycles(2);
  endtask

  // A sample of source src, spacing (raw time base) after the previous one
  // of that source, carrying raw offset.
  task automatic send_raw(input int src, input longint offset, input longint spacing);
    longint target = last_tb[src] + spacing;
    int n = 0;

    advance_to(target);
    if (src == 0) begin
      pps_smp_valid = 1'b1;
      pps_smp.offset = SOFS_W'(offset);
      pps_smp.tb = TB_W'(target);
    end else begin
      mbx_smp_valid = 1'b1;
      mbx_smp.offset = SOFS_W'(offset);
      mbx_smp.tb = TB_W'(target);
    end
    last_tb[src] = target;
    forever begin
      @(posedge clk);
      if ((src == 0 ? pps_smp_ready : mbx_smp_ready) === 1'b1 || n > 1000) begin
        break;
      end
      n++;
    end
    @(negedge clk);
    if (n > 1000) begin
      no_ready++;
      if (no_ready < 4) begin
        fail($sformatf("sample of source %0d not taken within 1000 cycles", src));
      end
    end
    pps_smp_valid = 1'b0;
    mbx_smp_valid = 1'b0;
    wait_idle();
  endtask

  // plant sample: offset of the simulated clock plus reference noise
  task automatic send_plant(input int src, input real spacing_ns);
    longint target = last_tb[src] + longint'(spacing_ns * 65536.0);
    real    dt = real'(target - plant_tb) / 65536.0;
    real    adj = real'($signed(stat.adj));
    real    value;

    plant_x += (plant_ppm * 1e-6 + adj / real'(nominal)) * dt;
    plant_tb = target;
    value = plant_x + mtsu_servo_model_ref_noise();
    send_raw(src, longint'(value * 65536.0), longint'(spacing_ns * 65536.0));
  endtask

  task automatic send_ns(input int src, input real offset_ns, input real spacing_ns);
    send_raw(src, longint'(offset_ns * 65536.0), longint'(spacing_ns * 65536.0));
  endtask

  // Updates against the grid rule as worked out by the scenario itself
  task automatic expect_used(input bit used);
    updates_expected += int'(used);
    if (updates_seen != updates_expected) begin
      fail($sformatf("sample at time base %h %s, %0d updates for %0d expected", last_tb[cfg.src],
                     used ? "not used" : "used", updates_seen, updates_expected));
      updates_expected = updates_seen;
    end
  endtask

  task automatic send_used(input int src, input real spacing_ns, input bit used);
    send_plant(src, spacing_ns);
    expect_used(used);
  endtask

  // plant sample at a raw time base
  task automatic send_plant_at(input int src, input longint target, input bit used);
    real dt = real'(target - plant_tb) / 65536.0;
    real adj = real'($signed(stat.adj));
    real value;

    plant_x += (plant_ppm * 1e-6 + adj / real'(nominal)) * dt;
    plant_tb = target;
    value = plant_x + mtsu_servo_model_ref_noise();
    send_raw(src, longint'(value * 65536.0), target - last_tb[src]);
    expect_used(used);
  endtask

  // gains for an interval of interval_ns: kp, ki per update, N samples
  task automatic configure_loop(input int src, input real interval_ns, input real kp, input real ki,
                                input int n, input int m, input int step_ns, input int outlier_ns,
                                input longint holdover_ns);
    real cycles = interval_ns / PERIOD_NS;

    cfg.src = src;
    cfg.kp = 32'(longint'(kp * TWO_40 / cycles));
    cfg.ki = 32'(longint'(ki * TWO_40 / cycles));
    cfg.slope_gain = 32'(longint'(TWO_40 / (real'(n - 1) * cycles)));
    cfg.step_thresh = 32'(step_ns);
    cfg.step_count = RUN_W'(n);
    cfg.outlier_thresh = 32'(outlier_ns);
    cfg.outlier_count = RUN_W'(m);
    cfg.interval = 32'(longint'(interval_ns));
    cfg.holdover = 32'(holdover_ns);
    ref_period = NS_W'(interval_ns > 1e9 ? 1_000_000_000 : longint'(interval_ns));
    run_cycles(4);
  endtask

  task automatic enable(input bit on);
    cfg.en = on;
    run_cycles(4);
    if (on) begin
      plant_tb   = tb_now();
      last_tb[0] = tb_now();
      last_tb[1] = tb_now();
    end
  endtask

  // The register block returns to its reset values with the core reset.
  task automatic core_reset();
    #0.3;
    rst_n = 1'b0;
    mtsu_servo_model_reset();
    cfg = SERVO_CFG_DEFAULT;
    cfg_seen = '0;
    ref_period = TOD_CFG_DEFAULT.period;
    period_seen = '0;
    run_cycles(7);
    rst_n = 1'b1;
    run_cycles(5);
    if (step_req !== 1'b0 || stat.freq !== '0 || stat.adj !== '0 || stat.state !== SRV_OFF) begin
      fail($sformatf(
           "after reset: step_req %b F %h adj %h state %0d",
           step_req,
           stat.freq,
           stat.adj,
           stat.state
           ));
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // closed loop from a large offset at the shortest interval
  task automatic scenario_min_interval();
    $display("%0t minimum interval, N 3, closed loop from 20 us and 50 ppm", $realtime);
    configure_loop(1, 10_000.0, 0.5, 0.1, 3, 3, 1000, 0, 100_000);
    plant_x   = 20_000.0;
    plant_ppm = 50.0;
    enable(1'b1);
    for (int i = 0; i < 40; i++) begin
      send_plant(1, 10_000.0);
    end
    $display("%0t offset %.3f ns, F %.3f ppm", $realtime, plant_x, ppm_of(stat.freq));
    enable(1'b0);
  endtask

  // outliers, gating and clamps at a middle interval
  task automatic scenario_middle_interval(input int m);
    real interval_ns = 1_000_000.0;

    $display("%0t middle interval, N 2, M %0d, outliers and gating", $realtime, m);
    configure_loop(0, interval_ns, 0.7, 0.3, 2, m, 1000, 50, 4_000_000);
    plant_x = -3_000.0;
    plant_ppm = -20.0;
    ack_delay_max = 40;
    enable(1'b1);
    for (int i = 0; i < 10; i++) begin
      send_plant(0, interval_ns);
    end

    // single outliers between good samples
    for (int i = 0; i < 6; i++) begin
      send_ns(0, (i % 2 == 0) ? 400.0 : -300.0, interval_ns);
      send_plant(0, interval_ns);
    end

    // a run of agreeing outliers is accepted at its M-th sample
    for (int i = 0; i < m; i++) begin
      send_ns(0, 200.0 + real'(i), interval_ns);
    end
    for (int i = 0; i < 4; i++) begin
      send_plant(0, interval_ns);
    end

    // disagreeing outliers restart the run
    for (int i = 0; i < m + 1; i++) begin
      send_ns(0, (i % 2 == 0) ? 300.0 : -300.0, interval_ns);
    end
    for (int i = 0; i < 4; i++) begin
      send_plant(0, interval_ns);
    end

    // A sample is used from half a period before the boundary. A used
    // sample off the grid leaves the grid in place, and one more than an
    // interval late restarts it.
    updates_expected = updates_seen;
    send_used(0, 0.3 * interval_ns, 1'b0);
    send_raw(0, 100 * 65536, longint'(0.2 * interval_ns) * 65536 - 1);
    expect_used(1'b0);
    send_raw(0, 100 * 65536, 1);
    expect_used(1'b1);
    send_used(0, 0.5 * interval_ns, 1'b0);
    send_used(0, interval_ns, 1'b1);
    send_used(0, 2.6 * interval_ns, 1'b1);
    send_used(0, 0.55 * interval_ns, 1'b1);
    send_used(0, 0.9 * interval_ns, 1'b0);
    send_used(0, 0.55 * interval_ns, 1'b1);
    send_used(0, interval_ns, 1'b1);

    // the other source is taken and discarded
    send_ns(1, 5000.0, interval_ns);
    send_plant(0, interval_ns);

    // large offsets under the threshold drive both terms into the clamp
    configure_loop(0, interval_ns, 0.7, 0.3, 2, m, 100_000, 0, 4_000_000);
    for (int i = 0; i < 6; i++) begin
      send_ns(0, 80_000.0, interval_ns);
    end
    for (int i = 0; i < 6; i++) begin
      send_ns(0, -80_000.0, interval_ns);
    end
    configure_loop(0, interval_ns, 0.7, 0.3, 2, m, 1000, 50, 4_000_000);
    for (int i = 0; i < 20; i++) begin
      send_plant(0, interval_ns);
    end
    ack_delay_max = 0;
    enable(1'b0);
  endtask

  // longest interval, N and M of 15, a small rate limit
  task automatic scenario_max_interval();
    real interval_ns = 4_000_000_000.0;

    $display("%0t maximum interval, N 15, M 15, rate limit clamps", $realtime);
    rate_limit = 32'd2_000_000;
    configure_loop(0, interval_ns, 0.5, 0.2, 15, 15, 1000, 100, 64'hFFFF_FFFF);
    plant_x   = 600_000.0;
    plant_ppm = 0.3;
    enable(1'b1);
    for (int i = 0; i < 30; i++) begin
      send_plant(0, interval_ns);
    end

    // 14 agreeing outliers and the 15th accepted
    for (int i = 0; i < 15; i++) begin
      send_ns(0, 500.0, interval_ns);
    end
    for (int i = 0; i < 5; i++) begin
      send_plant(0, interval_ns);
    end
    enable(1'b0);
    rate_limit = TOD_CFG_DEFAULT.rate_limit;
  endtask

  // PPS pulses of period_ns with SERVO_INTERVAL k periods, numbered from the
  // first after enable and jittered by up to a fifth of a period. Pulse
  // missing is never sent. Every k-th pulse is used, and the pulse after a
  // missing one on the grid takes its update without moving the grid. Past
  // four intervals only the pulses near each boundary and one between are
  // sent, which covers the longest intervals.
  task automatic grid_pps(input real period_ns, input longint k, input longint missing);
    longint period_raw = longint'(period_ns) * 65536;
    longint origin;
    longint index[$];

    $display("%0t grid, PPS period %.0f ns, k %0d, pulse %0d missing", $realtime, period_ns, k,
             missing);
    configure_loop(0, period_ns * real'(k), 0.5, 0.1, 3, 3, 1000, 0, 64'hFFFF_FFFF);
    ref_period = NS_W'(longint'(period_ns));
    plant_x = 20.0;
    plant_ppm = 0.0;
    enable(1'b1);
    for (longint j = 0; j <= 4; j++) begin
      if (k <= 4) begin
        for (longint i = j * k; i < (j + 1) * k; i++) begin
          index.push_back(i);
        end
      end else begin
        for (longint i = j * k - 2; i <= j * k + 1; i++) begin
          if (i >= 0) begin
            index.push_back(i);
          end
        end
        index.push_back(j * k + k / 2);
      end
    end
    index.push_back(5 * k);
    origin = tb_now() + period_raw;
    updates_expected = updates_seen;
    foreach (index[n]) begin
      longint jitter = longint'($urandom_range(400, 0)) - 200;

      if (index[n] != missing) begin
        send_plant_at(0, origin + index[n] * period_raw + jitter * (period_raw / 1000),
                      index[n] % k == 0 || (missing % k == 0 && index[n] == missing + 1));
      end
    end
    enable(1'b0);
  endtask

  // Mailbox samples at spacings given in intervals. G is an eighth of the
  // interval, early samples near the boundary are used, and a sample that
  // drifts an interval less G late restarts the grid. The sample after the
  // restart is used early, and one where the old grid had its boundary is
  // discarded.
  task automatic grid_mailbox(input real interval_ns);
    real spacing[$];
    bit  used[$];

    $display("%0t grid, mailbox, interval %.0f ns", $realtime, interval_ns);
    configure_loop(1, interval_ns, 0.5, 0.1, 3, 3, 1000, 0, 64'hFFFF_FFFF);
    plant_x = 20.0;
    plant_ppm = 0.0;
    enable(1'b1);
    spacing = '{0.95, 0.95, 0.95, 0.03, 0.5, 0.5};
    used = '{1, 1, 0, 1, 0, 1};
    for (int i = 0; i < 15; i++) begin
      spacing.push_back(1.07);
      used.push_back(1'b1);
    end
    spacing = {spacing, 0.9, 0.1, 0.5, 0.5};
    used = {used, 1'b1, 1'b0, 1'b0, 1'b1};
    send_plant(1, interval_ns);
    updates_expected = updates_seen;
    foreach (spacing[i]) begin
      send_plant_at(1, last_tb[1] + longint'(spacing[i] * interval_ns * 65536.0), used[i]);
    end
    enable(1'b0);
  endtask

  task automatic scenario_grid();
    for (int k = 1; k <= 4; k++) begin
      grid_pps(10_000.0, k, 2 * k);
    end
    grid_pps(1_000_000_000.0, 4, 9);
    grid_pps(10_000.0, 400_000, 800_000);
    grid_mailbox(40_000.0);
    grid_mailbox(4_000_000_000.0);
  endtask

  // step amounts rounded to whole ns, ties away from zero
  task automatic scenario_rounding();
    real offsets[$] = '{
        1500.5,
        -1500.5,
        2000.49998,
        -2000.49998,
        1_999_999_999.5,
        -1_234_567_890.5,
        1000.00002,
        -1000.00002
    };

    $display("%0t step rounding", $realtime);
    configure_loop(1, 100_000.0, 0.5, 0.1, 2, 3, 1000, 0, 1_000_000);
    enable(1'b1);
    foreach (offsets[i]) begin
      send_ns(1, offsets[i], 100_000.0);
      send_ns(1, offsets[i], 100_000.0);
      send_ns(1, 0.0, 100_000.0);
    end
    enable(1'b0);
  endtask

  // holdover entry and exit, a source change inside it and outside it
  task automatic scenario_holdover();
    real interval_ns = 100_000.0;

    $display("%0t holdover", $realtime);
    configure_loop(0, interval_ns, 0.5, 0.2, 3, 3, 1000, 0, 350_000);
    plant_x   = 300.0;
    plant_ppm = 10.0;
    enable(1'b1);
    for (int i = 0; i < 12; i++) begin
      send_plant(0, interval_ns);
    end

    // reference lost, then back
    advance_to(tb_now() + 64'd400_000 * 65536);
    if (stat.state != SRV_HOLDOVER) begin
      fail("holdover not entered");
    end
    send_plant(0, 600_000.0);
    for (int i = 0; i < 4; i++) begin
      send_plant(0, interval_ns);
    end

    // lost again, the mailbox takes over in holdover
    advance_to(tb_now() + 64'd400_000 * 65536);
    cfg.src = 1'b1;
    run_cycles(4);
    send_plant(0, 900_000.0);
    if (stat.state != SRV_HOLDOVER) begin
      fail("a sample of the old source left holdover");
    end
    last_tb[1] = tb_now();
    send_plant(1, 1000.0);
    for (int i = 0; i < 6; i++) begin
      send_plant(1, interval_ns);
    end

    // a change of source outside holdover restarts the timer
    advance_to(tb_now() + 64'd250_000 * 65536);
    cfg.src = 1'b0;
    run_cycles(4);
    last_tb[0] = tb_now();
    advance_to(tb_now() + 64'd200_000 * 65536);
    send_plant(0, 1000.0);
    for (int i = 0; i < 4; i++) begin
      send_plant(0, interval_ns);
    end
    enable(1'b0);
  endtask

  // software steps restart the loop and cancel a waiting servo step
  task automatic scenario_software_step();
    real interval_ns = 200_000.0;

    $display("%0t software step", $realtime);
    configure_loop(1, interval_ns, 0.5, 0.2, 3, 2, 1000, 100, 4_000_000);
    plant_x   = 50.0;
    plant_ppm = 5.0;
    enable(1'b1);
    for (int i = 0; i < 6; i++) begin
      send_plant(1, interval_ns);
    end

    // within a step run, then a sample early in the interval is used
    send_ns(1, 9000.0, interval_ns);
    sw_step = 1'b1;
    @(negedge clk);
    sw_step = 1'b0;
    run_cycles(4);
    send_ns(1, 40.0, 0.1 * interval_ns);
    send_ns(1, 45.0, interval_ns);

    // a servo step waiting for the register block is cancelled
    ack_hold = 1'b1;
    send_ns(1, 7000.0, interval_ns);
    send_ns(1, 7001.0, interval_ns);
    send_raw(1, 7002 * 65536, longint'(interval_ns) * 65536);
    run_cycles(20);
    if (step_req !== 1'b1) begin
      fail("no servo step waiting");
    end
    sw_step = 1'b1;
    @(negedge clk);
    sw_step  = 1'b0;
    ack_hold = 1'b0;
    run_cycles(4);
    if (step_req !== 1'b0) begin
      fail("servo step still requested after a software step");
    end
    send_ns(1, 700.0, 0.1 * interval_ns);
    for (int i = 0; i < 4; i++) begin
      send_ns(1, 700.0 - 150.0 * i, interval_ns);
    end
    enable(1'b0);
  endtask

  // random offsets at random spacing, with occasional steps and outliers
  task automatic scenario_random(input int count);
    real interval_ns = 50_000.0;

    $display("%0t random samples", $realtime);
    configure_loop(0, interval_ns, 0.6, 0.15, 4, 3, 2000, 30, 200_000);
    plant_x = 100.0;
    plant_ppm = -35.0;
    ack_delay_max = 35;
    enable(1'b1);
    for (int i = 0; i < count; i++) begin
      int  pick = $urandom_range(99, 0);
      real spacing = interval_ns * (0.6 + 0.6 * real'($urandom_range(1000, 0)) / 1000.0);

      if (pick < 10) begin
        send_ns(1, real'($urandom_range(600, 0)) - 300.0, spacing);
      end else if (pick >= 90) begin
        send_ns(0, real'($urandom_range(6000, 0)) - 3000.0, spacing);
      end else begin
        send_plant(0, spacing);
      end
      if (i == count / 2) begin
        core_reset();
        rate_limit = TOD_CFG_DEFAULT.rate_limit;
        configure_loop(0, interval_ns, 0.6, 0.15, 4, 3, 2000, 30, 200_000);
        enable(1'b1);
      end
    end
    ack_delay_max = 0;
    enable(1'b0);
  endtask

  // reset while a step waits and samples are offered
  task automatic scenario_reset_mid_loop();
    $display("%0t core reset mid-loop", $realtime);
    configure_loop(1, 20_000.0, 0.5, 0.2, 2, 3, 1000, 0, 1_000_000);
    enable(1'b1);
    send_ns(1, 3000.0, 20_000.0);
    ack_hold = 1'b1;
    send_ns(1, 3010.0, 20_000.0);
    pps_smp_valid = 1'b1;
    mbx_smp_valid = 1'b1;
    run_cycles(3);
    pps_smp_valid = 1'b0;
    mbx_smp_valid = 1'b0;
    core_reset();
    ack_hold = 1'b0;
    configure_loop(1, 20_000.0, 0.5, 0.2, 2, 3, 1000, 0, 1_000_000);
    enable(1'b1);
    for (int i = 0; i < 8; i++) begin
      send_ns(1, 20.0 - 2.0 * i, 20_000.0);
    end
    enable(1'b0);
  endtask

  // A software step in the cycle in which a PPS sample over the threshold is
  // taken. The sample is stale, so neither an update nor a step request may
  // follow.
  task automatic case_step_at_sample();
    int n = 0;
    int requests = 0;

    $display("%0t software step in the handshake cycle of a sample", $realtime);
    configure_loop(0, 10_000.0, 0.5, 0.2, 2, 3, 1000, 0, 4_000_000);
    cfg.step_count = RUN_W'(1);
    run_cycles(4);
    enable(1'b1);
    advance_to(last_tb[0] + 64'd10_000 * 65536);
    pps_smp_valid = 1'b1;
    pps_smp.offset = SOFS_W'(64'sd20_000 * 65536);
    pps_smp.tb = TB_W'(tb_now());
    last_tb[0] = tb_now();

    // Raise the software step once ready shows, so both meet on one edge.
    forever begin
      #0.1;
      if (pps_smp_ready === 1'b1 || n > 1000) break;
      @(negedge clk);
      n++;
    end
    if (n > 1000) begin
      fail("PPS sample not taken within 1000 cycles");
    end
    sw_step = 1'b1;
    @(negedge clk);
    sw_step = 1'b0;
    pps_smp_valid = 1'b0;

    for (int i = 1; i <= UPDATE_WAIT; i++) begin
      @(negedge clk);
      if (step_req === 1'b1) begin
        requests++;
        if (requests == 1) begin
          fail($sformatf({"servo step request of %s%0d ns %0d cycles after a software step ",
                          "in the sample's handshake cycle"},
                         step.neg ? "-" : "", longint'(step.sec) * 64'd1_000_000_000 + longint'(step.ns), i));
        end
      end
    end
    check_stale(1);
    enable(1'b0);
  endtask

  task automatic pulse_sw_step();
    sw_step = 1'b1;
    @(negedge clk);
    sw_step = 1'b0;
  endtask

  // stale events against the rule and against the count the scenario gives
  task automatic check_stale(input int count);
    run_cycles(STALE_WAIT);
    if (stale_seen != stale_expected || stale_seen != count) begin
      fail($sformatf("%0d stale samples discarded, %0d by the rule, %0d by the scenario",
                     stale_seen, stale_expected, count));
    end
  endtask

  // A sample offered for its handshake in the k-th cycle after the last
  // step was seen, with the time base of that cycle when at_now is set.
  task automatic offer_at(input int src, input longint offset, input logic [TB_W-1:0] smp_tb,
                          input bit at_now, input int k, input bit stale);
    int seen = stale_seen;
    bit taken;

    if (cycle > step_seen_cycle + longint'(k)) begin
      fail($sformatf("sample for cycle %0d after the step offered late", k));
    end
    while (cycle < step_seen_cycle + longint'(k)) begin
      @(negedge clk);
    end
    if (src == 0) begin
      pps_smp_valid = 1'b1;
      pps_smp.offset = SOFS_W'(offset);
      pps_smp.tb = at_now ? tod.tb : smp_tb;
    end else begin
      mbx_smp_valid = 1'b1;
      mbx_smp.offset = SOFS_W'(offset);
      mbx_smp.tb = at_now ? tod.tb : smp_tb;
    end
    @(posedge clk);
    taken = (src == 0 ? pps_smp_ready : mbx_smp_ready) === 1'b1;
    @(negedge clk);
    pps_smp_valid = 1'b0;
    mbx_smp_valid = 1'b0;
    if (!taken) begin
      fail($sformatf("sample for cycle %0d after the step not taken", k));
    end else if (last_take_stale != stale) begin
      fail($sformatf("sample in cycle %0d after the step: stale %0d by the rule, %0d intended", k,
                     last_take_stale, stale));
    end
    for (int i = 0; i < STALE_WAIT && stale_seen == seen; i++) begin
      @(negedge clk);
    end
    if (stale_seen - seen != int'(stale)) begin
      fail($sformatf("sample in cycle %0d after the step: %0d stale events, %0d expected", k,
                     stale_seen - seen, stale));
    end
    if (!stale) begin
      wait_idle();
    end
  endtask

  // Samples across software and servo steps with SERVO_STEP_COUNT 1. Each
  // one measured before a landing carries the old offset and would step
  // again if it were used.
  task automatic case_stale();
    real             interval_ns = 10_000.0;
    longint          interval_raw = 64'd10_000 * 65536;
    longint          old_offset = 64'sd20_000 * 65536;
    logic [TB_W-1:0] early_tb;
    int              rises;

    $display("%0t samples across steps", $realtime);
    configure_loop(1, interval_ns, 0.5, 0.2, 2, 3, 1000, 0, 4_000_000);
    cfg.step_count = RUN_W'(1);
    run_cycles(4);
    enable(1'b1);
    for (int i = 0; i < 4; i++) begin
      send_ns(1, 20.0 - 5.0 * real'(i), interval_ns);
    end
    updates_expected = updates_seen;
    rises = step_rises;

    // software step, samples in flight and one measured before the landing
    advance_to(last_tb[1] + interval_raw);
    pulse_sw_step();
    offer_at(1, old_offset, tod.tb, 1'b1, 3, 1'b1);
    offer_at(0, old_offset, tod.tb, 1'b1, 16, 1'b0);
    early_tb = tod.tb;
    offer_at(1, old_offset, early_tb, 1'b0, 40, 1'b1);
    offer_at(1, old_offset, tod.tb + TB_W'(interval_raw), 1'b0, LANDING_EDGES - 1, 1'b1);
    offer_at(1, old_offset, early_tb, 1'b0, 80, 1'b1);
    offer_at(1, old_offset, rule_landing - 1'b1, 1'b0, 100, 1'b1);
    expect_used(1'b0);
    offer_at(1, 64'sd30 * 65536, rule_landing, 1'b0, 120, 1'b0);
    expect_used(1'b1);
    last_tb[1] = longint'(rule_landing);

    // a sample in the landing cycle is measured at the landing
    advance_to(last_tb[1] + interval_raw);
    pulse_sw_step();
    offer_at(1, 64'sd10 * 65536, '0, 1'b1, LANDING_EDGES, 1'b0);
    expect_used(1'b1);
    last_tb[1] = longint'(rule_landing);
    if (step_rises != rises) begin
      fail($sformatf("%0d servo steps around software steps", step_rises - rises));
    end

    // servo step, then samples in flight and one measured before the landing
    send_ns(1, 20_000.0, interval_ns);
    expect_used(1'b1);
    offer_at(1, old_offset, tod.tb, 1'b1, 8, 1'b1);
    early_tb = tod.tb;
    offer_at(1, old_offset, early_tb, 1'b0, 40, 1'b1);
    offer_at(1, old_offset, early_tb, 1'b0, 75, 1'b1);
    expect_used(1'b0);
    send_ns(1, 5.0, interval_ns);
    expect_used(1'b1);
    if (step_rises != rises + 1) begin
      fail($sformatf("%0d servo steps for one large offset", step_rises - rises));
    end

    // a software step in the cycle after the handshake cancels the step
    advance_to(last_tb[1] + interval_raw);
    mbx_smp_valid = 1'b1;
    mbx_smp.offset = SOFS_W'(old_offset);
    mbx_smp.tb = tod.tb;
    last_tb[1] = longint'(tod.tb);
    @(posedge clk);
    if (mbx_smp_ready !== 1'b1) begin
      fail("sample before the software step not taken");
    end
    @(negedge clk);
    mbx_smp_valid = 1'b0;
    pulse_sw_step();
    wait_idle();
    run_cycles(20);
    expect_used(1'b1);
    if (step_rises != rises + 1 || step_req !== 1'b0) begin
      fail("servo step from a sample taken before a software step");
    end

    check_stale(8);
    enable(1'b0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string case_name;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    tb_jump = '0;
    rst_n = 1'b0;
    cfg = SERVO_CFG_DEFAULT;
    cfg_seen = '0;
    ref_period = TOD_CFG_DEFAULT.period;
    period_seen = '0;
    nominal = RATE_NOMINAL;
    rate_limit = TOD_CFG_DEFAULT.rate_limit;
    pps_smp_valid = 1'b0;
    mbx_smp_valid = 1'b0;
    pps_smp = '0;
    mbx_smp = '0;
    sw_step = 1'b0;
    ack_hold = 1'b0;
    ack_delay_max = 0;
    ready_in_reset = 0;
    stale_expected = 0;
    stale_seen = 0;
    step_rises = 0;
    last_tb = '{0, 0};
    mtsu_servo_model_reset();
    mtsu_servo_model_ref_set(0.0, 0.0, 0.0, 2.0, seed);
    run_cycles(5);
    rst_n = 1'b1;
    run_cycles(5);

    if ($value$plusargs("case=%s", case_name)) begin
      if (case_name == "step_at_sample") begin
        case_step_at_sample();
      end else if (case_name == "stale") begin
        case_stale();
      end else begin
        fail($sformatf("unknown case %s", case_name));
      end

      // A failing case ends with $finish, so its coverage data is still
      // written.
      if (errors != 0) begin
        $display("TEST FAILED: %0d errors", errors);
      end else begin
        $display("TEST PASSED");
      end
      $finish;
    end else begin
      scenario_min_interval();
      scenario_middle_interval(2);
      scenario_middle_interval(15);
      scenario_max_interval();
      scenario_grid();
      scenario_rounding();
      scenario_holdover();
      scenario_software_step();
      scenario_reset_mid_loop();
      scenario_random(150);

      $display("updates: %0d step count, %0d step, %0d rejected, %0d PI", kinds[UPD_STEP_COUNT],
               kinds[UPD_STEP], kinds[UPD_REJECT], kinds[UPD_PI]);
      $display("clamped updates %0d, holdover entries %0d, exits %0d, steps checked %0d", clamps,
               hold_enters, hold_leaves, steps_checked);
      check_stale(0);
      if (kinds[UPD_STEP] == 0 || kinds[UPD_REJECT] == 0 || kinds[UPD_PI] < 100 ||
          kinds[UPD_STEP_COUNT] == 0 || clamps == 0 || hold_enters == 0 || hold_leaves == 0) begin
        fail("a decision kind, clamp or holdover was never seen");
      end
      if (errors != 0) begin
        $display("TEST FAILED: %0d errors", errors);
        $fatal(1, "servo unit test failed");
      end
      $display("TEST PASSED");
      $finish;
    end
  end

  initial begin
    wait (cycle >= WATCHDOG);
    $fatal(1, "ERROR: watchdog after %0d cycles", WATCHDOG);
  end

endmodule
