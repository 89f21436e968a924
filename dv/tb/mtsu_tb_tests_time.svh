// ============================================================================
// mtsu_tb_tests_time.svh : steps, PPS output settings and stale samples
// ============================================================================

  // ==========================================================================
  // Placement helpers
  // ==========================================================================

  // one applied rate in ns with 16 fraction bits
  localparam longint TT_RATE16 = longint'(RATE_NOMINAL >> 24);

  longint tt_period_reg;
  int     tt_mismatches;

  task automatic tt_set_period(input longint period_ns);
    reg_write(R_REF_PERIOD, 32'(period_ns));
    tt_period_reg = period_ns;
  endtask

  // Time of day at edge r, in ns with 16 fraction bits, if no other step
  // lands before it
  function automatic longint tt_tod_at(input longint r);
    return mtsu_pps_model_peek_tod(r);
  endfunction

  // Step amount in whole ns that brings the time of day at edge r to half
  // a rate short of tick, so the tick rises on edge r
  function automatic longint tt_amount_for(input longint r, input longint tick_ns);
    longint t = tt_tod_at(r);
    longint gap = tick_ns * 65536 - TT_RATE16 / 2 - t;

    return gap >= 0 ? (gap + 32768) / 65536 : -((-gap + 32768) / 65536);
  endfunction

  // the first multiple of mult at or after from_ns that is not a multiple
  // of not_mult
  function automatic longint tt_tick_after(input longint from_ns, input longint mult,
                                           input longint not_mult);
    longint z = (from_ns / mult + 1) * mult;

    while (not_mult > 0 && z % not_mult == 0) begin
      z += mult;
    end
    return z;
  endfunction

  // the nearest multiple of mult to near_ns that is not a multiple of not_mult
  function automatic longint tt_tick_near(input longint near_ns, input longint mult,
                                          input longint not_mult);
    longint below = (near_ns / mult) * mult;
    longint above = below + mult;

    for (int k = 0; k < 64; k++) begin
      if (above % not_mult != 0) begin
        return above;
      end
      if (below % not_mult != 0) begin
        return below;
      end
      above += mult;
      below -= mult;
    end
    return above;
  endfunction

  // Setup step requested at edge s0 that puts a tick of mult, and not of
  // not_mult, on edge r of the stepped time
  task automatic tt_setup_tick(input longint s0, input longint r, input longint mult,
                               input longint not_mult, output longint tick_ns);
    longint amount;

    tick_ns = tt_tick_after(tt_tod_at(r) / 65536 + 100_000, mult, not_mult);
    amount = tt_amount_for(r, tick_ns);
    tt_load_step(amount);
    tt_issue_at(amount, s0);
  endtask

  task automatic tt_wait_edge(input longint n);
    while (longint'(core_cycles) < n) begin
      @(negedge clk);
    end
  endtask

  // STEP_CTRL.BUSY read back to back from the ISSUE write at edge w until it
  // clears. A read samples in the cycle after its AR handshake, and BUSY must
  // be set there from the cycle after edge w until the landing at w + 59.
  task automatic tt_busy_poll(input string name, input longint w);
    logic [31:0] data;
    int          reads = 0;
    longint      clear = -1;

    forever begin
      longint sampled;

      reg_read(R_STEP_CTRL, data);
      sampled = tt_edge_of(u_axil.last_ar_ns) + 2;
      reads++;
      if (sampled >= w + 1 && sampled <= w + TT_LAND_EDGES && !data[31]) begin
        tb_error($sformatf("%s: STEP_CTRL.BUSY clear in cycle %0d after the request, before the landing",
                           name, sampled - w));
      end
      if (sampled >= w + 66 && data[31]) begin
        tb_error($sformatf("%s: STEP_CTRL.BUSY still set in cycle %0d after the request", name,
                           sampled - w));
      end
      if (!data[31] && sampled > w) begin
        clear = sampled - w;
        break;
      end
      if (reads > 100) begin
        tb_error($sformatf("%s: STEP_CTRL.BUSY never cleared", name));
        break;
      end
    end
    $display("%s: %0d reads of STEP_CTRL, BUSY first read clear in cycle %0d after the request",
             name, reads, clear);
  endtask

  // ==========================================================================
  // Steps in the first cycles after the core reset
  // ==========================================================================

  // A core reset with the STEP_CTRL write presented in it, accepted in the
  // first cycle the register port allows (delay < 0, a step of size zero)
  // or after a STEP_NS write and delay more cycles. REF_PERIOD and PPS_WIDTH
  // follow at once, while the step searches. A second step is requested as
  // soon as BUSY reads clear, placed so that a tick rises 20 edges after it
  // lands, and every pulse from 200 cycles after the release is checked.
  task automatic tt_reset_case(input int index, input int delay);
    string      name = $sformatf("reset case %0d, delay %0d", index, delay);
    logic [1:0] resp;
    real        t_release;
    longint     first = (delay < 0) ? 0 : 999_985_000 + 37 * index;
    longint     second;
    longint     w1;
    longint     w2;
    longint     land2;
    longint     tick;
    int         errors;
    snap_t      s;

    #0.37;
    rst_n = 1'b0;
    fork
      begin
        release_core_reset(t_release);
        reset_release_ns = t_release;
        u_tod_mon.expect_step(1'b0, 0, first);
      end
      begin
        if (delay >= 0) begin
          u_axil.write(R_STEP_NS, 32'(first), resp);
          if (resp != 2'b00) begin
            tb_error($sformatf("%s: STEP_NS write responded %0d", name, resp));
          end
          repeat (delay) @(negedge clk);
        end
        u_axil.write(R_STEP_CTRL, 32'h1, resp);
        if (resp != 2'b00) begin
          tb_error($sformatf("%s: ISSUE write responded %0d", name, resp));
        end
      end
    join
    if (delay < 0) begin
      check_first_cycle("ISSUE write", u_axil.last_aw_ns - t_release);
    end
    w1 = tt_steps.size() != 0 ? tt_steps[0].at_edge : -1;
    $display("%s: ISSUE took effect at edge %0d, %0d edges after the release", name, w1,
             w1 - tt_release_edge);

    // settings during the search of the first step
    tt_set_period(10_000);
    reg_write(R_PPS_WIDTH, 32'd1_000);
    tt_busy_poll(name, w1);
    tt_anchor(name);

    // second step as soon as BUSY allows, landing 20 edges before a tick
    @(negedge clk);
    w2 = longint'(core_cycles) + 40;
    land2 = w2 + TT_LAND_EDGES;
    tick = tt_tod_at(land2 + 20) / 65536;
    tick = (index % 2 == 0) ? (tick / 10_000 + 2) * 10_000 : (tick / 10_000 - 1) * 10_000;
    second = tt_amount_for(land2 + 20, tick);
    tt_load_step(second);
    tt_issue_at(second, w2);
    tt_busy_poll(name, w2);
    tt_snapshot(name, s);

    // three ticks after the second step
    tt_wait_edge(land2 + 3 * 5750 + 1200);
    errors = tt_pps_compare(name, tt_release_edge + 200, longint'(core_cycles) - 1);
    errors += tt_landing_check(name);
    tt_snapshot(name, s);
    tt_mismatches += errors;
    check_start = 1'b0;
    anchor_tod();
    tod_monitor_on = 1'b0;
  endtask

  task automatic test_step_after_reset();
    int delays[$] = '{-1, 0, 1, 3, 8, 20};

    servo_bring_up();
    foreach (delays[i]) begin
      tt_reset_case(i, delays[i]);
    end
    $display("steps after the core reset: %0d cases, %0d PPS or landing mismatches",
             delays.size(), tt_mismatches);
  endtask

  // ==========================================================================
  // Period changes
  // ==========================================================================

  // A REF_PERIOD write alone whose search lands d edges before (d > 0) or
  // after the rise of a tick of one period alone, the new one or the old
  task automatic tt_period_alone(input int d, input bit new_only, input longint p_new);
    longint p_old = tt_period_reg;
    longint s0;
    longint r;
    longint w;
    longint tick;

    @(negedge clk);
    s0 = longint'(core_cycles) + 40;
    r = s0 + 200;
    if (new_only) begin
      tt_setup_tick(s0, r, p_new, p_old, tick);
    end else begin
      tt_setup_tick(s0, r, p_old, p_new, tick);
    end
    w = r - d - TT_LAND_EDGES;
    tt_write_at(R_REF_PERIOD, 32'(p_new), w);
    tt_period_reg = p_new;
    $display("period %0d to %0d ns, search landing %0d edges from the rise for tick %0d ns of the %s period",
             p_old, p_new, -d, tick, new_only ? "new" : "old");
    tt_wait_edge(r + 400);
  endtask

  // Two REF_PERIOD writes gap edges apart, with a tick of the first period
  // alone rising 5 edges after the first search would land
  task automatic tt_period_twice(input int gap, input longint p_first, input longint p_second);
    longint p_old = tt_period_reg;
    longint s0;
    longint r;
    longint w;
    longint tick;

    @(negedge clk);
    s0 = longint'(core_cycles) + 40;
    r = s0 + 200;
    tt_setup_tick(s0, r, p_first, p_old, tick);
    w = r - 5 - TT_LAND_EDGES;
    tt_write_at(R_REF_PERIOD, 32'(p_first), w);
    tt_write_at(R_REF_PERIOD, 32'(p_second), w + gap);
    tt_period_reg = p_second;
    $display("period %0d to %0d and, %0d edges later, to %0d ns", p_old, p_first, gap, p_second);
    tt_wait_edge(r + 400);
  endtask

  // A REF_PERIOD write at edge s + d of a step requested at edge s. A setup
  // step puts a tick of the new period alone on edge s + 40 of the old
  // epoch, and the step puts one of the old period alone on edge s + 77,
  // between the step's landing and the latest landing of the new period.
  task automatic tt_period_step(input int d, input longint p_new);
    longint p_old = tt_period_reg;
    longint s0;
    longint s;
    longint y;
    longint x;
    longint amount;

    @(negedge clk);
    s0 = longint'(core_cycles) + 40;
    s = s0 + 140;
    tt_setup_tick(s0, s + 40, p_new, p_old, y);
    x = tt_tick_near(y, p_old, p_new);
    amount = tt_amount_for(s + 77, x);
    tt_load_step(amount);
    if (d < 0) begin
      tt_write_at(R_REF_PERIOD, 32'(p_new), s + d);
      tt_issue_at(amount, s);
    end else begin
      tt_issue_at(amount, s);
      tt_write_at(R_REF_PERIOD, 32'(p_new), s + d);
    end
    tt_period_reg = p_new;
    $display("period %0d to %0d ns written %0d edges from a step of %0d ns, ticks %0d and %0d ns",
             p_old, p_new, d, amount, y, x);
    tt_wait_edge(s + 500);
  endtask

  task automatic test_pps_period_change();
    int     alone[$] = '{1, 0, -1};
    int     gaps[$] = '{8, 33, 34, 50};
    int     near_step[$] = '{-40, -34, -33, -20, -8, 8, 20, 35, 36, 40, 58, 59, 60};
    longint first;
    int     errors;

    servo_bring_up();
    tt_anchor("period change");
    reg_write(R_PPS_WIDTH, 32'd200);
    tt_set_period(20_000);
    #60_000.0;
    first = longint'(core_cycles);

    // no step near
    foreach (alone[i]) begin
      tt_period_alone(alone[i], 1'b1, tt_period_reg == 20_000 ? 50_000 : 20_000);
      tt_period_alone(alone[i], 1'b0, tt_period_reg == 20_000 ? 50_000 : 20_000);
    end
    foreach (gaps[i]) begin
      tt_period_twice(gaps[i], tt_period_reg == 20_000 ? 50_000 : 20_000, 10_000);
      tt_set_period(20_000);
      #25_000.0;
    end

    // near a step
    foreach (near_step[i]) begin
      tt_period_step(near_step[i], tt_period_reg == 20_000 ? 50_000 : 20_000);
    end
    #60_000.0;
    errors = tt_pps_compare("period change", first, longint'(core_cycles) - 1);
    errors += tt_landing_check("period change");
    tt_mismatches += errors;
    check_start = 1'b0;
    anchor_tod();
    tod_monitor_on = 1'b0;
  endtask

  // ==========================================================================
  // Width and delay step changes
  // ==========================================================================

  // PPS_WIDTH and DELAY_STEP written d edges from the rise of the next
  // pulse. A write at the rise less 14 or earlier applies to it.
  task automatic test_pps_width_change();
    int     offsets[$] = '{-16, -15, -14, -13, -12, -1, 0, 3};
    int     widths[$] = '{300, 4_000, 20, 2_500, 8_000, 600, 1_500, 3_000};
    int     steps[$] = '{1_000, 300, 2_000, 655};
    longint first;
    int     errors;

    servo_bring_up();
    tt_anchor("width change");
    reg_write(R_PPS_WIDTH, 32'd1_000);
    tt_set_period(10_000);

    // Without a step the ticks stay within a fraction of a picosecond of
    // a core edge, so the time of day is moved off the edge grid first.
    tt_load_step(777);
    tt_issue_at(777, longint'(core_cycles) + 10);
    #30_000.0;
    first = longint'(core_cycles);

    foreach (offsets[i]) begin
      longint r;

      @(negedge clk);
      r = mtsu_pps_model_peek_rise(longint'(core_cycles) + 40, 20_000);
      tt_write_at(R_PPS_WIDTH, 32'(widths[i]), r + offsets[i]);
      $display("PPS_WIDTH %0d ns written %0d edges from a rise", widths[i], offsets[i]);
      tt_wait_edge(r + 20);
    end
    reg_write(R_PPS_WIDTH, 32'd1_000);
    foreach (steps[i]) begin
      longint r;

      @(negedge clk);
      r = mtsu_pps_model_peek_rise(longint'(core_cycles) + 40, 20_000);
      tt_write_at(R_DELAY_STEP, 32'(steps[i]), r - 15 + i);
      $display("DELAY_STEP %0d written %0d edges from a rise", steps[i], i - 15);
      tt_wait_edge(r + 20);
    end
    #120_000.0;
    errors = tt_pps_compare("width change", first, longint'(core_cycles) - 1);
    tt_mismatches += errors;
    reg_write(R_DELAY_STEP, 32'h28F);
    check_start = 1'b0;
    anchor_tod();
    tod_monitor_on = 1'b0;
  endtask

  // ==========================================================================
  // Software steps against samples in flight
  // ==========================================================================

  // Servo on one source with zero gains, so the rate stays nominal and the
  // time of day follows the model exactly. SERVO_STEP_COUNT is n.
  task automatic tt_servo_setup(input int src, input int n, input real kp, input real ki,
                                input real interval_ns);
    servo_bring_up();
    tt_anchor("servo");

    // the time of day is moved well away from zero, so steps back stay positive
    tt_load_step(1_000_000);
    @(negedge clk);
    tt_issue_at(1_000_000, longint'(core_cycles) + 4);
    #200.0;
    if (src == 0) begin
      reg_write(R_REF_PERIOD, 32'd10_000);
      reg_write(R_PPS_WIDTH, 32'd1_000);
      reg_write(R_SRV_PPS_WINDOW, 32'd4_000);
      reg_write(R_SRV_REF_CTRL, 32'h000C0001);
    end else begin
      servo_mbx_setup();
    end
    servo_program(src, interval_ns, kp, ki, 2, 3, 1000, 0, 64'd3_000_000_000);
    reg_write(R_SERVO_STEP_CNT_N, 32'(n));
    if (n < 2) begin
      reg_write(R_SERVO_SLOPE_GAIN, 32'h0);
    end
    servo_enable(src);
  endtask

  // time of day at instant t_ns in ns, from the model's edge before it
  function automatic real tt_tod_ns(input real t_ns);
    longint n = longint'($floor(t_ns / CORE_PERIOD_NS));

    return real'(tt_tod_at(n)) / 65536.0 +
           (t_ns - real'(n) * CORE_PERIOD_NS) * real'(RATE_NOMINAL) / SERVO_TWO_40 /
           CORE_PERIOD_NS;
  endfunction

  function automatic longint tt_first_edge_after(input real t_ns);
    return longint'($ceil(t_ns / CORE_PERIOD_NS));
  endfunction

  // Epoch and time of day after every step has landed: one epoch per
  // accepted software step and per servo step, the time of the model
  task automatic tt_servo_state(input string name, input int servo_before);
    snap_t s;
    int    expected;

    tt_snapshot(name, s);
    expected = (tt_steps.size() + servo_steps - servo_before) & 16'hFFFF;
    if (s.epoch != expected) begin
      tb_error($sformatf("%s: epoch %0d after %0d software and %0d servo steps", name, s.epoch,
                         tt_steps.size(), servo_steps - servo_before));
    end
  endtask

  task automatic tt_stale_check(input string name);
    logic [31:0] data;

    reg_read(R_SERVO_STALE_CNT, data);
    $display("%s: SERVO_STALE_CNT %0d, model %0d, %0d steps cancelled", name, data,
             mtsu_servo_model_stale_count(), servo_cancelled);
    if (int'(data) != mtsu_servo_model_stale_count()) begin
      tb_error($sformatf("%s: SERVO_STALE_CNT reads %0d, the model counts %0d", name, data,
                         mtsu_servo_model_stale_count()));
    end
  endtask

  // PPS pulses 10 us apart with the time of day 3,000 ns ahead, so each
  // sample decides a step with SERVO_STEP_COUNT of 1. A software step of
  // -3,000 ns is requested k edges from the sample's handshake, and one of
  // +3,000 ns half a period later restores the offset. A sample before the
  // request has its step cancelled, and one after it is stale or, once
  // the pulse follows the landing, shows no offset.
  task automatic tt_sweep_pps();
    real    t_pulse;
    real    ofs;
    longint setup;
    longint delta;
    longint latency;
    longint h;
    int     k_list[$];
    int     servo_before;

    tt_servo_setup(0, 1, 0.0, 0.0, 10_000.0);
    servo_before = servo_steps;

    // grid of pulses, and the time of day put 3,000 ns ahead of it
    t_pulse = $realtime + 20_000.0;
    ofs = tt_tod_ns(t_pulse);
    ofs = ofs - 10_000.0 * $floor(ofs / 10_000.0 + 0.5);
    setup = longint'($floor(3_000.0 - ofs + 0.5));
    tt_load_step(setup);
    tt_issue_at(setup, longint'(core_cycles) + 10);

    // the first sample steps, which gives the handshake and step latencies
    u_pps.pulse(t_pulse, 500.0);
    #(t_pulse - $realtime + 2_000.0);
    delta = servo_pps_handshake - tt_first_edge_after(t_pulse);
    latency = servo_ack_edge - servo_pps_handshake;
    $display("PPS sample handshake %0d edges after the pulse, servo step issued %0d edges after it",
             delta, latency);
    if (servo_steps - servo_before != 1) begin
      tb_error("the first sample over the threshold gave no servo step");
      latency = 8;
    end
    servo_before = servo_steps;

    // sweep of k, the request edge less the handshake edge
    for (int k = -(int'(delta) + 64); k <= -(int'(delta) + 55); k++) begin
      k_list.push_back(k);
    end
    k_list.push_back(-int'(delta) - 20);
    k_list.push_back(-int'(delta) - 1);
    for (int k = -61; k <= -57; k++) begin
      k_list.push_back(k);
    end
    k_list.push_back(-30);
    for (int k = -3; k < int'(latency); k++) begin
      k_list.push_back(k);
    end
    foreach (k_list[i]) begin
      longint w;

      t_pulse += 10_000.0;
      u_pps.pulse(t_pulse, 500.0);

      // offset restored half a period before the pulse
      @(negedge clk);
      tt_load_step(3_000);
      tt_issue_at(3_000, tt_first_edge_after(t_pulse - 5_000.0));
      h = tt_first_edge_after(t_pulse) + delta;
      w = h + k_list[i];
      tt_load_step(-3_000);
      tt_issue_at(-3_000, w);
      tt_wait_edge((w > h ? w : h) + 200);
      // The handshake moves by an edge with the pulse phase, so the request
      // is reported against the handshake that came.
      $display("software step %0d edges from the PPS handshake (planned %0d)",
               w - servo_pps_handshake, k_list[i]);
      if (servo_pps_handshake < h - 2 || servo_pps_handshake > h + 2) begin
        tb_error($sformatf("PPS sample handshake at edge %0d, %0d expected", servo_pps_handshake,
                           h));
      end
      if (servo_steps != servo_before) begin
        tb_error($sformatf("a servo step followed the software step %0d edges from the handshake",
                           k_list[i]));
        servo_before = servo_steps;
      end
      tt_servo_state($sformatf("PPS sweep %0d", k_list[i]), 0);
    end
    tt_stale_check("PPS sweep");
  endtask

  // Mailbox commits of +3,000 ns, each with a software step k edges from
  // the sample's handshake, over every edge from 58 edges before the
  // MBX_SEQ write to the edge before the servo step would be issued. The
  // register port takes one write per cycle, so the ISSUE write never
  // takes effect on the edge of the MBX_SEQ write, and writes within 3
  // edges of each other are sent as a pair. A sample taken before the
  // request decides a step that the request cancels, and a sample taken
  // at or after it is stale (interface specification, sections 8.4 and
  // 8.7). The servo may take a sample a few cycles late, so the outcome
  // is judged on the handshake that came.
  task automatic tt_sweep_mailbox();
    longint      m;
    longint      h;
    longint      delta;
    longint      latency;
    int          k_list[$];
    int          servo_before;
    int          sign = -1;
    int          near = 0;
    int          stale_seen = 0;
    logic [31:0] stale_before;
    logic [31:0] stale_after;

    tt_servo_setup(1, 1, 0.0, 0.0, 10_000.0);
    reg_write(R_SRV_MBX_OFS_LO, 32'(3_000 * 65536));
    reg_write(R_SRV_MBX_OFS_HI, 32'h0);
    servo_before = servo_steps;

    // the first commit steps, which gives the latencies
    @(negedge clk);
    m = longint'(core_cycles) + 3;
    servo_mbx_seq++;
    tt_write_at(R_SRV_MBX_SEQ, 32'(servo_mbx_seq), m);
    #3_000.0;
    delta = servo_mbx_handshake - m;
    latency = servo_ack_edge - servo_mbx_handshake;
    $display("mailbox sample handshake %0d edges after MBX_SEQ took effect, servo step issued %0d edges after it",
             delta, latency);
    if (servo_steps - servo_before != 1) begin
      tb_error("the first mailbox sample over the threshold gave no servo step");
      latency = 8;
    end
    servo_before = servo_steps;

    for (int k = -(int'(delta) + 58); k < int'(latency); k++) begin
      if (k + delta != 0) begin
        k_list.push_back(k);
      end
    end
    foreach (k_list[i]) begin
      longint w;
      longint gap;
      bit     stale;

      reg_read(R_SERVO_STALE_CNT, stale_before);
      @(negedge clk);
      tt_load_step(sign * 3_000);
      m = longint'(core_cycles) + 100;
      h = m + delta;
      w = h + k_list[i];
      gap = w > m ? w - m : m - w;
      servo_mbx_seq++;
      u_tod_mon.expect_step(sign < 0, 0, 3_000);
      if (gap < 4) begin
        near++;
        if (w < m) begin
          tt_write_pair_at(R_STEP_CTRL, {30'h0, sign < 0, 1'b1}, R_SRV_MBX_SEQ,
                           32'(servo_mbx_seq), w, int'(gap));
        end else begin
          tt_write_pair_at(R_SRV_MBX_SEQ, 32'(servo_mbx_seq), R_STEP_CTRL,
                           {30'h0, sign < 0, 1'b1}, m, int'(gap));
        end
      end else if (w < m) begin
        tt_write_at(R_STEP_CTRL, {30'h0, sign < 0, 1'b1}, w);
        tt_write_at(R_SRV_MBX_SEQ, 32'(servo_mbx_seq), m);
      end else begin
        tt_write_at(R_SRV_MBX_SEQ, 32'(servo_mbx_seq), m);
        tt_write_at(R_STEP_CTRL, {30'h0, sign < 0, 1'b1}, w);
      end
      if (tt_steps.size() == 0 || tt_steps[$].at_edge != w) begin
        tb_error($sformatf("step not requested at edge %0d", w));
      end
      tt_wait_edge((w > h ? w : h) + 200);

      // the sample is stale when its handshake follows edge w or a later one
      stale = servo_mbx_handshake >= w;
      reg_read(R_SERVO_STALE_CNT, stale_after);
      stale_seen += int'(stale_after - stale_before);
      $display("software step %0d edges from the mailbox handshake at edge %0d, which came at edge %0d, %0d edges from the MBX_SEQ write: SERVO_STALE_CNT +%0d, %0d expected",
               k_list[i], h, servo_mbx_handshake, w - m, stale_after - stale_before, stale);
      if (servo_mbx_handshake < h || servo_mbx_handshake > h + 4) begin
        tb_error($sformatf("mailbox sample handshake at edge %0d, %0d to %0d expected",
                           servo_mbx_handshake, h, h + 4));
      end
      if (stale_after - stale_before != 32'(stale)) begin
        tb_error($sformatf("software step %0d edges from the MBX_SEQ write: SERVO_STALE_CNT moved by %0d, %0d expected",
                           w - m, stale_after - stale_before, stale));
      end
      if (servo_steps != servo_before) begin
        tb_error($sformatf("a servo step followed the software step %0d edges from the handshake",
                           k_list[i]));
        servo_before = servo_steps;
      end
      tt_servo_state($sformatf("mailbox sweep %0d", k_list[i]), 0);
      sign = -sign;
    end
    $display("mailbox sweep: %0d requests, %0d of them within 3 edges of the MBX_SEQ write, %0d stale samples",
             k_list.size(), near, stale_seen);
    tt_stale_check("mailbox sweep");
  endtask

  task automatic test_servo_step_sweep();
    string source = "pps";

    void'($value$plusargs("SRC=%s", source));
    if (source == "pps") begin
      tt_sweep_pps();
    end else begin
      tt_sweep_mailbox();
    end
    servo_expect_count(R_SERVO_STEP_CNT, 1, "SERVO_STEP_CNT");
    servo_finish();
  endtask

  // A locked loop whose reference moves by 20 us, followed by a software
  // step of the same amount, both signs, with SERVO_STEP_COUNT from the N
  // plusarg. On the PPS source the step is requested either 20 edges
  // before the handshake of the first sample of the new phase, which is
  // then in flight, or one edge after the handshake of the N-th such
  // sample, whose step or run the software step cancels. On the mailbox
  // source the commit of a sample measured before the landing is in
  // flight. No servo step may follow.
  task automatic test_servo_stale();
    int     n = 1;
    real    interval_ns = 100_000.0;
    longint period_edges;
    int     steps_before;
    int     sign = 1;

    void'($value$plusargs("N=%d", n));
    period_edges = longint'(interval_ns / CORE_PERIOD_NS + 0.5);
    servo_bring_up();
    servo_pps_setup(interval_ns);
    reg_write(R_SRV_PPS_WINDOW, 32'd30_000);
    servo_program(0, interval_ns, 0.5, 0.1, 2, 3, 1000, 0, 64'd3_000_000_000);
    reg_write(R_SERVO_STEP_CNT_N, 32'(n));
    if (n < 2) begin
      reg_write(R_SERVO_SLOPE_GAIN, 32'h0);
    end
    servo_ref_start(30.0, 2.0, 0.0);
    servo_enable(0);
    servo_wait_updates(4, 6.0 * interval_ns);
    steps_before = servo_steps;

    for (int i = 0; i < 4; i++) begin
      longint amount = sign * 20_000;
      longint h;
      longint w;
      bit     in_flight = (i % 2 == 0);

      // just after a handshake, the reference moves
      h = servo_pps_handshake;
      while (servo_pps_handshake == h) begin
        @(negedge clk);
      end
      // the next pulse comes amount later
      h = servo_pps_handshake + period_edges + longint'(real'(amount) / CORE_PERIOD_NS + 0.5);
      mtsu_servo_model_ref_shift($realtime, -real'(amount));
      tt_load_step(-amount);
      if (in_flight) begin
        w = h - 20;
      end else begin
        w = h + longint'(n - 1) * period_edges + 1;
      end
      tt_issue_at(-amount, w);
      $display("reference moved by %0d ns, software step requested %s", -amount,
               in_flight ? "20 edges before the next handshake" :
               "one edge after the handshake of the N-th sample of the new phase");
      tt_wait_edge(w + 100);
      if (!in_flight && (servo_pps_handshake < w - 3 || servo_pps_handshake > w)) begin
        tb_error($sformatf("PPS handshake at edge %0d, the step requested at edge %0d",
                           servo_pps_handshake, w));
      end
      servo_wait_updates(2, 3.0 * interval_ns);
      sign = -sign;
    end
    if (servo_steps != steps_before) begin
      tb_error($sformatf("%0d servo steps after software steps on the PPS source",
                         servo_steps - steps_before));
    end
    tt_stale_check("PPS source");

    // mailbox
    servo_ref_pps = 1'b0;
    servo_mbx_setup();
    reg_write(R_SERVO_CTRL, 32'h3);
    for (int i = 0; i < 6; i++) begin
      servo_mbx_sample(0.0);
      #(interval_ns / 5.0);
    end
    steps_before = servo_steps;
    for (int i = 0; i < 4; i++) begin
      longint amount = sign * 20_000;

      mtsu_servo_model_ref_shift($realtime, -real'(amount));
      tt_load_step(-amount);
      @(negedge clk);
      tt_issue_at(-amount, longint'(core_cycles) + 4);
      servo_mbx_sample(0.0);
      $display("mailbox commit %0d edges after a software step of %0d ns was requested",
               tt_edge_of($realtime) - tt_steps[$].at_edge, -amount);
      for (int j = 0; j < 4; j++) begin
        #(interval_ns / 5.0);
        servo_mbx_sample(0.0);
      end
      #(interval_ns / 5.0);
      sign = -sign;
    end
    if (servo_steps != steps_before) begin
      tb_error($sformatf("%0d servo steps after software steps on the mailbox source",
                         servo_steps - steps_before));
    end
    tt_stale_check("mailbox source");
    servo_finish();
  endtask

  // ==========================================================================
  // Stale samples and the holdover timer
  // ==========================================================================

  longint tt_irq_rise = -1;
  logic   tt_irq_q = 1'b0;

  always @(negedge clk) begin
    if (irq === 1'b1 && tt_irq_q !== 1'b1) begin
      tt_irq_rise = longint'(core_cycles);
    end
    tt_irq_q = irq;
  end

  // REF_IRQ_STATUS cleared, then only the given events raise irq
  task automatic tt_irq_only(input logic [31:0] mask);
    reg_write(REF_IRQ_MASK, 32'h0);
    reg_write(R_REF_IRQ_STAT, 32'h7FF);
    reg_write(REF_IRQ_MASK, mask);
    tt_irq_rise = -1;
  endtask

  task automatic tt_expect_state(input string name, input int state);
    logic [31:0] data;

    reg_read(R_SERVO_STATUS, data);
    $display("%s: SERVO_STATUS.STATE %0d, %0d expected, model holdover %0d", name, data[1:0],
             state, mtsu_servo_model_holdover());
    if (int'(data[1:0]) != state) begin
      tb_error($sformatf("%s: SERVO_STATUS.STATE %0d, %0d expected", name, data[1:0], state));
    end
    if (mtsu_servo_model_holdover() != int'(state == 3)) begin
      tb_error($sformatf("%s: the model's holdover is %0d", name, mtsu_servo_model_holdover()));
    end
  endtask

  // A mailbox commit placed at edge m, with the edge of its handshake
  task automatic tt_commit_at(input longint m, output longint h);
    longint seen_before = servo_mbx_handshake;

    servo_mbx_seq++;
    tt_write_at(R_SRV_MBX_SEQ, 32'(servo_mbx_seq), m);
    tt_wait_edge(m + 40);
    h = servo_mbx_handshake;
    if (h == seen_before) begin
      tb_error($sformatf("no mailbox sample taken after the commit at edge %0d", m));
    end
  endtask

  // Mailbox source with SERVO_HOLDOVER of 40 us. After the last sample in
  // time, a software step and a commit 58 edges after its request give a
  // sample taken on the last edge before the landing, which is stale and
  // must restart the holdover timer, so holdover follows that sample by
  // 40 us and not the last sample in time. In holdover a second stale
  // sample, committed on the edge after its step request, must not leave
  // it, and the next sample after the landing does (interface
  // specification, sections 8.6 and 8.7).
  task automatic test_servo_stale_holdover();
    longint      holdover_ns = 40_000;
    longint      rate16 = TT_RATE16;
    longint      hold_edges = (holdover_ns * 65536 + rate16 - 1) / rate16;
    longint      period_edges = longint'(10_000.0 / CORE_PERIOD_NS + 0.5);
    longint      m;
    longint      h;
    longint      h_good;
    longint      h_stale;
    longint      w;
    longint      entered;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    logic [31:0] data;

    tt_servo_setup(1, 2, 0.0, 0.0, 10_000.0);
    reg_write(R_SRV_MBX_OFS_LO, 32'h0);
    reg_write(R_SRV_MBX_OFS_HI, 32'h0);
    reg_write(R_SERVO_HOLDOVER, 32'(holdover_ns));
    tt_irq_only(32'(1 << IRQ_HOLD_ENTER));

    // samples in time, one per interval
    @(negedge clk);
    m = longint'(core_cycles) + 100;
    for (int i = 0; i < 4; i++) begin
      tt_commit_at(m, h);
      m += period_edges;
    end
    h_good = h;
    tt_expect_state("samples in time", 1);

    // a step, and a commit on the last edge before its landing
    w = h_good + period_edges;
    tt_load_step(100);
    tt_issue_at(100, w);
    reg_read(R_SERVO_STALE_CNT, stale_before);
    tt_commit_at(w + TT_LAND_EDGES - 1, h_stale);
    reg_read(R_SERVO_STALE_CNT, stale_after);
    $display("step requested at edge %0d, commit at edge %0d, taken at edge %0d of the request",
             w, w + TT_LAND_EDGES - 1, h_stale - w);
    if (h_stale < w || h_stale >= w + TT_LAND_EDGES) begin
      tb_error($sformatf("sample taken at edge %0d of the step request, before the landing expected",
                         h_stale - w));
    end
    if (stale_after != stale_before + 1) begin
      tb_error($sformatf("SERVO_STALE_CNT moved by %0d for a sample taken before the landing, 1 expected",
                         stale_after - stale_before));
    end

    // holdover from the stale sample, not from the last sample in time
    tt_wait_edge(h_good + hold_edges + 200);
    $display("holdover due %0d edges after the last sample in time if the stale sample did not count",
             hold_edges);
    if (tt_irq_rise >= 0) begin
      tb_error($sformatf("HOLD_ENTER raised irq %0d edges after the last sample in time, with a stale sample %0d edges after it",
                         tt_irq_rise - h_good, h_stale - h_good));
    end
    tt_expect_state("after the timeout from the last sample in time", 1);
    tt_wait_edge(h_stale + hold_edges + 200);
    if (tt_irq_rise < 0) begin
      tb_error("HOLD_ENTER not raised 40 us after the stale sample");
    end else begin
      // irq follows the event pulse by three cycles
      entered = tt_irq_rise - 3;
      $display("HOLD_ENTER on edge %0d after the stale sample, timeout %0d edges", entered - h_stale,
               hold_edges);
      if (entered < h_stale + hold_edges - 2 || entered > h_stale + hold_edges + 64) begin
        tb_error($sformatf("HOLD_ENTER %0d edges after the stale sample, %0d to %0d expected",
                           entered - h_stale, hold_edges - 2, hold_edges + 64));
      end
    end
    tt_expect_state("after the timeout from the stale sample", 3);
    servo_expect_count(R_SERVO_HOLD_CNT, 1, "SERVO_HOLD_CNT");

    // in holdover, a stale sample before the landing leaves nothing
    tt_irq_only(32'(1 << IRQ_HOLD_LEAVE));
    tt_load_step(-100);
    @(negedge clk);
    w = longint'(core_cycles) + 20;
    u_tod_mon.expect_step(1'b1, 0, 100);
    servo_mbx_seq++;
    tt_write_pair_at(R_STEP_CTRL, 32'h3, R_SRV_MBX_SEQ, 32'(servo_mbx_seq), w, 1);
    tt_wait_edge(w + 40);
    h = servo_mbx_handshake;
    if (tt_steps.size() == 0 || tt_steps[$].at_edge != w) begin
      tb_error($sformatf("step not requested at edge %0d", w));
    end
    if (h < w || h >= w + TT_LAND_EDGES) begin
      tb_error($sformatf("sample taken %0d edges after the step request, before the landing expected",
                         h - w));
    end
    tt_wait_edge(w + TT_LAND_EDGES + 100);
    if (tt_irq_rise >= 0) begin
      tb_error("a stale sample left holdover");
    end
    tt_expect_state("stale sample in holdover", 3);

    // the next sample leaves it
    tt_commit_at(w + TT_LAND_EDGES + 200, h);
    tt_wait_edge(h + 100);
    if (tt_irq_rise < 0) begin
      tb_error("the first sample after the landing did not leave holdover");
    end
    tt_expect_state("sample after the landing", 1);
    reg_read(R_REF_IRQ_STAT, data);
    if (!data[IRQ_HOLD_LEAVE] || data[IRQ_HOLD_ENTER]) begin
      tb_error($sformatf("REF_IRQ_STATUS %h, HOLD_LEAVE alone expected", data));
    end
    tt_stale_check("stale samples and holdover");
    servo_expect_count(R_SERVO_HOLD_CNT, 1, "SERVO_HOLD_CNT");
    servo_finish();
  endtask

  // ==========================================================================
  // PPS output at the rate limit
  // ==========================================================================

  // Step amount in whole ns that brings the time of day at edge r to half
  // the applied rate at r short of tick, so the tick rises on edge r
  function automatic longint tt_rate_amount_for(input longint r, input longint tick_ns);
    longint t = tt_tod_at(r);
    longint gap = tick_ns * 65536 - (mtsu_pps_model_rate(r) >>> 24) / 2 - t;

    return gap >= 0 ? (gap + 32768) / 65536 : -((-gap + 32768) / 65536);
  endfunction

  // A rate register write placed to take effect at edge w. The time of
  // day must take the new applied rate on edge w + 32 (register map,
  // section 5.2), so that ToD(w + 33) = ToD(w + 32) + R(w + 32) with the
  // new rate. A snapshot after it gives the edge on which it really took
  // it. With align set that edge is reported and the model follows it, so
  // that later checks do not depend on it. Without align any other edge
  // is an error.
  task automatic tt_rate_write(input string name, input logic [15:0] addr,
                               input logic [31:0] data, input bit align);
    snap_t  s;
    longint w;
    longint n;
    longint taken;

    @(negedge clk);
    w = longint'(core_cycles) + 4;
    tt_write_at(addr, data, w);
    tt_wait_edge(w + 80);
    snapshot(s);
    n = tt_edge_of(s.t_ns);
    taken = mtsu_pps_model_rate_align(n, s.tbase, w - 20, w + 70);
    if (taken >= 0) begin
      $display("%s: write to %h took effect at edge %0d, the time of day took the new rate on edge %0d, %0d edges later",
               name, addr, w, taken, taken - w);
      if (!align && taken != w + TT_RATE_EDGES) begin
        tb_error($sformatf("%s: the time of day took the rate of the write to %h %0d edges after the write took effect, %0d expected",
                           name, addr, taken - w, TT_RATE_EDGES));
      end
    end else if (mtsu_pps_model_rate(w + TT_RATE_EDGES) !=
                 mtsu_pps_model_rate(w + TT_RATE_EDGES - 1)) begin
      tb_error($sformatf("%s: no edge from %0d to %0d after the write to %h gives the time base of the snapshot",
                         name, -20, 70, addr));
    end
    tt_snapshot_check(name, s);
  endtask

  // RATE_LIMIT, then RATE, and APPLIED against the clamp of the model
  task automatic tt_rate_set(input string name, input longint limit, input longint rate,
                             input bit align);
    longint      applied;
    longint      model;
    logic [31:0] lo;
    logic [31:0] hi;

    u_tod_mon.set_limits(RATE_NOMINAL, 32'(limit));
    tt_rate_write(name, R_RATE_LIMIT, 32'(limit), align);
    reg_write(R_RATE_LO, 32'(rate));
    tt_rate_write(name, R_RATE_HI, {20'h0, 12'(rate >>> 32)}, align);

    reg_read(R_APPLIED_LO, lo);
    reg_read(R_APPLIED_HI, hi);
    applied = longint'({hi[11:0], lo});
    model = mtsu_pps_model_rate(tt_edge_of(u_axil.last_ar_ns) + 1);
    $display("%s: RATE %0d, RATE_LIMIT %0d, APPLIED %0d (%.1f ppm), model %0d", name, rate,
             limit, applied, real'(applied - longint'(RATE_NOMINAL)) / real'(RATE_NOMINAL) * 1e6,
             model);
    if (applied != model) begin
      tb_error($sformatf("%s: APPLIED reads %0d, the clamped rate is %0d", name, applied, model));
    end
  endtask

  // A software step requested at edge w lands on edge w + 59. Its amount
  // puts a tick of the period on edge w + 59 + e, forward or backward by
  // at least 3 us.
  task automatic tt_rate_step_to_tick(input string name, input int e, input bit backward);
    longint w;
    longint r;
    longint now_ns;
    longint tick;
    longint amount;
    longint period = tt_period_reg;

    @(negedge clk);
    w = longint'(core_cycles) + 60;
    r = w + TT_LAND_EDGES + e;
    now_ns = tt_tod_at(r) / 65536;
    if (backward) begin
      tick = ((now_ns - 3_000) / period) * period;
    end else begin
      tick = ((now_ns + 3_000) / period + 1) * period;
    end
    amount = tt_rate_amount_for(r, tick);
    tt_load_step(amount);
    tt_issue_at(amount, w);
    $display("%s: step of %0d ns puts tick %0d ns on edge %0d after the landing", name, amount,
             tick, e);
    tt_wait_edge(r + 300);
  endtask

  // A step of amount requested so that it lands d edges after the next rise
  task automatic tt_rate_step_in_pulse(input string name, input int d, input longint amount);
    longint rise;
    longint w;

    tt_load_step(amount);
    @(negedge clk);
    rise = mtsu_pps_model_peek_rise(longint'(core_cycles) + 100, 60_000);
    w = rise + d - TT_LAND_EDGES;
    tt_issue_at(amount, w);
    $display("%s: step of %0d ns lands %0d edges after a rise", name, amount, d);
    tt_wait_edge(rise + d + 600);
  endtask

  // One applied rate: steps that put ticks on the landing edge and after it,
  // forward and backward, a step back during a pulse, a step forward over
  // a tick, then the ticks of the rate alone
  task automatic tt_rate_case(input string name, input longint limit, input longint rate);
    tt_rate_set(name, limit, rate, 1'b1);
    tt_rate_step_to_tick({name, ", forward"}, 0, 1'b0);
    tt_rate_step_to_tick({name, ", forward"}, 1, 1'b0);
    tt_rate_step_to_tick({name, ", forward"}, 50, 1'b0);
    tt_rate_step_to_tick({name, ", backward"}, 0, 1'b1);
    tt_rate_step_to_tick({name, ", backward"}, 150, 1'b1);
    tt_rate_step_in_pulse({name, ", back during a pulse"}, 20, -100);
    tt_rate_step_in_pulse({name, ", forward over a tick"}, -3, 400);
    #(2.5 * real'(tt_period_reg));
  endtask

  // The largest adjustment that RATE_LIMIT holds, and the reset limit,
  // both signs, each with RATE beyond the clamp, then a rate inside it and
  // a limit lowered under a rate beyond it
  task automatic test_pps_rate_limit();
    longint nominal = longint'(RATE_NOMINAL);
    longint largest = 64'hFFFF_FFFF;
    longint reset_limit = 64'h0B65_C6D6;
    longint first;
    int     errors;
    snap_t  s;

    servo_bring_up();
    tt_anchor("rate limit");
    reg_write(R_PPS_WIDTH, 32'd200);
    tt_set_period(20_000);
    #30_000.0;
    first = longint'(core_cycles);

    tt_rate_case("largest limit, fast", largest, nominal + (64'sd1 <<< 33));
    tt_rate_case("largest limit, slow", largest, nominal - (64'sd1 <<< 33));
    tt_rate_case("reset limit, fast", reset_limit, nominal + (64'sd1 <<< 33));
    tt_rate_case("reset limit, slow", reset_limit, nominal - (64'sd1 <<< 33));
    tt_rate_case("inside the largest limit", largest, nominal - 64'd1_234_567_891);
    tt_rate_case("limit lowered", reset_limit, nominal - 64'd1_234_567_891);

    errors = tt_pps_compare("rate limit", first, longint'(core_cycles) - 1);
    errors += tt_landing_check("rate limit");
    tt_snapshot("rate limit", s);
    tt_mismatches += errors;
    $display("PPS output at the rate limit: %0d steps, %0d PPS or landing mismatches",
             tt_steps.size(), errors);

    // nominal rate again for the closing snapshot
    reg_write(R_RATE_LO, RATE_NOMINAL[31:0]);
    reg_write(R_RATE_HI, {20'h0, RATE_NOMINAL[43:32]});
    u_tod_mon.set_limits(RATE_NOMINAL, 32'(reset_limit));
    repeat (100) @(posedge clk);
    check_start = 1'b0;
    anchor_tod();
    tod_monitor_on = 1'b0;
  endtask

  // RATE_HI, NOMINAL_HI and RATE_LIMIT writes, each of which changes the
  // applied rate, placed on chosen edges. The time of day must take each
  // new rate 32 edges after the edge at which the write takes effect.
  task automatic test_rate_write_edge();
    longint nominal = longint'(RATE_NOMINAL);
    longint largest = 64'hFFFF_FFFF;
    longint reset_limit = 64'h0B65_C6D6;
    longint fast = nominal + (64'sd1 <<< 33);
    longint low_nominal = nominal - (64'sd1 <<< 31);

    servo_bring_up();
    tt_anchor("rate write");

    u_tod_mon.set_limits(RATE_NOMINAL, 32'(largest));
    tt_rate_write("limit raised", R_RATE_LIMIT, 32'(largest), 1'b0);
    reg_write(R_RATE_LO, 32'(fast));
    tt_rate_write("rate beyond the limit", R_RATE_HI, {20'h0, 12'(fast >>> 32)}, 1'b0);
    u_tod_mon.set_limits(RATE_W'(low_nominal), 32'(largest));
    reg_write(R_NOMINAL_LO, 32'(low_nominal));
    tt_rate_write("nominal lowered", R_NOMINAL_HI, {20'h0, 12'(low_nominal >>> 32)}, 1'b0);
    u_tod_mon.set_limits(RATE_W'(low_nominal), 32'(reset_limit));
    tt_rate_write("limit lowered", R_RATE_LIMIT, 32'(reset_limit), 1'b0);
    u_tod_mon.set_limits(RATE_NOMINAL, 32'(reset_limit));
    reg_write(R_NOMINAL_LO, 32'(nominal));
    tt_rate_write("nominal restored", R_NOMINAL_HI, {20'h0, 12'(nominal >>> 32)}, 1'b0);
    reg_write(R_RATE_LO, 32'(nominal));
    tt_rate_write("rate restored", R_RATE_HI, {20'h0, 12'(nominal >>> 32)}, 1'b0);
    repeat (100) @(posedge clk);
    check_start = 1'b0;
    anchor_tod();
    tod_monitor_on = 1'b0;
  endtask

  // ==========================================================================
  // Applied rate readback
  // ==========================================================================

  localparam int TT_APPLIED_LEAD = 27;
  localparam int TT_APPLIED_FIRST = -4;
  localparam int TT_APPLIED_LAST = 10;

  // A write placed to take effect at edge w, with an APPLIED_LO read whose
  // register is sampled in the cycle after edge w + d, then an APPLIED_HI
  // read. Both halves must hold the model's R(s + 27) for the sample edge
  // s, which is the new rate from d = 5 on. The HI read samples a few
  // cycles after the LO read, so at d = 4 the live rate is already new and
  // only the capture gives the old high bits.
  task automatic tt_applied_probe(input string name, input logic [15:0] addr,
                                  input logic [31:0] data, input int d, output bit seen_new);
    int          offset = d + 1;
    longint      w;
    longint      start;
    longint      write_edge;
    longint      sample;
    longint      rate_old;
    longint      rate_new;
    longint      expected;
    longint      applied;
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    logic [31:0] lo;
    logic [31:0] hi;

    @(negedge clk);
    w = longint'(core_cycles) + 10;
    start = w - 3 - (offset < 0 ? -offset : 0);
    tt_wait_edge(start);
    if (longint'(core_cycles) != start) begin
      tb_error($sformatf("%s: probe at d = %0d called at edge %0d, %0d expected", name, d,
                         core_cycles, start));
    end
    u_axil.write_read(addr, data, R_APPLIED_LO, offset, write_resp, lo, read_resp);
    write_edge = tt_edge_of(u_axil.last_aw_ns) + 2;
    sample = tt_edge_of(u_axil.last_ar_ns) + 1;
    reg_read(R_APPLIED_HI, hi);
    if (write_resp != 2'b00 || read_resp != 2'b00) begin
      tb_error($sformatf("%s: write to %h responded %0d, APPLIED_LO read %0d", name, addr,
                         write_resp, read_resp));
    end
    if (write_edge != w || sample != w + d) begin
      tb_error($sformatf("%s: write took effect at edge %0d and the read sampled after edge %0d, %0d and %0d expected",
                         name, write_edge, sample, w, w + d));
    end

    rate_old = mtsu_pps_model_rate(write_edge + TT_RATE_EDGES - 1);
    rate_new = mtsu_pps_model_rate(write_edge + TT_RATE_EDGES);
    expected = mtsu_pps_model_rate(sample + TT_APPLIED_LEAD);
    applied = longint'({hi[11:0], lo});
    if (rate_old == rate_new) begin
      tb_error($sformatf("%s: the write to %h leaves the applied rate at %0d", name, addr,
                         rate_old));
    end
    if (applied != expected || hi[31:12] != '0) begin
      tb_error($sformatf("%s: APPLIED read %h_%h sampled %0d edges after the write, the model's R(n + %0d) is %h (old %h, new %h)",
                         name, hi, lo, sample - write_edge, TT_APPLIED_LEAD, expected,
                         rate_old, rate_new));
    end
    seen_new = applied == rate_new;
    tt_wait_edge(w + TT_RATE_EDGES + 8);
  endtask

  // register word that writes value, the high word for RATE and NOMINAL
  function automatic logic [31:0] tt_applied_word(input logic [15:0] addr, input longint value);
    return addr == R_RATE_LIMIT ? 32'(value) : {20'h0, 12'(value >>> 32)};
  endfunction

  // One register, holding first_value, written with second_value and
  // first_value in turn, once for every sample offset of the sweep, and
  // left at first_value. The low word is staged before each RATE_HI or
  // NOMINAL_HI write.
  task automatic tt_applied_sweep(input string name, input logic [15:0] addr,
                                  input longint first_value, input longint second_value);
    logic [15:0] stage_addr = addr == R_RATE_HI ? R_RATE_LO : R_NOMINAL_LO;
    longint      value;
    bit          seen_new;
    int          first_new = TT_APPLIED_LAST + 1;
    int          last_old = TT_APPLIED_FIRST - 1;
    snap_t       s;

    for (int d = TT_APPLIED_FIRST; d <= TT_APPLIED_LAST; d++) begin
      value = ((d - TT_APPLIED_FIRST) % 2 == 0) ? second_value : first_value;
      if (addr != R_RATE_LIMIT) begin
        reg_write(stage_addr, 32'(value));
      end
      tt_applied_probe(name, addr, tt_applied_word(addr, value), d, seen_new);
      if (seen_new && d < first_new) begin
        first_new = d;
      end
      if (!seen_new && d > last_old) begin
        last_old = d;
      end
    end
    if (addr != R_RATE_LIMIT) begin
      reg_write(stage_addr, 32'(first_value));
    end
    reg_write(addr, tt_applied_word(addr, first_value));
    $display("%s: APPLIED read the old rate up to %0d edges after the write and the new one from %0d edges after it",
             name, last_old, first_new);
    tt_wait_edge(longint'(core_cycles) + 100);
    tt_snapshot(name, s);
  endtask

  // RATE_HI, NOMINAL_HI and RATE_LIMIT writes that each change both words
  // of the applied rate, with APPLIED read on every edge from 4 before to
  // 10 after the write
  task automatic test_applied_edge();
    longint      nominal = longint'(RATE_NOMINAL);
    longint      largest = 64'hFFFF_FFFF;
    longint      reset_limit = 64'h0B65_C6D6;
    longint      fast = nominal + (64'sd1 <<< 33);
    longint      low_nominal = nominal - (64'sd1 <<< 31);
    longint      expected;
    logic [31:0] lo;
    logic [31:0] hi;

    servo_bring_up();
    tt_anchor("applied edge");

    // APPLIED_HI holds zero until the first APPLIED_LO read after the reset
    reg_read(R_APPLIED_HI, hi);
    if (hi != '0) begin
      tb_error($sformatf("APPLIED_HI reads %h before any APPLIED_LO read, zero expected", hi));
    end
    reg_read(R_APPLIED_LO, lo);
    expected = mtsu_pps_model_rate(tt_edge_of(u_axil.last_ar_ns) + 1 + TT_APPLIED_LEAD);
    reg_read(R_APPLIED_HI, hi);
    if (longint'({hi[11:0], lo}) != expected || hi[31:12] != '0) begin
      tb_error($sformatf("APPLIED reads %h_%h after the reset, %h expected", hi, lo, expected));
    end

    u_tod_mon.set_limits(RATE_NOMINAL, 32'(largest));
    reg_write(R_RATE_LIMIT, 32'(largest));

    reg_write(R_RATE_LO, 32'(fast));
    reg_write(R_RATE_HI, {20'h0, 12'(fast >>> 32)});
    tt_applied_sweep("RATE_HI", R_RATE_HI, fast, nominal);
    tt_applied_sweep("NOMINAL_HI", R_NOMINAL_HI, nominal, low_nominal);
    tt_applied_sweep("RATE_LIMIT", R_RATE_LIMIT, largest, reset_limit);

    // reset values again for the closing snapshot
    reg_write(R_RATE_LO, RATE_NOMINAL[31:0]);
    reg_write(R_RATE_HI, {20'h0, RATE_NOMINAL[43:32]});
    reg_write(R_RATE_LIMIT, 32'(reset_limit));
    u_tod_mon.set_limits(RATE_NOMINAL, 32'(reset_limit));
    repeat (100) @(posedge clk);
    check_start = 1'b0;
    anchor_tod();
    tod_monitor_on = 1'b0;
  endtask

  // ==========================================================================
  // Stamps and captures across rate changes
  // ==========================================================================

  import "DPI-C" function void mtsu_model_set_rate(input real t_ns, input longint rate);
  import "DPI-C" function int mtsu_model_stamp_rule(input real wire_ns, input longint at_edge);
  import "DPI-C" function int mtsu_model_changes_after(input real wire_ns, input longint at_edge);
  import "DPI-C" function real mtsu_model_ref_capture_of(input real t_ns, input int code);

  localparam real    TT_RATE_UNIT_NS   = 1.0 / 1099511627776.0;
  localparam real    TT_EXACT_NS       = 0.001;
  localparam real    TT_CAPTURE_NS     = 0.050;
  localparam real    TT_SLOPE_LIMIT_NS = 0.0007;
  localparam longint TT_LARGEST_LIMIT  = 64'hFFFF_FFFF;
  localparam longint TT_RESET_LIMIT    = 64'h0B65_C6D6;
  localparam int     TT_RULE_KEPT      = 0;

  // The design forms the wire time from tracker estimates a few ps off the
  // model's, so a stamp this close to a change may be counted on either side.
  localparam real    TT_WIRE_SLACK_NS  = 0.100;

  longint tt_rate_edges[$];

  // phase boundaries on the wire, each with the edge of its first change
  real    tt_phase_start[$];
  longint tt_phase_change[$];
  string  tt_phase_name[$];
  bit     tt_phase_all_valid[$];
  bit     tt_phase_slope[$];

  // step landing on the last change of a burst, and the epoch it starts
  longint tt_land_edge;
  int     tt_land_epoch;

  // changes that some stamps of a burst must span, zero outside bursts
  int     tt_span_changes;

  // Cleared by +SWING=0, every rate written is the nominal one, which runs
  // the rate tests and their checks at a constant rate.
  int     tt_swing;

  real    tt_capture_worst_def;
  real    tt_capture_worst_true;
  int     tt_captures;

  function automatic longint tt_clamp(input longint rate, input longint nominal,
                                      input longint limit);
    if (rate > nominal + limit) begin
      return nominal + limit;
    end
    if (rate < nominal - limit) begin
      return nominal - limit;
    end
    return rate;
  endfunction

  function automatic real tt_abs(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic void tt_phase_add(input string name, input real start_ns,
                                       input longint change, input bit all_valid,
                                       input bit slope);
    tt_phase_start.push_back(start_ns);
    tt_phase_change.push_back(change);
    tt_phase_name.push_back(name);
    tt_phase_all_valid.push_back(all_valid);
    tt_phase_slope.push_back(slope);
  endfunction

  function automatic void tt_rate_reset();
    tt_rate_edges.delete();
    tt_phase_start.delete();
    tt_phase_change.delete();
    tt_phase_name.delete();
    tt_phase_all_valid.delete();
    tt_phase_slope.delete();
    tt_land_edge = -1;
    tt_land_epoch = 0;
    tt_span_changes = 0;
    tt_swing = 1;
    void'($value$plusargs("SWING=%d", tt_swing));
    tt_capture_worst_def = 0.0;
    tt_capture_worst_true = 0.0;
    tt_captures = 0;
  endfunction

  // A change of R at edge b, from a RATE_HI write that takes effect at b - 32
  task automatic tt_rate_hi_at(input longint b, input longint rate, input longint limit);
    tt_write_at(R_RATE_HI, {20'h0, 12'(rate >>> 32)}, b - TT_RATE_EDGES);
    tt_rate_edges.push_back(b);
    mtsu_model_set_rate(real'(b) * CORE_PERIOD_NS, tt_clamp(rate, longint'(RATE_NOMINAL), limit));
  endtask

  // PPS_TB and PPS_OFS of the pulse whose first rising core edge at or
  // after it is edge n, with code c
  task automatic tt_capture_check(input string name, input longint n, input real t_pulse,
                                  input int code, input int accepts_before);
    logic [31:0] data;
    longint      raw;
    real         seen_ns;
    real         ofs_ns;
    real         defined_ns;
    real         cycle_ns;
    real         true_ns;
    longint      d;

    reg_read(REF_ACCEPT_CNT, data);
    if (int'(data) != accepts_before + 1) begin
      tb_error($sformatf("%s: ACCEPT_CNT %0d after one pulse, %0d expected", name, data,
                         accepts_before + 1));
    end
    ref_read64(REF_PPS_TB_LO, raw);
    seen_ns = real'(raw) / 65536.0;
    ref_read64(REF_PPS_OFS_LO, raw);
    ofs_ns = ref_signed48(raw);

    // C = E(n) - f(c) x R(n - 1), from the model and from the cycle model
    defined_ns = mtsu_model_ref_capture_of(t_pulse, code);
    mtsu_pps_model_run(n);
    cycle_ns = real'(mtsu_pps_model_tod(n)) / 65536.0 -
               (real'(code) + 0.5) / 256.0 * real'(mtsu_pps_model_rate(n - 1)) * TT_RATE_UNIT_NS;
    true_ns = mtsu_model_ref_tb_at(t_pulse);
    d = n - tt_rate_edges[$];
    tt_captures++;
    $display("%s: pulse on edge %0d from the rate change, code %0d, PPS_TB %.4f ns, %.2f ps from the definition, %.2f ps from the true instant, PPS_OFS %.2f ps from PPS_TB",
             name, d, code, seen_ns, (seen_ns - defined_ns) * 1000.0,
             (seen_ns - true_ns) * 1000.0, (ofs_ns - seen_ns) * 1000.0);
    if (tt_abs(defined_ns - cycle_ns) > TT_EXACT_NS) begin
      tb_error($sformatf("%s: the model's capture %.4f ns differs from the cycle model's %.4f ns",
                         name, defined_ns, cycle_ns));
    end
    if (tt_abs(seen_ns - defined_ns) > tt_capture_worst_def) begin
      tt_capture_worst_def = tt_abs(seen_ns - defined_ns);
    end
    if (tt_abs(ofs_ns - defined_ns) > tt_capture_worst_def) begin
      tt_capture_worst_def = tt_abs(ofs_ns - defined_ns);
    end
    if (tt_abs(seen_ns - true_ns) > tt_capture_worst_true) begin
      tt_capture_worst_true = tt_abs(seen_ns - true_ns);
    end
    if (tt_abs(ofs_ns - true_ns) > tt_capture_worst_true) begin
      tt_capture_worst_true = tt_abs(ofs_ns - true_ns);
    end
    if (tt_abs(seen_ns - defined_ns) > TT_EXACT_NS) begin
      tb_error($sformatf("%s: PPS_TB %.4f ns on edge %0d from the rate change is %.2f ps from its definition",
                         name, seen_ns, d, (seen_ns - defined_ns) * 1000.0));
    end
    if (tt_abs(ofs_ns - defined_ns) > TT_EXACT_NS) begin
      tb_error($sformatf("%s: PPS_OFS %.4f ns on edge %0d from the rate change is %.2f ps from its definition",
                         name, ofs_ns, d, (ofs_ns - defined_ns) * 1000.0));
    end
    if (tt_abs(seen_ns - true_ns) > TT_CAPTURE_NS || tt_abs(ofs_ns - true_ns) > TT_CAPTURE_NS) begin
      tb_error($sformatf("%s: PPS_TB %.2f ps and PPS_OFS %.2f ps from the true instant on edge %0d from the rate change, %.0f ps allowed",
                         name, (seen_ns - true_ns) * 1000.0, (ofs_ns - true_ns) * 1000.0, d,
                         TT_CAPTURE_NS * 1000.0));
    end
  endtask

  // One RATE_HI write so that R takes the new rate on edge b, and one PPS
  // pulse whose edge n lies d edges after that change
  task automatic tt_rate_change_case(input int index, input int d, input longint rate,
                                     input longint limit, input real phase);
    string       name = $sformatf("rate change %0d", index);
    longint      b;
    longint      n;
    real         t_pulse;
    int          code;
    logic [31:0] data;
    snap_t       s;

    reg_read(REF_ACCEPT_CNT, data);
    @(negedge clk);
    b = longint'(core_cycles) + 40 + TT_RATE_EDGES;
    n = b + d;
    t_pulse = (real'(n) - 1.0 + phase) * CORE_PERIOD_NS;
    u_pps.pulse(t_pulse, 40.0);
    code = mtsu_model_ref_code_at(t_pulse);
    tt_rate_hi_at(b, rate, limit);
    tt_wait_edge(n + 250);
    tt_capture_check(name, n, t_pulse, code, int'(data));
    reg_write(REF_CTRL, 32'h000C0000);
    reg_write(REF_CTRL, 32'h000C0001);
    tt_snapshot(name, s);
  endtask

  // Edges at which kept stamp i can have been converted: after its wire
  // time, before its frame ended, and on the side of a burst's step that
  // its epoch gives
  function automatic void tt_convert_range(input int i, output longint lo, output longint hi);
    mtsu_scoreboard sb = scoreboards[0];

    lo = longint'($ceil((sb.kept_wire_ns[i] + TT_WIRE_SLACK_NS) / CORE_PERIOD_NS));
    hi = longint'($floor(sb.kept_out_ns[i] / CORE_PERIOD_NS));
    if (tt_land_edge >= 0) begin
      if (sb.kept_epoch[i] == tt_land_epoch) begin
        lo = (lo < tt_land_edge) ? tt_land_edge : lo;
      end else begin
        hi = (hi >= tt_land_edge) ? tt_land_edge - 1 : hi;
      end
    end
  endfunction

  // least-squares slope of the mean stamp error over the PCS lane, in ns
  // per lane, from lanes with at least 10 stamps
  function automatic real tt_lane_slope(input real sum[PCS_LANES], input int count[PCS_LANES]);
    real mean_lane = 0.0;
    real mean_error = 0.0;
    real product = 0.0;
    real square = 0.0;
    int  lanes = 0;

    for (int l = 0; l < PCS_LANES; l++) begin
      if (count[l] >= 10) begin
        mean_lane += real'(l);
        mean_error += sum[l] / real'(count[l]);
        lanes++;
      end
    end
    if (lanes < 2) begin
      return 0.0;
    end
    mean_lane /= real'(lanes);
    mean_error /= real'(lanes);
    for (int l = 0; l < PCS_LANES; l++) begin
      if (count[l] >= 10) begin
        product += (real'(l) - mean_lane) * (sum[l] / real'(count[l]) - mean_error);
        square += (real'(l) - mean_lane) * (real'(l) - mean_lane);
      end
    end
    return product / square;
  endfunction

  // The floor is the worst valid stamp that stamp_accuracy gives without
  // clock noise. A stretch at the nominal rate alone is too short to set
  // it, because the offset set of each marker round moves the error by a
  // few ps.
  localparam real    TT_FLOOR_NS       = 0.020;

  // Kept stamps by phase, phase 0 at the nominal rate. The status rules of
  // the wire time decide which stamps must be invalid and which must not.
  task automatic tt_rate_stamp_check(input real last_ns);
    mtsu_scoreboard sb = scoreboards[0];
    int             phases = tt_phase_start.size();
    int             count[$];
    int             beyond[$];
    int             must_invalid[$];
    int             either[$];
    int             spanning[$];
    real            worst[$];
    real            sum_sq[$];
    longint         last_beyond[$];
    real            lane_sum[$][PCS_LANES];
    int             lane_count[$][PCS_LANES];
    real            slope[$];
    int             failures = 0;
    int             status_failures = 0;

    for (int k = 0; k < phases; k++) begin
      real sums[PCS_LANES];
      int  counts[PCS_LANES];

      foreach (sums[l]) begin
        sums[l] = 0.0;
        counts[l] = 0;
      end
      count.push_back(0);
      beyond.push_back(0);
      must_invalid.push_back(0);
      either.push_back(0);
      spanning.push_back(0);
      worst.push_back(0.0);
      sum_sq.push_back(0.0);
      last_beyond.push_back(-1);
      lane_sum.push_back(sums);
      lane_count.push_back(counts);
    end

    foreach (sb.kept_wire_ns[i]) begin
      real    t = sb.kept_wire_ns[i];
      real    err = sb.kept_error_ns[i];
      int     status = sb.kept_status[i];
      int     lane = sb.kept_lane[i];
      longint n = longint'($floor(t / CORE_PERIOD_NS));
      real    bound = TT_FLOOR_NS;
      longint lo;
      longint hi;
      int     early_rule;
      int     late_rule;
      int     k = 0;

      if (t > last_ns) begin
        continue;
      end
      while (k + 1 < phases && t >= tt_phase_start[k + 1]) begin
        k++;
      end

      // status rules of section 7.6 at the earliest and latest conversion
      tt_convert_range(i, lo, hi);
      early_rule = mtsu_model_stamp_rule(t + TT_WIRE_SLACK_NS, lo);
      late_rule = mtsu_model_stamp_rule(t - TT_WIRE_SLACK_NS, hi);
      if (tt_span_changes > 0 &&
          mtsu_model_changes_after(t + TT_WIRE_SLACK_NS, lo) >= tt_span_changes) begin
        spanning[k]++;
      end
      if (early_rule != TT_RULE_KEPT) begin
        must_invalid[k]++;
        if (status != STAT_INVALID) begin
          status_failures++;
          if (status_failures <= 20) begin
            tb_error($sformatf("%s: stamp of the frame at %.3f ns (PCS lane %0d) is not invalid, with %0d rate changes after it by edge %0d",
                               tt_phase_name[k], t, lane, mtsu_model_changes_after(t, lo), lo));
          end
        end
      end else if (late_rule == TT_RULE_KEPT) begin
        if (status == STAT_INVALID || (tt_phase_all_valid[k] && status != STAT_VALID)) begin
          status_failures++;
          if (status_failures <= 20) begin
            tb_error($sformatf("%s: stamp of the frame at %.3f ns (PCS lane %0d) has status %0d, with %0d rate changes after it by edge %0d",
                               tt_phase_name[k], t, lane, status, mtsu_model_changes_after(t, hi),
                               hi));
          end
        end
      end else begin
        either[k]++;
      end
      if (status == STAT_INVALID) begin
        continue;
      end

      // accuracy
      count[k]++;
      sum_sq[k] += err * err;
      lane_sum[k][lane] += err;
      lane_count[k][lane]++;
      if (tt_abs(err) > worst[k]) begin
        worst[k] = tt_abs(err);
      end
      if (tt_abs(err) > bound) begin
        beyond[k]++;
        last_beyond[k] = n - tt_phase_change[k];
        failures++;
        if (failures <= 20) begin
          tb_error($sformatf("%s: stamp of the frame at %.3f ns (PCS lane %0d), %0d edges after the first change, is %.2f ps from the model, %.2f ps allowed",
                             tt_phase_name[k], t, lane, n - tt_phase_change[k], err * 1000.0,
                             bound * 1000.0));
        end
      end
    end

    // worst error by 1,000 edges from the change, for the changes alone
    for (int k = 1; k < phases; k++) begin
      real profile[20];
      int  samples[20];

      if (tt_phase_name[k].substr(0, 2) != "one") begin
        continue;
      end
      foreach (profile[b]) begin
        profile[b] = 0.0;
        samples[b] = 0;
      end
      foreach (sb.kept_wire_ns[i]) begin
        longint n = longint'($floor(sb.kept_wire_ns[i] / CORE_PERIOD_NS));
        longint b = (n - tt_phase_change[k] + 1000) / 1000;

        if (sb.kept_status[i] != STAT_INVALID && n >= tt_phase_change[k] - 1000 && b < 20 &&
            (k + 1 == phases || sb.kept_wire_ns[i] < tt_phase_start[k + 1])) begin
          samples[b]++;
          if (tt_abs(sb.kept_error_ns[i]) > profile[b]) begin
            profile[b] = tt_abs(sb.kept_error_ns[i]);
          end
        end
      end
      foreach (profile[b]) begin
        if (samples[b] != 0) begin
          $display("%s: worst stamp error %.2f ps over %0d instants %0d to %0d edges after the change",
                   tt_phase_name[k], profile[b] * 1000.0, samples[b], 1000 * b - 1000,
                   1000 * b - 1);
        end
      end
    end

    for (int k = 0; k < phases; k++) begin
      slope.push_back(tt_lane_slope(lane_sum[k], lane_count[k]));
      $display("stamps %s: %0d valid or degraded, rms %.2f ps, worst %.2f ps, %0d beyond their bound, the last of them %0d edges after the first change; %0d that must be invalid, %0d either way, %0d spanning %0d changes; error slope %.3f ps per PCS lane",
               tt_phase_name[k], count[k],
               count[k] != 0 ? 1000.0 * $sqrt(sum_sq[k] / count[k]) : 0.0, 1000.0 * worst[k],
               beyond[k], last_beyond[k], must_invalid[k], either[k], spanning[k],
               tt_span_changes, 1000.0 * slope[k]);
      if (count[k] < 200) begin
        tb_error($sformatf("%s: %0d stamps, too few to judge", tt_phase_name[k], count[k]));
      end
      if (tt_span_changes > 0 && k != 0 && spanning[k] < 5) begin
        tb_error($sformatf("%s: %0d stamps span all %0d changes, too few to judge",
                           tt_phase_name[k], spanning[k], tt_span_changes));
      end
      if (tt_phase_slope[k]) begin
        for (int l = 0; l < PCS_LANES; l++) begin
          if (lane_count[k][l] < 10) begin
            tb_error($sformatf("%s: %0d stamps on PCS lane %0d, too few to judge",
                               tt_phase_name[k], lane_count[k][l], l));
          end
        end
        if (tt_abs(slope[k] - slope[0]) > TT_SLOPE_LIMIT_NS) begin
          tb_error($sformatf("%s: stamp error slope %.3f ps per PCS lane against %.3f ps at the nominal rate, %.3f ps allowed",
                             tt_phase_name[k], 1000.0 * slope[k], 1000.0 * slope[0],
                             1000.0 * TT_SLOPE_LIMIT_NS));
        end
      end
    end
    $display("stamp floor %.2f ps, %0d stamps beyond it, %0d with a wrong status",
             TT_FLOOR_NS * 1000.0, failures, status_failures);
  endtask

  // One write alone that changes the applied rate to the clamp of rate,
  // followed by traffic for two marker intervals. Each phase starts 2 us
  // before its first change, so that it takes the frames in flight.
  task automatic tt_rate_change_alone(input string name, input logic [15:0] addr,
                                      input logic [31:0] data, input longint rate,
                                      input longint limit);
    longint w;
    real    start_ns;
    snap_t  s;

    @(negedge clk);
    w = longint'(core_cycles) + 4;
    tt_write_at(addr, data, w);
    tt_rate_edges.push_back(w + TT_RATE_EDGES);
    mtsu_model_set_rate(real'(w + TT_RATE_EDGES) * CORE_PERIOD_NS,
                        tt_clamp(rate, longint'(RATE_NOMINAL), limit));
    start_ns = real'(w + TT_RATE_EDGES) * CORE_PERIOD_NS;
    tt_phase_add(name, start_ns - 2_000.0, w + TT_RATE_EDGES, 1'b0, 1'b0);
    #(2.0 * interval_ns() + 4_000.0);
    tt_snapshot(name, s);
  endtask

  // nominal rate and reset limit again, with a new anchor
  task automatic tt_rate_restore();
    longint w;

    @(negedge clk);
    w = longint'(core_cycles) + 4;
    tt_write_at(R_RATE_HI, {20'h0, 12'(RATE_NOMINAL >> 32)}, w);
    mtsu_model_set_rate(real'(w + TT_RATE_EDGES) * CORE_PERIOD_NS, longint'(RATE_NOMINAL));
    repeat (100) @(posedge clk);
    u_tod_mon.set_limits(RATE_NOMINAL, 32'(TT_RESET_LIMIT));
    reg_write(R_RATE_LIMIT, 32'(TT_RESET_LIMIT));
    repeat (100) @(posedge clk);
    check_start = 1'b0;
    anchor_tod();
    tod_monitor_on = 1'b0;
  endtask

  // Back-to-back frames with ideal lane clocks. After a stretch at the
  // nominal rate, one change alone by the reset limit, one alone to the
  // largest limit, then RATE swinging between the two clamps of the largest
  // limit 360 edges apart, each change with a PPS pulse from 31 edges
  // before it to 2 edges after it.
  task automatic test_rate_change_stamps();
    longint nominal = longint'(RATE_NOMINAL);
    longint fast;
    real    last_ns;
    int     index = 0;
    snap_t  s;

    tt_rate_reset();
    fast = nominal + longint'(tt_swing) * (64'sd1 <<< 33);
    set_ready(READY_ALWAYS);
    mtsu_model_ref_init(seed);
    bring_up();
    tod_monitor_on = 1'b0;
    tt_anchor("rate change");
    snapshot(s);
    mtsu_model_ref_tb_anchor(s.t_ns, s.tbase);
    traffic(0, 1, 64, 64, 0, 0);
    settle();
    scoreboards[0].keep_stamps = 1'b1;
    tt_phase_add("at the nominal rate", 0.0, 0, 1'b0, 1'b0);

    // captures against the reference
    reg_write(REF_PPS_MIN_WIDTH, 32'd20);
    reg_write(REF_PPS_GUARD, 32'd64);
    reg_write(REF_CTRL, 32'h000C0001);
    #10_000.0;

    // changes alone, up by the reset limit, then up to the largest limit
    tt_rate_change_alone("one change at the reset limit", R_RATE_HI,
                         {20'h0, 12'(fast >>> 32)}, fast, TT_RESET_LIMIT);
    u_tod_mon.set_limits(RATE_NOMINAL, 32'(TT_LARGEST_LIMIT));
    tt_rate_change_alone("one change to the largest limit", R_RATE_LIMIT, 32'(TT_LARGEST_LIMIT),
                         fast, TT_LARGEST_LIMIT);

    // a change of R every 360 edges
    for (int d = -31; d <= 2; d++) begin
      longint step = longint'(tt_swing) * (64'sd1 <<< 33);
      longint rate = nominal + ((index % 2 == 0) ? -step : step);

      tt_rate_change_case(index, d, rate, TT_LARGEST_LIMIT, 0.05 + 0.3 * real'(index % 3));
      if (index == 0) begin
        tt_phase_add("swinging at the largest limit",
                     real'(tt_rate_edges[$]) * CORE_PERIOD_NS - 2_000.0, tt_rate_edges[$], 1'b0,
                     1'b0);
      end
      index++;
    end
    #2_000.0;
    last_ns = $realtime - 2_000.0;

    drain(50000.0);
    tt_rate_stamp_check(last_ns);
    $display("captures: %0d, worst %.2f ps from the definition and %.2f ps from the true instant",
             tt_captures, tt_capture_worst_def * 1000.0, tt_capture_worst_true * 1000.0);
    tt_rate_restore();
  endtask

  // Frames of 64 to 256 bytes with one PCS lane 8 blocks short of the
  // deskew depth behind the others, so that a stamp is converted long
  // after its wire time. After a stretch at the nominal rate, RATE swings
  // between the clamps of the largest limit CHANGES times, SPACING edges
  // apart, and a step of 1 us lands on the last change. Its epoch tells
  // which stamps were converted at or after that edge.
  task automatic test_rate_burst_stamps();
    longint nominal = longint'(RATE_NOMINAL);
    longint amount = 1000;
    int     changes = 5;
    int     spacing = 200;
    longint first;
    longint b;
    real    last_ns;
    snap_t  s;

    void'($value$plusargs("CHANGES=%d", changes));
    void'($value$plusargs("SPACING=%d", spacing));
    tt_rate_reset();
    exact_skew = DESKEW - 8;
    set_ready(READY_ALWAYS);
    bring_up();
    tod_monitor_on = 1'b0;
    tt_anchor("rate burst");
    u_tod_mon.set_limits(RATE_NOMINAL, 32'(TT_LARGEST_LIMIT));
    reg_write(R_RATE_LIMIT, 32'(TT_LARGEST_LIMIT));
    traffic(0, 1, 64, 256, 1, 3);
    settle();
    scoreboards[0].keep_stamps = 1'b1;
    tt_phase_add("at the nominal rate", 0.0, 0, 1'b1, 1'b0);
    #10_000.0;

    // the burst, with the step requested 59 edges before its last change
    tt_load_step(amount);
    tt_snapshot("before the burst", s);
    @(negedge clk);
    first = longint'(core_cycles) + 100;
    tt_phase_add($sformatf("burst of %0d changes", changes),
                 real'(first) * CORE_PERIOD_NS - 2_000.0, first, 1'b1, 1'b0);
    for (int i = 0; i < changes; i++) begin
      longint step = longint'(tt_swing) * (64'sd1 <<< 33);
      longint rate = nominal + ((i % 2 == 0) ? step : -step);

      b = first + longint'(i * spacing);
      if (i == changes - 1) begin
        mtsu_model_tod_step(s.epoch, 0, 0, int'(amount));
        tt_issue_at(amount, b - TT_LAND_EDGES);
      end
      tt_rate_hi_at(b, rate, TT_LARGEST_LIMIT);
    end
    tt_land_edge = b;
    tt_land_epoch = (s.epoch + 1) & 32'hFFFF;
    tt_span_changes = (tt_swing != 0) ? changes : 0;
    tt_wait_edge(b + 3000);
    last_ns = real'(b + 2000) * CORE_PERIOD_NS;

    drain(50000.0);
    tt_rate_stamp_check(last_ns);
    tt_rate_restore();
  endtask

  // Frames of 64 to 256 bytes. After a stretch at the nominal rate, RATE
  // moves to the upper clamp of the largest limit, and after 20,000 edges
  // the steady stretch starts, whose stamps must keep the floor on every
  // PCS lane, with no error that grows with the lane.
  task automatic test_rate_limit_stamps();
    longint fast;
    longint b;
    real    last_ns;
    snap_t  s;

    tt_rate_reset();
    fast = longint'(RATE_NOMINAL) + longint'(tt_swing) * (64'sd1 <<< 33);
    set_ready(READY_ALWAYS);
    bring_up();
    tod_monitor_on = 1'b0;
    tt_anchor("largest limit");
    u_tod_mon.set_limits(RATE_NOMINAL, 32'(TT_LARGEST_LIMIT));
    reg_write(R_RATE_LIMIT, 32'(TT_LARGEST_LIMIT));
    traffic(0, 1, 64, 256, 1, 3);
    settle();
    scoreboards[0].keep_stamps = 1'b1;
    tt_phase_add("at the nominal rate", 0.0, 0, 1'b1, 1'b0);
    #20_000.0;

    @(negedge clk);
    b = longint'(core_cycles) + 40;
    tt_rate_hi_at(b, fast, TT_LARGEST_LIMIT);
    tt_phase_add("after the change to the upper clamp", real'(b) * CORE_PERIOD_NS - 2_000.0, b,
                 1'b1, 1'b0);
    tt_phase_add("steady at the upper clamp", real'(b + 20_000) * CORE_PERIOD_NS, b, 1'b1, 1'b1);
    tt_wait_edge(b + 20_000 + 23_000);
    tt_snapshot("largest limit", s);
    last_ns = real'(b + 20_000 + 22_000) * CORE_PERIOD_NS;

    drain(50000.0);
    tt_rate_stamp_check(last_ns);
    tt_rate_restore();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_time_test(input string name, output bit found);
    found = 1'b1;
    tt_mismatches = 0;
    tt_period_reg = 1_000_000_000;
    case (name)
      "step_after_reset":  test_step_after_reset();
      "pps_period_change": test_pps_period_change();
      "pps_width_change":  test_pps_width_change();
      "servo_step_sweep":  test_servo_step_sweep();
      "servo_stale":       test_servo_stale();
      "pps_rate_limit":    test_pps_rate_limit();
      "servo_stale_holdover": test_servo_stale_holdover();
      "rate_write_edge":   test_rate_write_edge();
      "applied_edge":      test_applied_edge();
      "rate_change_stamps": test_rate_change_stamps();
      "rate_burst_stamps": test_rate_burst_stamps();
      "rate_limit_stamps": test_rate_limit_stamps();
      default:             found = 1'b0;
    endcase
  endtask
