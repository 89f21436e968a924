// ============================================================================
// mtsu_tb_tests_pps.svh : PPS output across time steps
// ============================================================================

  // ==========================================================================
  // Pulse and step records
  // ==========================================================================

  typedef struct {
    real rise_ns;
    real fall_ns;
    int  code;
    bit  loose;
  } pps_pulse_t;

  pps_pulse_t pps_seen[$];
  logic       pps_seen_q = 1'b0;
  real        pps_epoch_edge_ns;
  logic [EPOCH_W-1:0] pps_epoch_q;
  real        pps_write_edge_ns;

  // Edge times are those of the rising edge that ends each cycle.
  always @(negedge clk) begin
    if (pps_out === 1'b1 && pps_seen_q !== 1'b1) begin
      pps_pulse_t p;

      p.rise_ns = $realtime - CORE_PERIOD_NS / 2.0;
      p.fall_ns = -1.0;
      p.code = int'(pps_code_out);
      p.loose = 1'b0;
      pps_seen.push_back(p);
    end
    if (pps_out !== 1'b1 && pps_seen_q === 1'b1 && pps_seen.size() != 0) begin
      pps_seen[pps_seen.size()-1].fall_ns = $realtime - CORE_PERIOD_NS / 2.0;
    end
    pps_seen_q = pps_out;

    // edge after which the published epoch last changed
    if (`MTSU_TOD_BUS.epoch !== pps_epoch_q) begin
      pps_epoch_edge_ns = $realtime - CORE_PERIOD_NS / 2.0;
      pps_epoch_q = `MTSU_TOD_BUS.epoch;
    end

    // edge at which a write takes effect, the one after its later handshake
    if (axil_req.awvalid && axil_rsp.awready === 1'b1 || axil_req.wvalid && axil_rsp.wready === 1'b1) begin
      pps_write_edge_ns = $realtime + CORE_PERIOD_NS * 1.5;
    end
  end

  // ==========================================================================
  // Expected pulses
  // ==========================================================================

  real         pps_period_ns;
  real         pps_width_ns;
  int          pps_delay_step;
  int          pps_land_cycles;
  pps_pulse_t  pps_expected[$];

  // a ratio within this of a whole number leaves the edge open by one cycle
  localparam real PPS_EDGE_SLACK = 1e-4;

  function automatic bit pps_near_whole(input real value);
    real miss = value - $floor(value + 0.5);

    return miss < PPS_EDGE_SLACK && miss > -PPS_EDGE_SLACK;
  endfunction

  // Pulses of the ticks that the time of day of epoch reaches by its rate on
  // the edges from first_ns to last_ns, by section 7.4, appended in order.
  // A tick reached while the previous pulse is still high gives none.
  function automatic void pps_expect_segment(input real first_ns, input real last_ns,
                                             input int epoch);
    real rate = mtsu_model_rate_ns();
    real rest0 = mtsu_model_pps_rest(first_ns, epoch, int'(pps_period_ns), 0);

    for (int k = 0; k < 64; k++) begin
      real        tick_rest = rest0 + real'(k) * pps_period_ns;
      int         rise_edge = int'($ceil(tick_rest / rate)) - 1;
      real        rest;
      int         fall_edge;
      real        code;
      pps_pulse_t p;

      p.rise_ns = first_ns + real'(rise_edge) * CORE_PERIOD_NS;
      if (p.rise_ns > last_ns + 0.1) begin
        break;
      end
      rest = tick_rest - real'(rise_edge) * rate;
      fall_edge = int'($ceil((rest + pps_width_ns) / rate)) - 1;
      p.fall_ns = p.rise_ns + real'(fall_edge) * CORE_PERIOD_NS;
      code = $floor(rest * 65536.0 / real'(pps_delay_step));
      p.code = code > 255.0 ? 255 : int'(code);
      p.loose = pps_near_whole(tick_rest / rate) || pps_near_whole((rest + pps_width_ns) / rate);
      if (pps_expected.size() != 0 &&
          p.rise_ns < pps_expected[pps_expected.size()-1].fall_ns - 0.1) begin
        continue;
      end
      pps_expected.push_back(p);
    end
  endfunction

  // observed pulses rising from first_ns to last_ns against the expected list
  function automatic void pps_compare(input string name, input real first_ns, input real last_ns);
    pps_pulse_t seen[$];

    foreach (pps_seen[i]) begin
      if (pps_seen[i].rise_ns > first_ns - 0.1 && pps_seen[i].rise_ns < last_ns + 0.1) begin
        seen.push_back(pps_seen[i]);
      end
    end
    if (seen.size() != pps_expected.size()) begin
      tb_error($sformatf("%s: %0d pulses, %0d expected", name, seen.size(),
                         pps_expected.size()));
    end
    for (int i = 0; i < seen.size() && i < pps_expected.size(); i++) begin
      real slack = pps_expected[i].loose ? CORE_PERIOD_NS + 0.1 : 0.1;
      real rise_miss = (seen[i].rise_ns - pps_expected[i].rise_ns) / CORE_PERIOD_NS;
      real fall_miss = (seen[i].fall_ns - pps_expected[i].fall_ns) / CORE_PERIOD_NS;

      $display("%s: pulse %0d rose %.0f cycles from the expected edge, code %0d (model %0d), fell %.0f cycles from it, high %.0f cycles",
               name, i, rise_miss, seen[i].code, pps_expected[i].code, fall_miss,
               (seen[i].fall_ns - seen[i].rise_ns) / CORE_PERIOD_NS);
      if (seen[i].rise_ns - pps_expected[i].rise_ns > slack ||
          pps_expected[i].rise_ns - seen[i].rise_ns > slack) begin
        tb_error($sformatf("%s: pulse %0d rose %.1f cycles off the last edge before its tick",
                           name, i, rise_miss));
      end
      if (seen[i].code > pps_expected[i].code + 1 || seen[i].code < pps_expected[i].code - 1) begin
        tb_error($sformatf("%s: pulse %0d code %0d, model %0d", name, i, seen[i].code,
                           pps_expected[i].code));
      end
      if (seen[i].fall_ns < 0.0 || seen[i].fall_ns - pps_expected[i].fall_ns > slack ||
          pps_expected[i].fall_ns - seen[i].fall_ns > slack) begin
        tb_error($sformatf("%s: pulse %0d fell %.1f cycles off the last edge before its tick plus the width",
                           name, i, fall_miss));
      end
    end
  endfunction

  // ==========================================================================
  // Steps placed on a chosen edge
  // ==========================================================================

  // The STEP_CTRL write is started at a falling edge with the register bus
  // idle, so the step lands a fixed number of rising edges later.
  task automatic pps_issue(input bit neg, output real call_ns);
    @(negedge clk);
    call_ns = $realtime;
    reg_write(R_STEP_CTRL, {30'h0, neg, 1'b1});
  endtask

  task automatic pps_load_step(input longint amount, output bit neg, output longint sec,
                               output int ns);
    longint magnitude = amount < 0 ? -amount : amount;

    neg = amount < 0;
    sec = magnitude / 1_000_000_000;
    ns = int'(magnitude % 1_000_000_000);
    reg_write(R_STEP_NS, 32'(ns));
    reg_write(R_STEP_SEC_LO, sec[31:0]);
    reg_write(R_STEP_SEC_HI, {16'h0, sec[47:32]});
  endtask

  // Zero-size steps give the number of rising edges from the call to the
  // edge on which the new epoch is first published.
  task automatic pps_measure_landing();
    int    seen[3];
    snap_t s;

    for (int i = 0; i < 3; i++) begin
      real    call_ns;
      bit     neg;
      longint sec;
      int     ns;

      check_tod(s);
      pps_load_step(0, neg, sec, ns);
      mtsu_model_tod_step(s.epoch, 0, 0, 0);
      u_tod_mon.expect_step(1'b0, 0, 0);
      pps_issue(1'b0, call_ns);
      repeat (40) @(negedge clk);
      seen[i] = int'($floor((pps_epoch_edge_ns - call_ns) / CORE_PERIOD_NS + 0.5));
      $display("zero-size step: new epoch on rising edge %0d after the call, %0d after the STEP_CTRL write took effect",
               seen[i], int'($floor((pps_epoch_edge_ns - pps_write_edge_ns) / CORE_PERIOD_NS + 0.5)));
    end
    check_tod(s);
    if (seen[0] != seen[1] || seen[1] != seen[2] || seen[0] < 1) begin
      tb_error($sformatf("zero-size steps landed %0d, %0d and %0d edges after the call", seen[0],
                         seen[1], seen[2]));
    end
    pps_land_cycles = seen[0];
  endtask

  // time of day now, whole ns, in the epoch of the last checked snapshot
  function automatic real pps_tod_ns(input real t_ns);
    return mtsu_model_tod_at(t_ns, last_snap.epoch);
  endfunction

  // One case. A setup step puts the time of day 4 us before old_ns. The step
  // then lands when the time of day reaches old_ns, either by amount
  // (fixed) or by whole ns so that tick_ns is reached on the edges_before-th
  // edge from the landing. Every pulse from the setup step to the end is
  // checked against the rule of section 7.4.
  task automatic pps_case(input string name, input real old_ns, input real tick_ns,
                          input int edges_before, input bit fixed, input longint amount);
    snap_t  s;
    real    rate = mtsu_model_rate_ns();
    real    now_ns;
    real    call_ns;
    real    planned_call_ns;
    real    land_ns;
    real    setup_ns;
    real    end_ns;
    real    tod_land;
    longint delta;
    longint setup;
    int     lead;
    int     epoch_old;
    bit     neg;
    longint sec;
    int     ns;

    // setup step
    check_tod(s);
    setup = longint'($floor(old_ns - 4000.0 - pps_tod_ns(last_snap.t_ns) + 0.5));
    begin
      real t_before = $realtime;

      tod_step(setup < 0, (setup < 0 ? -setup : setup) / 1_000_000_000,
               int'((setup < 0 ? -setup : setup) % 1_000_000_000));
      setup_ns = pps_epoch_edge_ns;
      if (setup_ns < t_before) begin
        tb_error($sformatf("%s: setup step not seen on the time-of-day bus", name));
      end
    end
    epoch_old = last_snap.epoch;

    // the call falls lead edges from now, so the step lands near old_ns
    @(negedge clk);
    now_ns = $realtime;
    lead = int'($floor((old_ns - pps_tod_ns(now_ns + CORE_PERIOD_NS / 2.0)) / rate + 0.5)) -
        pps_land_cycles;
    if (lead < 300) begin
      tb_error($sformatf("%s: only %0d cycles left to place the step", name, lead));
      lead = 300;
    end
    planned_call_ns = now_ns + real'(lead) * CORE_PERIOD_NS;
    land_ns = planned_call_ns + real'(pps_land_cycles) * CORE_PERIOD_NS - CORE_PERIOD_NS / 2.0;
    tod_land = pps_tod_ns(land_ns);
    if (fixed) begin
      delta = amount;
    end else begin
      delta = longint'($floor(tick_ns - tod_land - (real'(edges_before) - 0.5) * rate + 0.5));
    end
    pps_load_step(delta, neg, sec, ns);
    mtsu_model_tod_step(epoch_old, int'(neg), sec, ns);
    u_tod_mon.expect_step(neg, sec, longint'(ns));
    while ($realtime < planned_call_ns - CORE_PERIOD_NS) begin
      @(negedge clk);
    end
    pps_issue(neg, call_ns);
    if (call_ns - planned_call_ns > 0.1 || planned_call_ns - call_ns > 0.1) begin
      tb_error($sformatf("%s: step call missed its edge by %.2f ns", name,
                         call_ns - planned_call_ns));
    end
    $display("%s: step %s%0d s %0d ns at %.3f ns into the second, %.3f ns past a tick",
             name, neg ? "-" : "+", sec, ns, tod_land - 1e9 * $floor(tod_land / 1e9),
             tod_land - pps_period_ns * $floor(tod_land / pps_period_ns));

    // pulses until the last expected one has fallen
    end_ns = land_ns + real'(fixed ? 4000 : edges_before + 400) * CORE_PERIOD_NS +
        pps_width_ns / rate * CORE_PERIOD_NS;
    while ($realtime < end_ns) begin
      @(negedge clk);
    end
    if (pps_epoch_edge_ns - land_ns > 0.1 || land_ns - pps_epoch_edge_ns > 0.1) begin
      tb_error($sformatf("%s: step published %.1f edges from the planned edge", name,
                         (pps_epoch_edge_ns - land_ns) / CORE_PERIOD_NS));
    end
    pps_expected.delete();
    pps_expect_segment(setup_ns, land_ns - CORE_PERIOD_NS, epoch_old);
    pps_expect_segment(land_ns, end_ns, (epoch_old + 1) & 16'hffff);
    pps_compare(name, setup_ns, end_ns);
    check_tod(s);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // Software steps of both signs, with and without a carry into the
  // seconds, land 1, 50, 150 and 250 edges before a tick of the new time.
  // Steps over a tick, steps back over one and steps during a pulse follow.
  task automatic test_pps_step();
    snap_t s;
    real   base;
    real   period;
    int    edges[4] = '{1, 50, 150, 250};

    servo_bring_up();
    pps_period_ns = 100_000.0;
    pps_width_ns = 200.0;
    pps_delay_step = 655;
    period = pps_period_ns;
    reg_write(R_REF_PERIOD, 32'(longint'(pps_period_ns)));
    reg_write(R_PPS_WIDTH, 32'(longint'(pps_width_ns)));

    // the new period and width apply at the tick of the next second
    check_tod(s);
    tod_step(1'b0, 0, 1_000_000_000 - s.ns - 5000);
    #(3.0 * pps_period_ns);
    pps_measure_landing();
    $display("steps land on rising edge %0d after the call", pps_land_cycles);

    check_tod(s);
    base = real'(s.sec + 1) * 1e9;
    foreach (edges[i]) begin
      pps_case($sformatf("forward, %0d edges", edges[i]), base + 500e6 + 30e3,
               base + 500e6 + 3.0 * period, edges[i], 1'b0, 0);
      pps_case($sformatf("backward, %0d edges", edges[i]), base + 500e6 + 70e3,
               base + 500e6 - 2.0 * period, edges[i], 1'b0, 0);
      pps_case($sformatf("forward with carry, %0d edges", edges[i]), base + 1e9 - 40e3,
               base + 1e9 + 2.0 * period, edges[i], 1'b0, 0);
      pps_case($sformatf("backward with borrow, %0d edges", edges[i]), base + 1e9 + 30e3,
               base + 1e9 - 3.0 * period, edges[i], 1'b0, 0);
    end
    pps_case("forward by whole seconds", base + 500e6 + 30e3, base + 2e9 + 500e6 + 2.0 * period,
             50, 1'b0, 0);
    pps_case("backward by whole seconds", base + 2e9 + 500e6 + 30e3, base + 500e6 + period,
             150, 1'b0, 0);

    // over a tick, back over one, and during a pulse
    pps_case("forward over a tick", base + 500e6 + period - 300.0, 0.0, 0, 1'b1, 1000);
    pps_case("back over a tick", base + 500e6 + period + 600.0, base + 500e6 + period, 50, 1'b0,
             0);
    pps_case("forward during a pulse", base + 500e6 + period + 100.0, 0.0, 0, 1'b1, 5000);
    pps_case("back during a pulse, tick while high", base + 500e6 + period + 100.0, 0.0, 0, 1'b1,
             -150);
    pps_case("back during a pulse, tick after it", base + 500e6 + period + 100.0, 0.0, 0, 1'b1,
             -5000);
    $display("PPS output checked across %0d steps, %0d pulses seen", u_tod_mon.steps_seen,
             pps_seen.size());
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_pps_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "pps_step": test_pps_step();
      default:    found = 1'b0;
    endcase
  endtask
