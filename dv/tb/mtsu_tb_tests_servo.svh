// ============================================================================
// mtsu_tb_tests_servo.svh : servo tests
// ============================================================================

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
  import "DPI-C" function void mtsu_servo_model_step_issued();
  import "DPI-C" function void mtsu_servo_model_step_landed(input longint land_tb);
  import "DPI-C" function int mtsu_servo_model_stale_count();
  import "DPI-C" function int mtsu_servo_model_step_cancelled();
  import "DPI-C" function longint mtsu_servo_model_boundary();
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
  import "DPI-C" function int mtsu_servo_model_holdover();
  import "DPI-C" function real mtsu_servo_model_live_freq();
  import "DPI-C" function void mtsu_servo_model_ref_set(
    input real t_ns,
    input real ref_ns,
    input real ppm,
    input real noise_ns,
    input int seed
  );
  import "DPI-C" function real mtsu_servo_model_ref_at(input real t_ns);
  import "DPI-C" function real mtsu_servo_model_ref_tick(input longint k, input real period_ns);
  import "DPI-C" function real mtsu_servo_model_ref_noise();
  import "DPI-C" function void mtsu_servo_model_ref_shift(input real t_ns, input real ns);

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [15:0] R_REF_IRQ_STAT     = 16'h018;
  localparam logic [15:0] R_SERVO_CTRL       = 16'h200;
  localparam logic [15:0] R_SERVO_KP         = 16'h204;
  localparam logic [15:0] R_SERVO_KI         = 16'h208;
  localparam logic [15:0] R_SERVO_SLOPE_GAIN = 16'h20C;
  localparam logic [15:0] R_SERVO_STEP_THR   = 16'h210;
  localparam logic [15:0] R_SERVO_STEP_CNT_N = 16'h214;
  localparam logic [15:0] R_SERVO_OUTL_THR   = 16'h218;
  localparam logic [15:0] R_SERVO_OUTL_CNT_M = 16'h21C;
  localparam logic [15:0] R_SERVO_INTERVAL   = 16'h220;
  localparam logic [15:0] R_SERVO_HOLDOVER   = 16'h224;
  localparam logic [15:0] R_SERVO_STATUS     = 16'h230;
  localparam logic [15:0] R_SERVO_FREQ_LO    = 16'h23C;
  localparam logic [15:0] R_SERVO_FREQ_HI    = 16'h240;
  localparam logic [15:0] R_SERVO_UPDATE_CNT = 16'h250;
  localparam logic [15:0] R_SERVO_STEP_CNT   = 16'h254;
  localparam logic [15:0] R_SERVO_OUTL_CNT   = 16'h258;
  localparam logic [15:0] R_SERVO_HOLD_CNT   = 16'h25C;
  localparam logic [15:0] R_SERVO_STALE_CNT  = 16'h260;
  localparam logic [15:0] R_SRV_REF_CTRL     = 16'h300;
  localparam logic [15:0] R_SRV_PPS_WINDOW   = 16'h304;
  localparam logic [15:0] R_SRV_MBX_CTRL     = 16'h330;
  localparam logic [15:0] R_SRV_MBX_OFS_LO   = 16'h334;
  localparam logic [15:0] R_SRV_MBX_OFS_HI   = 16'h338;
  localparam logic [15:0] R_SRV_MBX_SEQ      = 16'h33C;

  localparam real SERVO_TWO_40 = 1099511627776.0;

  // REF_IRQ_STATUS bits
  localparam int IRQ_SERVO_STEP = 8;
  localparam int IRQ_HOLD_ENTER = 9;
  localparam int IRQ_HOLD_LEAVE = 10;

  // ==========================================================================
  // Servo ports against the model
  // ==========================================================================

  // Every update of the servo, in every test, is compared with the model fed
  // with the samples that the servo takes. Settings reach the model from the
  // servo's own configuration port.
  servo_cfg_t        servo_cfg_seen;
  logic       [31:0] servo_limit_seen;
  longint unsigned   servo_cycle = 0;
  longint unsigned   servo_pending_since;
  longint unsigned   servo_model_hold_cycle;
  longint unsigned   servo_rtl_hold_cycle;
  bit                servo_model_hold;
  bit                servo_rtl_hold;
  bit                servo_step_due;
  longint unsigned   servo_step_due_cycle;
  bit                servo_in_reset = 1'b1;
  int                servo_kinds          [4];
  int                servo_updates;
  int                servo_steps;
  int                servo_hold_enters;
  int                servo_hold_leaves;
  int                servo_mismatches;
  int                servo_update_kind    [$];
  longint            servo_step_edge = -1;
  longint            servo_sw_step_seen = -1;
  bit                servo_step_allowed;
  int                servo_cancelled;
  longint            servo_pps_handshake = -1;
  longint            servo_mbx_handshake = -1;
  longint            servo_ack_edge = -1;
  longint            servo_grid_tb        [$];
  real               servo_grid_t         [$];
  bit                servo_grid_used      [$];

  function automatic longint servo_tb_now();
    return longint'(`MTSU_SERVO.tod.tb);
  endfunction

  function automatic real servo_ppm(input logic [ADJ_W-1:0] value);
    return real'($signed(value)) / real'(RATE_NOMINAL) * 1e6;
  endfunction

  function automatic void servo_fail(input string msg);
    servo_mismatches++;
    if (servo_mismatches <= 20) begin
      tb_error({"servo: ", msg});
    end else begin
      error_count++;
    end
  endfunction

  function automatic void servo_check_update();
    int bad;

    bad = mtsu_servo_model_check(
        int'(`MTSU_SERVO.evt.kind), longint'($signed(`MTSU_SERVO.stat.freq)),
        longint'($signed(`MTSU_SERVO.stat.adj)), longint'($signed(`MTSU_SERVO.stat.offset)),
        int'(`MTSU_SERVO.evt.hold_leave));
    servo_updates++;
    servo_kinds[`MTSU_SERVO.evt.kind]++;
    servo_update_kind.push_back(int'(`MTSU_SERVO.evt.kind));
    if (`MTSU_SERVO.evt.hold_leave) begin
      servo_hold_leaves++;
    end
    if (bad != 0) begin
      servo_fail($sformatf(
                 "update %0d differs from the model (bits %h): kind %0d model %0d, F %0d model %.0f, adj %0d model %.0f, hold_leave %0d",
                 servo_updates, bad, `MTSU_SERVO.evt.kind, mtsu_servo_model_kind(),
                 $signed(`MTSU_SERVO.stat.freq), mtsu_servo_model_freq(),
                 $signed(`MTSU_SERVO.stat.adj), mtsu_servo_model_adj(),
                 `MTSU_SERVO.evt.hold_leave));
    end
    if (`MTSU_SERVO.evt.kind == UPD_STEP && mtsu_servo_model_step_cancelled()) begin
      servo_cancelled++;
      $display("%0t servo: update %0d decided a step that a software step cancels",
               $realtime, servo_updates);
    end else if (`MTSU_SERVO.evt.kind == UPD_STEP) begin
      servo_step_due = 1'b1;
      servo_step_due_cycle = servo_cycle;
      servo_step_allowed = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    servo_cycle++;
    if (`MTSU_SERVO.rst_n !== 1'b1) begin
      if (!servo_in_reset) begin
        mtsu_servo_model_reset();
      end
      servo_in_reset = 1'b1;
      servo_model_hold = 1'b0;
      servo_rtl_hold = 1'b0;
      servo_step_due = 1'b0;
      servo_step_allowed = 1'b0;
      servo_step_edge = -1;
      servo_cfg_seen = '0;
      servo_limit_seen = '0;
    end else begin
      if (servo_in_reset) begin
        mtsu_servo_model_reset();
        servo_in_reset = 1'b0;
        servo_pending_since = servo_cycle;
      end

      // settings as the servo sees them
      if (`MTSU_SERVO.cfg !== servo_cfg_seen || `MTSU_SERVO.rate_limit !== servo_limit_seen) begin
        servo_cfg_t c;

        c = `MTSU_SERVO.cfg;
        mtsu_servo_model_config(int'(c.en), int'(c.src), longint'(c.kp), longint'(c.ki),
                                longint'(c.slope_gain), longint'(c.step_thresh),
                                int'(c.step_count), longint'(c.outlier_thresh),
                                int'(c.outlier_count), longint'(c.interval),
                                longint'(c.holdover), longint'(`MTSU_SERVO.rate_limit),
                                servo_tb_now());
        servo_cfg_seen = c;
        servo_limit_seen = `MTSU_SERVO.rate_limit;
      end

      // REF_PERIOD sets the grid tolerance with the PPS source
      if (axil_req.awvalid && axil_rsp.awready === 1'b1 && axil_req.awaddr == R_REF_PERIOD) begin
        mtsu_servo_model_ref_period(longint'(axil_req.wdata[29:0]));
      end

      // holdover entry, matched within a few cycles
      if (mtsu_servo_model_poll(servo_tb_now()) != 0) begin
        servo_model_hold = 1'b1;
        servo_model_hold_cycle = servo_cycle;
      end
      if (`MTSU_SERVO.evt.hold_enter) begin
        servo_hold_enters++;
        servo_rtl_hold = 1'b1;
        servo_rtl_hold_cycle = servo_cycle;
      end
      if (servo_model_hold && servo_rtl_hold) begin
        servo_model_hold = 1'b0;
        servo_rtl_hold = 1'b0;
      end else if (servo_model_hold && servo_cycle > servo_model_hold_cycle + 64) begin
        servo_fail("holdover due in the model was not entered");
        servo_model_hold = 1'b0;
      end else if (servo_rtl_hold && servo_cycle > servo_rtl_hold_cycle + 64) begin
        servo_fail("holdover entered while the model saw samples");
        servo_rtl_hold = 1'b0;
      end

      // samples of the selected source, each marked when its update follows
      if (`MTSU_SERVO.cfg.src ? `MTSU_SERVO.mbx_smp_valid && `MTSU_SERVO.mbx_smp_ready :
          `MTSU_SERVO.pps_smp_valid && `MTSU_SERVO.pps_smp_ready) begin
        servo_grid_tb.push_back(longint'(`MTSU_SERVO.cfg.src ? `MTSU_SERVO.mbx_smp.tb :
                                         `MTSU_SERVO.pps_smp.tb));
        servo_grid_t.push_back($realtime);
        servo_grid_used.push_back(1'b0);
      end
      if (`MTSU_SERVO.evt.update && servo_grid_used.size() != 0) begin
        servo_grid_used[servo_grid_used.size()-1] = 1'b1;
      end

      // A software step taking effect at edge w restarts the loop and
      // cancels the servo steps decided before it. Samples whose handshake
      // follows edge w are stale until the landing on edge w + 59, and after
      // it while their time base is before that edge's (section 8.7).
      if (tt_sw_step_edge >= 0 && tt_sw_step_edge != servo_sw_step_seen &&
          longint'(core_cycles) >= tt_sw_step_edge + 1) begin
        servo_sw_step_seen = tt_sw_step_edge;
        mtsu_servo_model_sw_step(servo_tb_now());
        mtsu_servo_model_step_issued();
        servo_step_edge = tt_sw_step_edge;
        if (servo_step_due || `MTSU_SERVO.step_req) begin
          servo_cancelled++;
          $display("%0t servo: a waiting servo step is cancelled by a software step", $realtime);
        end
        servo_step_due = 1'b0;
        servo_step_allowed = 1'b0;
      end
      if (servo_step_edge >= 0 && longint'(core_cycles) == servo_step_edge + 60) begin
        mtsu_servo_model_step_landed(longint'(`MTSU_TOD_BUS.tb));
        servo_step_edge = -1;
      end

      // samples taken from the reference capture
      if (`MTSU_SERVO.pps_smp_valid && `MTSU_SERVO.pps_smp_ready) begin
        servo_pps_handshake = longint'(core_cycles) - 1;
        void'(mtsu_servo_model_sample(0, longint'(`MTSU_SERVO.pps_smp.offset),
                                      longint'(`MTSU_SERVO.pps_smp.tb), servo_tb_now()));
      end
      if (`MTSU_SERVO.mbx_smp_valid && `MTSU_SERVO.mbx_smp_ready) begin
        servo_mbx_handshake = longint'(core_cycles) - 1;
        void'(mtsu_servo_model_sample(1, longint'(`MTSU_SERVO.mbx_smp.offset),
                                      longint'(`MTSU_SERVO.mbx_smp.tb), servo_tb_now()));
      end
      // updates
      if (`MTSU_SERVO.evt.update) begin
        servo_check_update();
      end
      if (mtsu_servo_model_pending() == 0) begin
        servo_pending_since = servo_cycle;
      end else if (servo_cycle > servo_pending_since + 400) begin
        servo_fail("a used sample gave no update");
        void'(mtsu_servo_model_check(-1, 0, 0, 0, 0));
        servo_pending_since = servo_cycle;
      end

      // step requested, then issued to the time-of-day counter
      if (`MTSU_SERVO.step_req && servo_step_due) begin
        if (mtsu_servo_model_check_step(int'(`MTSU_SERVO.step.neg),
                                        longint'(`MTSU_SERVO.step.sec),
                                        longint'(`MTSU_SERVO.step.ns)) != 0) begin
          servo_fail($sformatf("step %s%0d s %0d ns, model %0d ns",
                               `MTSU_SERVO.step.neg ? "-" : "+", `MTSU_SERVO.step.sec,
                               `MTSU_SERVO.step.ns, mtsu_servo_model_step_ns()));
        end
        servo_step_due = 1'b0;
      end else if (servo_step_due && servo_cycle > servo_step_due_cycle + 16) begin
        servo_fail("step decided with no step request");
        servo_step_due = 1'b0;
      end
      if (`MTSU_SERVO.step_ack) begin
        servo_steps++;
        servo_ack_edge = longint'(core_cycles);
        if (!servo_step_allowed) begin
          servo_fail("servo step issued with no update deciding it since the last software step");
        end
        servo_step_allowed = 1'b0;
        mtsu_servo_model_step_issued();
        servo_step_edge = longint'(core_cycles);
        mtsu_pps_model_step(longint'(core_cycles), int'(`MTSU_SERVO.step.neg),
                            longint'(`MTSU_SERVO.step.sec), longint'(`MTSU_SERVO.step.ns));
        mtsu_model_tod_step(int'(`MTSU_TOD_BUS.epoch), int'(`MTSU_SERVO.step.neg),
                            longint'(`MTSU_SERVO.step.sec), int'(`MTSU_SERVO.step.ns));
        u_tod_mon.expect_step(`MTSU_SERVO.step.neg, longint'(`MTSU_SERVO.step.sec),
                              longint'(`MTSU_SERVO.step.ns));
        if (!`MTSU_SERVO.step_req) begin
          servo_fail("step acknowledged with no request");
        end
      end
    end
  end

  // ==========================================================================
  // Reference clock
  // ==========================================================================

  bit     servo_ref_on;
  bit     servo_ref_pps;
  longint servo_ref_drop[$];
  real    servo_ref_period;
  real    servo_pps_width;
  longint servo_ref_next;
  int     servo_mbx_seq;

  // true time error of the time of day against the reference, at the cycle
  // now visible on the bus
  function automatic real servo_true_error();
    tod_t t = `MTSU_TOD_BUS;
    real  at = $floor($realtime / CORE_PERIOD_NS) * CORE_PERIOD_NS;
    real  tod_ns = real'(t.sec) * 1e9 + real'(t.ns) + real'(t.frac) / 65536.0;

    return tod_ns - mtsu_servo_model_ref_at(at);
  endfunction

  // The reference is set ofs_ns behind the time of day and ppm slower than
  // simulation time, with uniform noise on every sample.
  task automatic servo_ref_start(input real ofs_ns, input real ppm, input real noise_ns);
    snap_t s;
    real   tod_ns;

    snapshot(s);
    tod_ns = real'(s.sec) * 1e9 + real'(s.ns) + real'(s.frac) / 65536.0;
    mtsu_servo_model_ref_set(s.t_ns, tod_ns - ofs_ns, ppm, noise_ns, seed);
    servo_ref_next = longint'($floor(mtsu_servo_model_ref_at($realtime + 5000.0) /
                                     servo_ref_period)) + 1;
    servo_ref_on = 1'b1;
  endtask

  function automatic bit servo_ref_dropped(input longint tick);
    foreach (servo_ref_drop[i]) begin
      if (servo_ref_drop[i] == tick) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // PPS pulses at the reference ticks, scheduled a few us ahead
  initial begin
    servo_ref_on = 1'b0;
    servo_ref_pps = 1'b1;
    servo_ref_period = 100_000.0;
    servo_pps_width = 10_000.0;
    forever begin
      real t_tick;

      if (!servo_ref_on || !servo_ref_pps) begin
        #1000.0;
        continue;
      end
      t_tick = mtsu_servo_model_ref_tick(servo_ref_next, servo_ref_period);
      // The wait is capped, because a test may move the reference earlier
      // while the next tick is awaited.
      if (t_tick - $realtime > 4000.0) begin
        #((t_tick - $realtime - 3000.0 < 2000.0) ? t_tick - $realtime - 3000.0 : 2000.0);
        continue;
      end
      if (t_tick > $realtime + 10.0 && !servo_ref_dropped(servo_ref_next)) begin
        u_pps.pulse(t_tick + mtsu_servo_model_ref_noise(), servo_pps_width);
      end
      servo_ref_next++;
    end
  end

  // host mailbox: the true offset at a snapshot, then the three writes
  task automatic servo_mbx_sample(input real extra_ns);
    snap_t  s;
    real    tod_ns;
    real    ofs;
    longint raw;

    snapshot(s);
    tod_ns = real'(s.sec) * 1e9 + real'(s.ns) + real'(s.frac) / 65536.0;
    ofs = tod_ns - mtsu_servo_model_ref_at(s.t_ns) + mtsu_servo_model_ref_noise() + extra_ns;
    raw = longint'(ofs * 65536.0);
    reg_write(R_SRV_MBX_OFS_LO, raw[31:0]);
    reg_write(R_SRV_MBX_OFS_HI, {16'h0, raw[47:32]});
    servo_mbx_seq++;
    reg_write(R_SRV_MBX_SEQ, 32'(servo_mbx_seq & 16'hffff));
  endtask

  // ==========================================================================
  // Bring-up and settings
  // ==========================================================================

  // Lanes stay idle and ports disabled unless a test needs traffic, and the
  // periodic snapshot check is left to the time-of-day monitor because the
  // servo slews the rate.
  task automatic servo_bring_up();
    mtsu_model_init(NPORTS, seed);
    mtsu_model_set_interval(interval);
    lane_rst_n = '1;
    reset_core(20.0);
    repeat (200) @(posedge clk);
    anchor_tod();
    tod_monitor_on = 1'b0;
    servo_mbx_seq = 0;
  endtask

  // gains kp and ki per update over interval_ns, N and M, thresholds in ns
  task automatic servo_program(input int src, input real interval_ns, input real kp,
                               input real ki, input int n, input int m, input int step_ns,
                               input int outlier_ns, input longint holdover_ns);
    real cycles = interval_ns / CORE_PERIOD_NS;

    reg_write(R_SERVO_KP, 32'(longint'(kp * SERVO_TWO_40 / cycles)));
    reg_write(R_SERVO_KI, 32'(longint'(ki * SERVO_TWO_40 / cycles)));
    reg_write(R_SERVO_SLOPE_GAIN, 32'(longint'(SERVO_TWO_40 / (real'(n - 1) * cycles))));
    reg_write(R_SERVO_STEP_THR, 32'(step_ns));
    reg_write(R_SERVO_STEP_CNT_N, 32'(n));
    reg_write(R_SERVO_OUTL_THR, 32'(outlier_ns));
    reg_write(R_SERVO_OUTL_CNT_M, 32'(m));
    reg_write(R_SERVO_INTERVAL, 32'(longint'(interval_ns)));
    reg_write(R_SERVO_HOLDOVER, 32'(holdover_ns));
    reg_write(R_SERVO_CTRL, {30'h0, src[0], 1'b0});
  endtask

  task automatic servo_enable(input int src);
    reg_write(R_SERVO_CTRL, {30'h0, src[0], 1'b1});
  endtask

  task automatic servo_pps_setup(input real period_ns);
    servo_ref_pps = 1'b1;
    servo_ref_period = period_ns;
    servo_pps_width = period_ns / 10.0;
    reg_write(R_REF_PERIOD, 32'(longint'(period_ns)));
    reg_write(R_PPS_WIDTH, 32'd1000);
    reg_write(R_SRV_PPS_WINDOW, 32'd2000);
    reg_write(R_SRV_REF_CTRL, 32'h000C0001);
  endtask

  task automatic servo_mbx_setup();
    servo_ref_pps = 1'b0;
    reg_write(R_SRV_MBX_CTRL, 32'h1);
  endtask

  task automatic servo_read48(input logic [15:0] lo_addr, output longint value);
    logic [31:0] lo;
    logic [31:0] hi;

    reg_read(lo_addr, lo);
    reg_read(lo_addr + 16'h4, hi);
    value = longint'({{16{hi[15]}}, hi[15:0], lo});
  endtask

  task automatic servo_expect_count(input logic [15:0] addr, input int expected,
                                    input string name);
    logic [31:0] data;

    reg_read(addr, data);
    $display("%s reads %0d, %0d expected", name, data, expected);
    if (int'(data) != expected) begin
      tb_error($sformatf("%s reads %0d, %0d expected", name, data, expected));
    end
  endtask

  // Before the end-of-test snapshot, the servo is disabled so the rate
  // returns to the RATE register, and the model is anchored again.
  task automatic servo_finish();
    reg_write(R_SERVO_CTRL, 32'h0);
    servo_ref_on = 1'b0;
    repeat (100) @(posedge clk);
    check_start = 1'b0;
    anchor_tod();
    $display("servo updates checked against the model: %0d (%0d step count, %0d step, %0d rejected, %0d PI), %0d steps issued, %0d holdover entries, %0d exits",
             servo_updates, servo_kinds[UPD_STEP_COUNT], servo_kinds[UPD_STEP],
             servo_kinds[UPD_REJECT], servo_kinds[UPD_PI], servo_steps, servo_hold_enters,
             servo_hold_leaves);
  endtask

  // wait for count updates, or time out
  task automatic servo_wait_updates(input int count, input real timeout_ns);
    int  target = servo_updates + count;
    real t0 = $realtime;

    while (servo_updates < target && $realtime - t0 < timeout_ns) begin
      #1000.0;
    end
    if (servo_updates < target) begin
      tb_error($sformatf("only %0d of %0d servo updates within %.0f us",
                         count - (target - servo_updates), count, timeout_ns / 1000.0));
    end
  endtask

  // ==========================================================================
  // Error measurement
  // ==========================================================================

  // The true error is sampled every 64 cycles. A sample above the bound marks
  // the update count at which it was seen and restarts the worst error, so at
  // the end the worst error is the one after convergence.
  bit  servo_measure_on;
  real servo_error_bound;
  real servo_last_error;
  real servo_worst_ns;
  real servo_worst_all;
  int  servo_last_violation;

  // Falling edge n closes core cycle n, so the samples fall on edges 1, 65,
  // 129 and so on, woken by a static block rather than a per-cycle wait.
  event servo_sample;

  always @(negedge clk) begin
    if (core_cycles % 64 == 1) begin
      ->servo_sample;
    end
  end

  initial begin
    servo_measure_on = 1'b0;
    servo_error_bound = 5.0;
    forever begin
      @(servo_sample);
      if (servo_measure_on) begin
        real e;
        real magnitude;

        e = servo_true_error();
        magnitude = (e < 0.0) ? -e : e;
        servo_last_error = e;
        if (magnitude > servo_worst_all) begin
          servo_worst_all = magnitude;
        end
        if (magnitude >= servo_error_bound) begin
          servo_last_violation = servo_updates;
          servo_worst_ns = 0.0;
        end else if (magnitude > servo_worst_ns) begin
          servo_worst_ns = magnitude;
        end
      end
    end
  end

  task automatic servo_measure_from();
    servo_worst_ns = 0.0;
    servo_worst_all = 0.0;
    servo_last_violation = servo_updates - 1;
    servo_measure_on = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // PPS loop from an offset and frequency error: the step run, one step, the
  // updates within which the error came under the bound for good, and the
  // worst error from update hold_from after the step on
  task automatic servo_lock(input real ofs_ns, input real ppm, input real interval_ns,
                            input real period_ns, input int n, input int updates_after,
                            input int hold_from, output int converged, output real worst_ns);
    int  steps_before = servo_kinds[UPD_STEP];
    int  step_update;
    real t0 = $realtime;

    servo_pps_setup(period_ns);
    servo_program(0, interval_ns, 0.5, 0.1, n, 3, 1000, 0, 64'd3_000_000_000);
    servo_ref_start(ofs_ns, ppm, 2.0);
    servo_enable(0);
    while (servo_kinds[UPD_STEP] == steps_before && $realtime - t0 < real'(n + 3) * interval_ns) begin
      #1000.0;
    end
    if (servo_kinds[UPD_STEP] == steps_before) begin
      tb_error("no servo step from the initial offset");
    end
    step_update = servo_updates;
    #5000.0;
    servo_measure_from();
    servo_last_violation = step_update - 1;
    for (int i = 1; i <= updates_after; i++) begin
      servo_wait_updates(1, 2.0 * interval_ns);
      $display("update %0d after the step: kind %0d, true error %.3f ns, F %.3f ppm", i,
               servo_update_kind[$], servo_true_error(), servo_ppm(`MTSU_SERVO.stat.freq));
      if (i == hold_from) begin
        servo_worst_all = 0.0;
      end
    end
    converged = servo_last_violation + 1 - step_update;
    worst_ns = servo_worst_all;
    if (servo_kinds[UPD_STEP] - steps_before != 1) begin
      tb_error($sformatf("%0d servo steps, one expected", servo_kinds[UPD_STEP] - steps_before));
    end
  endtask

  task automatic test_servo_convergence();
    real interval_ns = 1_000_000.0;
    real period_ns;
    int  converged;
    real worst_ns;

    // one pulse per interval, so every pulse is used
    void'($value$plusargs("SERVO_INTERVAL=%f", interval_ns));
    period_ns = interval_ns;
    servo_bring_up();
    servo_lock(20_000.0, 50.0, interval_ns, period_ns, 3, 26, 20, converged, worst_ns);
    $display("servo convergence: interval %.0f us, PPS period %.0f us, error under 5 ns for good from update %0d after the step, worst error after that %.3f ns, over updates 20 to 26 %.3f ns, F %.3f ppm",
             interval_ns / 1000.0, period_ns / 1000.0, converged, servo_worst_ns, worst_ns,
             servo_ppm(`MTSU_SERVO.stat.freq));
    if (converged > 20 || worst_ns >= 5.0) begin
      tb_error($sformatf("error not held under 5 ns within 20 updates of the step (from update %0d, worst %.3f ns)",
                         converged, worst_ns));
    end
    servo_expect_count(R_SERVO_STEP_CNT, 1, "SERVO_STEP_CNT");
    servo_finish();
  endtask

  task automatic test_servo_step_after_lock();
    int     converged;
    real    worst_ns;
    longint freq_before;
    longint freq_after;
    int     steps_before;

    servo_bring_up();
    servo_lock(20_000.0, 50.0, 400_000.0, 400_000.0, 3, 12, 8, converged, worst_ns);
    servo_read48(R_SERVO_FREQ_LO, freq_before);
    $display("locked: F %.3f ppm, worst error %.3f ns", real'(freq_before) / real'(RATE_NOMINAL) *
             1e6, worst_ns);

    // the reference phase moves by 20 us
    servo_measure_on = 1'b0;
    steps_before = servo_kinds[UPD_STEP];
    mtsu_servo_model_ref_shift($realtime, 20_000.0);
    $display("%0t reference phase moved by 20 us", $realtime);
    servo_wait_updates(6, 9.0 * 400_000.0);
    servo_measure_from();
    servo_wait_updates(8, 11.0 * 400_000.0);
    servo_read48(R_SERVO_FREQ_LO, freq_after);
    $display("after the phase move: F %.3f ppm, %0d steps, worst error %.3f ns",
             real'(freq_after) / real'(RATE_NOMINAL) * 1e6, servo_kinds[UPD_STEP] - steps_before,
             servo_worst_all);
    if (servo_kinds[UPD_STEP] - steps_before != 1) begin
      tb_error("the phase move did not give exactly one step");
    end
    if (real'(freq_after - freq_before) / real'(RATE_NOMINAL) * 1e6 > 2.0 ||
        real'(freq_before - freq_after) / real'(RATE_NOMINAL) * 1e6 > 2.0) begin
      tb_error("the frequency term moved by more than 2 ppm across the step");
    end
    if (servo_worst_all >= 5.0) begin
      tb_error("error above 5 ns after the step");
    end
    servo_expect_count(R_SERVO_STEP_CNT, 2, "SERVO_STEP_CNT");
    servo_finish();
  endtask

  task automatic test_servo_source_switch();
    int          converged;
    real         worst_ns;
    logic [31:0] data;
    int          leaves;

    servo_bring_up();
    servo_lock(5_000.0, 20.0, 200_000.0, 100_000.0, 2, 6, 4, converged, worst_ns);
    reg_write(R_SERVO_HOLDOVER, 32'd700_000);

    // PPS dies, holdover follows
    servo_ref_pps = 1'b0;
    #1_000_000.0;
    reg_read(R_SERVO_STATUS, data);
    if (data[1:0] != 2'd3) begin
      tb_error($sformatf("SERVO_STATUS %h after the PPS stopped, holdover expected", data));
    end
    servo_expect_count(R_SERVO_HOLD_CNT, 1, "SERVO_HOLD_CNT");

    // the mailbox takes over at its next sample
    leaves = servo_hold_leaves;
    servo_mbx_setup();
    reg_write(R_SERVO_CTRL, 32'h3);
    #20_000.0;
    servo_mbx_sample(0.0);
    #5_000.0;
    if (servo_hold_leaves != leaves + 1) begin
      tb_error("the first mailbox sample did not leave holdover");
    end
    reg_read(R_SERVO_STATUS, data);
    if (data[1:0] == 2'd3) begin
      tb_error($sformatf("SERVO_STATUS %h after a mailbox sample, still in holdover", data));
    end
    for (int i = 0; i < 5; i++) begin
      #200_000.0;
      servo_mbx_sample(0.0);
    end
    reg_read(R_REF_IRQ_STAT, data);
    if (!data[IRQ_HOLD_ENTER] || !data[IRQ_HOLD_LEAVE]) begin
      tb_error($sformatf("REF_IRQ_STATUS %h, HOLD_ENTER and HOLD_LEAVE expected", data));
    end
    servo_finish();
  endtask

  task automatic test_servo_holdover();
    int     converged;
    real    worst_ns;
    longint freq_hold;
    longint freq_now;
    real    t_hold;
    real    e_hold;
    real    rel;
    real    predicted;
    real    allowed;

    servo_bring_up();
    servo_lock(3_000.0, -30.0, 200_000.0, 100_000.0, 2, 10, 6, converged, worst_ns);
    reg_write(R_SERVO_HOLDOVER, 32'd500_000);

    // reference lost
    servo_ref_pps = 1'b0;
    #700_000.0;
    if (!mtsu_servo_model_holdover()) begin
      tb_error("the model did not enter holdover");
    end
    servo_read48(R_SERVO_FREQ_LO, freq_hold);
    t_hold = $realtime;
    e_hold = servo_last_error;

    // frozen frequency, drift as the model's frequency predicts
    for (int i = 0; i < 4; i++) begin
      #500_000.0;
      servo_read48(R_SERVO_FREQ_LO, freq_now);
      if (freq_now != freq_hold) begin
        tb_error($sformatf("SERVO_FREQ moved in holdover from %0d to %0d", freq_hold, freq_now));
      end
    end
    rel = (real'(RATE_NOMINAL) + mtsu_servo_model_live_freq()) / SERVO_TWO_40 / CORE_PERIOD_NS -
        1.0 / (1.0 - 30.0e-6);
    predicted = e_hold + rel * ($realtime - t_hold);
    allowed = 1.0 + 1024.0 / real'(RATE_NOMINAL) * ($realtime - t_hold);
    $display("holdover drift: %.3f ns in %.0f us, model predicts %.3f ns, bound %.3f ns",
             servo_last_error - e_hold, ($realtime - t_hold) / 1000.0, predicted - e_hold,
             allowed);
    if (servo_last_error - predicted > allowed || predicted - servo_last_error > allowed) begin
      tb_error("holdover drift outside the model's bound");
    end

    // recovery
    servo_ref_pps = 1'b1;
    servo_ref_next = longint'($floor(mtsu_servo_model_ref_at($realtime + 5000.0) /
                                     servo_ref_period)) + 1;
    servo_wait_updates(5, 1_400_000.0);
    servo_measure_from();
    servo_wait_updates(10, 2_600_000.0);
    $display("after recovery: worst error %.3f ns", servo_worst_all);
    if (servo_hold_leaves == 0) begin
      tb_error("holdover never left");
    end
    if (servo_worst_all >= 5.0) begin
      tb_error("error above 5 ns after recovery");
    end
    servo_finish();
  endtask

  task automatic test_servo_outlier();
    int rejects;
    int first;

    servo_bring_up();
    servo_mbx_setup();
    servo_program(1, 100_000.0, 0.5, 0.1, 2, 3, 1000, 50, 64'd3_000_000_000);
    servo_ref_start(20.0, 10.0, 2.0);
    servo_enable(1);
    for (int i = 0; i < 12; i++) begin
      servo_mbx_sample(0.0);
      #100_000.0;
    end

    // single outliers, each followed by a good sample
    rejects = servo_kinds[UPD_REJECT];
    for (int i = 0; i < 3; i++) begin
      servo_mbx_sample((i % 2 == 0) ? 400.0 : -250.0);
      #100_000.0;
      servo_mbx_sample(0.0);
      #100_000.0;
    end
    if (servo_kinds[UPD_REJECT] - rejects != 3) begin
      tb_error($sformatf("%0d single outliers rejected, 3 expected",
                         servo_kinds[UPD_REJECT] - rejects));
    end

    // the reference really moves by 300 ns, accepted at the third sample
    first = servo_update_kind.size();
    mtsu_servo_model_ref_shift($realtime, -300.0);
    for (int i = 0; i < 8; i++) begin
      servo_mbx_sample(0.0);
      #100_000.0;
    end
    if (servo_update_kind.size() < first + 3 || servo_update_kind[first] != UPD_REJECT ||
        servo_update_kind[first+1] != UPD_REJECT || servo_update_kind[first+2] != UPD_PI) begin
      tb_error("a run of three agreeing samples was not accepted at its third");
    end
    servo_expect_count(R_SERVO_OUTL_CNT, servo_kinds[UPD_REJECT], "SERVO_OUTLIER_CNT");
    servo_finish();
  endtask

  task automatic test_servo_step_traffic();
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 256, 0, 2);
    settle();
    servo_mbx_setup();
    servo_program(1, 20_000.0, 0.5, 0.1, 2, 3, 1000, 0, 64'd3_000_000_000);
    servo_enable(1);

    // constant offsets, so the slope and the rate stay exactly nominal
    for (int i = 0; i < 2; i++) begin
      reg_write(R_SRV_MBX_OFS_LO, 32'(20_000 * 65536));
      reg_write(R_SRV_MBX_OFS_HI, 32'h0);
      servo_mbx_seq++;
      reg_write(R_SRV_MBX_SEQ, 32'(servo_mbx_seq));
      #20_000.0;
    end
    if (servo_steps != 1) begin
      tb_error($sformatf("%0d servo steps under traffic, 1 expected", servo_steps));
    end
    for (int i = 0; i < 3; i++) begin
      reg_write(R_SRV_MBX_OFS_LO, 32'h0);
      reg_write(R_SRV_MBX_OFS_HI, 32'h0);
      servo_mbx_seq++;
      reg_write(R_SRV_MBX_SEQ, 32'(servo_mbx_seq));
      #20_000.0;
    end
    drain(50000.0);
    reg_write(R_SERVO_CTRL, 32'h0);
  endtask

  task automatic test_servo_reset();
    logic [31:0] data;
    logic [1:0]  resp;
    real         t_release;

    servo_bring_up();
    servo_mbx_setup();
    servo_program(1, 50_000.0, 0.5, 0.1, 3, 3, 1000, 0, 64'd3_000_000_000);
    servo_ref_start(3_000.0, 20.0, 2.0);
    servo_enable(1);
    for (int i = 0; i < 4; i++) begin
      servo_mbx_sample(0.0);
      #50_000.0;
    end

    // core reset with a read of SERVO_CTRL presented in it
    #0.37;
    rst_n = 1'b0;
    fork
      release_core_reset(t_release);
      u_axil.read(R_SERVO_CTRL, data, resp);
    join
    $display("read presented in reset accepted %.2f cycles after the release, SERVO_CTRL %h",
             (u_axil.last_ar_ns - t_release) / CORE_PERIOD_NS, data);
    check_first_cycle("read", u_axil.last_ar_ns - t_release);
    if (data != 32'h0 || resp != 2'b00) begin
      tb_error($sformatf("first read after core reset returned %h, response %0d", data, resp));
    end
    reg_read(R_SERVO_FREQ_LO, data);
    if (data != 32'h0) begin
      tb_error($sformatf("SERVO_FREQ_LO %h after the core reset", data));
    end
    servo_expect_count(R_SERVO_UPDATE_CNT, 0, "SERVO_UPDATE_CNT");

    // the loop runs again
    reset_release_ns = t_release;
    repeat (200) @(posedge clk);
    anchor_tod();
    tod_monitor_on = 1'b0;
    servo_mbx_seq = 0;
    servo_mbx_setup();
    servo_program(1, 50_000.0, 0.5, 0.1, 3, 3, 1000, 0, 64'd3_000_000_000);
    servo_ref_start(3_000.0, 20.0, 2.0);
    servo_enable(1);
    for (int i = 0; i < 8; i++) begin
      servo_mbx_sample(0.0);
      #50_000.0;
    end
    servo_expect_count(R_SERVO_UPDATE_CNT, 8, "SERVO_UPDATE_CNT");
    servo_finish();
  endtask

  task automatic servo_interval_run(input real interval_ns, input real ofs_ns, input int count);
    int from;

    servo_program(1, interval_ns, 0.5, 0.1, 3, 3, 1000, 0, 64'd3_000_000_000);
    servo_ref_start(ofs_ns, 20.0, 2.0);
    servo_enable(1);
    for (int i = 0; i < count; i++) begin
      servo_mbx_sample(0.0);
      #(interval_ns - 200.0);
      if (i == count / 2) begin
        servo_measure_from();
        from = servo_updates;
      end
    end
    $display("interval %.0f us: %0d updates, error under 5 ns in the second half from update %0d, F %.3f ppm",
             interval_ns / 1000.0, servo_updates - from, servo_last_violation + 1 - from,
             servo_ppm(`MTSU_SERVO.stat.freq));
    if (servo_last_violation >= from) begin
      tb_error("loop error above 5 ns in the second half");
    end
    reg_write(R_SERVO_CTRL, 32'h2);
    servo_measure_on = 1'b0;
  endtask

  task automatic test_servo_interval();
    servo_bring_up();
    servo_mbx_setup();
    servo_interval_run(10_000.0, 5.0, 60);
    servo_interval_run(200_000.0, 40.0, 30);
    servo_finish();
  endtask

  // ==========================================================================
  // Update grid
  // ==========================================================================

  // The grid rule applied to the recorded samples from index first on, with
  // interval and tolerance in ns. It returns the number of samples whose use
  // differs from the rule and the number used.
  function automatic void servo_grid_rule(input int first, input real interval_ns,
                                          input real tolerance_ns, output int wrong,
                                          output int used);
    longint step = longint'(interval_ns * 65536.0);
    longint tolerance = longint'(tolerance_ns * 65536.0);
    longint boundary;

    wrong = 0;
    used = 0;
    for (int i = first; i < servo_grid_tb.size(); i++) begin
      bit expect_used;

      if (i == first) begin
        expect_used = 1'b1;
        boundary = servo_grid_tb[i];
      end else begin
        expect_used = servo_grid_tb[i] >= boundary + step - tolerance;
        if (expect_used) begin
          boundary += step;
          if (servo_grid_tb[i] >= boundary + step - tolerance) begin
            boundary = servo_grid_tb[i];
          end
        end
      end
      used += int'(expect_used);
      if (expect_used != servo_grid_used[i]) begin
        wrong++;
        tb_error($sformatf("sample %0d at time base %.1f ns %s, the grid rule %s it",
                           i - first, real'(servo_grid_tb[i] - servo_grid_tb[first]) / 65536.0,
                           servo_grid_used[i] ? "used" : "discarded",
                           expect_used ? "uses" : "discards"));
      end
    end
  endfunction

  // Used samples from index first on: their count, and the worst departure
  // of their spacing from a whole number of intervals, in intervals
  function automatic void servo_grid_spacing(input int first, input real interval_ns,
                                             output int count, output string spacing,
                                             output real worst);
    longint last = -1;

    count = 0;
    spacing = "";
    worst = 0.0;
    for (int i = first; i < servo_grid_tb.size(); i++) begin
      if (servo_grid_used[i]) begin
        if (last >= 0) begin
          real gap = real'(servo_grid_tb[i] - last) / 65536.0 / interval_ns;
          real miss = gap - $floor(gap + 0.5);

          spacing = {spacing, $sformatf(" %.3f", gap)};
          if (miss < 0.0) begin
            miss = -miss;
          end
          if (miss > worst) begin
            worst = miss;
          end
        end
        last = servo_grid_tb[i];
        count++;
      end
    end
  endfunction

  // PPS source with SERVO_INTERVAL k periods over a span of periods, with
  // up to two pulses missing, given by their distance from the first used
  // one (0 for none)
  task automatic servo_grid_pps(input real period_ns, input int k, input int span,
                                input int drop_first, input int drop_second,
                                input int used_expected);
    int    first;
    int    wrong;
    int    used;
    int    count;
    real   worst;
    string spacing;
    real   t0;
    real   interval_ns = period_ns * real'(k);
    longint first_tick;

    reg_write(R_SERVO_CTRL, 32'h0);
    servo_program(0, interval_ns, 0.5, 0.1, 3, 3, 1000, 0, 64'd3_000_000_000);
    first = servo_grid_tb.size();
    servo_enable(0);

    // pulses numbered from the first used one
    t0 = $realtime;
    forever begin
      int found = -1;

      for (int i = first; i < servo_grid_used.size(); i++) begin
        if (servo_grid_used[i]) begin
          found = i;
          break;
        end
      end
      if (found >= 0) begin
        first = found;
        break;
      end
      if ($realtime - t0 > 3.0 * period_ns) begin
        tb_error("no PPS sample used after the servo was enabled");
        return;
      end
      #500.0;
    end
    first_tick = longint'($floor(mtsu_servo_model_ref_at(servo_grid_t[first]) / period_ns));
    servo_ref_drop.delete();
    if (drop_first > 0) begin
      servo_ref_drop.push_back(first_tick + longint'(drop_first));
    end
    if (drop_second > 0) begin
      servo_ref_drop.push_back(first_tick + longint'(drop_second));
    end
    #((real'(span) - 0.5) * period_ns);
    servo_ref_drop.delete();

    servo_grid_rule(first, interval_ns, period_ns / 2.0, wrong, used);
    servo_grid_spacing(first, interval_ns, count, spacing, worst);
    $display("PPS period %.0f us, k %0d, %0d pulses missing: %0d of %0d samples used in %0d periods, %0d expected, spacing in intervals%s",
             period_ns / 1000.0, k, int'(drop_first > 0) + int'(drop_second > 0), count,
             servo_grid_tb.size() - first, span,
             used_expected, spacing);
    if (count != used_expected || used != used_expected) begin
      tb_error($sformatf("%0d updates at k %0d, %0d by the grid rule, %0d expected", count, k,
                         used, used_expected));
    end
    if (drop_first == 0 && worst > 0.001) begin
      tb_error($sformatf("updates off the grid of k periods by %.4f intervals", worst));
    end
  endtask

  // Mailbox samples written at the given instants, in intervals from the
  // first, with G an eighth of the interval
  task automatic servo_grid_mailbox(input real interval_ns, input real at[$],
                                    input int used_expected);
    int    first;
    int    wrong;
    int    used;
    int    count;
    real   worst;
    string spacing;
    real   t0;

    reg_write(R_SERVO_CTRL, 32'h2);
    servo_program(1, interval_ns, 0.5, 0.1, 3, 3, 1000, 0, 64'd3_000_000_000);
    first = servo_grid_tb.size();
    servo_enable(1);
    #2000.0;
    t0 = $realtime;
    foreach (at[i]) begin
      real wait_ns = t0 + at[i] * interval_ns - $realtime;

      if (wait_ns > 0.0) begin
        #(wait_ns);
      end
      servo_mbx_sample(0.0);
    end
    #2000.0;
    servo_grid_rule(first, interval_ns, interval_ns / 8.0, wrong, used);
    servo_grid_spacing(first, interval_ns, count, spacing, worst);
    $display("mailbox interval %.0f us: %0d of %0d samples used, %0d expected, spacing in intervals%s",
             interval_ns / 1000.0, count, servo_grid_tb.size() - first, used_expected, spacing);
    if (servo_grid_tb.size() - first != at.size()) begin
      tb_error($sformatf("%0d mailbox samples reached the servo, %0d written",
                         servo_grid_tb.size() - first, at.size()));
    end
    if (count != used_expected || used != used_expected) begin
      tb_error($sformatf("%0d updates, %0d by the grid rule, %0d expected", count, used,
                         used_expected));
    end
  endtask

  // Every k-th pulse over a fixed span at k of 1 to 4, a missing pulse on
  // the grid and off it, and mailbox samples early, late, between
  // boundaries and after a gap at two intervals
  task automatic test_servo_grid();
    string part = "all";
    real   period_ns = 20_000.0;
    real   at[$];

    void'($value$plusargs("GRID=%s", part));
    servo_bring_up();
    if (part == "all" || part == "pps" || part == "missing") begin
      servo_pps_setup(period_ns);
      servo_ref_start(30.0, 5.0, 2.0);
      #(3.0 * period_ns);
    end
    if (part == "all" || part == "pps") begin
      for (int k = 1; k <= 4; k++) begin
        servo_grid_pps(period_ns, k, 12, 0, 0, 11 / k + 1);
      end
    end
    if (part == "all" || part == "missing") begin
      servo_grid_pps(period_ns, 1, 8, 3, 0, 7);
      servo_grid_pps(period_ns, 2, 12, 4, 9, 6);
      servo_grid_pps(period_ns, 3, 12, 6, 0, 4);
    end
    if (part == "all" || part == "mailbox") begin
      servo_ref_on = 1'b0;
      servo_mbx_setup();
      servo_ref_start(30.0, 5.0, 2.0);
      at = '{0.0, 1.03, 1.97, 2.5, 3.02, 3.8, 4.01, 4.96, 6.04, 9.0, 10.02, 10.97};
      servo_grid_mailbox(20_000.0, at, 10);
      servo_grid_mailbox(100_000.0, at, 10);
    end
    servo_finish();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_servo_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "servo_convergence":     test_servo_convergence();
      "servo_step_after_lock": test_servo_step_after_lock();
      "servo_source_switch":   test_servo_source_switch();
      "servo_holdover":        test_servo_holdover();
      "servo_outlier":         test_servo_outlier();
      "servo_step_traffic":    test_servo_step_traffic();
      "servo_reset":           test_servo_reset();
      "servo_interval":        test_servo_interval();
      "servo_grid":            test_servo_grid();
      default:                 found = 1'b0;
    endcase
  endtask
