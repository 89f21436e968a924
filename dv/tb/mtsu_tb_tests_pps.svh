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
    bit  width_open;
  } pps_pulse_t;

  pps_pulse_t pps_seen[$];
  logic       pps_seen_q = 1'b0;
  real        pps_epoch_edge_ns;
  logic [EPOCH_W-1:0] pps_epoch_q;
  real        pps_write_edge_ns;
  real        pps_bus_ns[$];
  tod_t       pps_bus[$];

  // Edge times are those of the rising edge that ends each cycle.
  always @(negedge clk) begin
    if (pps_out === 1'b1 && pps_seen_q !== 1'b1) begin
      pps_pulse_t p;

      p.rise_ns = $realtime - CORE_PERIOD_NS / 2.0;
      p.fall_ns = -1.0;
      p.code = int'(pps_code_out);
      p.loose = 1'b0;
      p.width_open = 1'b0;
      pps_seen.push_back(p);
    end
    if (pps_out !== 1'b1 && pps_seen_q === 1'b1 && pps_seen.size() != 0) begin
      pps_seen[pps_seen.size()-1].fall_ns = $realtime - CORE_PERIOD_NS / 2.0;
    end
    pps_seen_q = pps_out;

    // published time of the last edges, for the snapshot comparison
    pps_bus_ns.push_back($realtime - CORE_PERIOD_NS / 2.0);
    pps_bus.push_back(`MTSU_TOD_BUS);
    if (pps_bus.size() > 64) begin
      void'(pps_bus_ns.pop_front());
      void'(pps_bus.pop_front());
    end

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

  // The pulse lists are built in class methods, so that Verilator compiles
  // them once instead of copying them into every caller.
  class pps_expectation;
    // Pulses of the ticks that the time of day of epoch reaches by its rate on
    // the edges from first_ns to last_ns, by section 7.4, appended in order.
    // A tick reached while the previous pulse is still high gives none.
    static function void pps_expect_segment(input real first_ns, input real last_ns,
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
        p.width_open = 1'b0;
        if (pps_expected.size() != 0 &&
            p.rise_ns < pps_expected[pps_expected.size()-1].fall_ns - 0.1) begin
          continue;
        end

        // a pulse ending on the edge of the next rise runs on into it
        if (pps_expected.size() != 0 &&
            p.rise_ns < pps_expected[pps_expected.size()-1].fall_ns + 0.1) begin
          pps_expected[pps_expected.size()-1].fall_ns = p.fall_ns;
          continue;
        end
        pps_expected.push_back(p);
      end
    endfunction

    // Observed pulses rising from first_ns to last_ns against the expected
    // list. Each expected pulse takes the observed one that rose on its edge,
    // and the rest are reported as missing or extra.
    static function void pps_compare(input string name, input real first_ns, input real last_ns);
      pps_pulse_t seen[$];
      bit         taken[$];

      foreach (pps_seen[i]) begin
        if (pps_seen[i].rise_ns > first_ns - 0.1 && pps_seen[i].rise_ns < last_ns + 0.1) begin
          seen.push_back(pps_seen[i]);
          taken.push_back(1'b0);
        end
      end
      foreach (pps_expected[i]) begin
        real slack = pps_expected[i].loose ? CORE_PERIOD_NS + 0.1 : 0.1;
        int  match = -1;

        foreach (seen[j]) begin
          if (!taken[j] && seen[j].rise_ns - pps_expected[i].rise_ns < slack &&
              pps_expected[i].rise_ns - seen[j].rise_ns < slack) begin
            match = j;
            break;
          end
        end
        if (match < 0) begin
          tb_error($sformatf("%s: no pulse for the tick expected %.0f cycles after the window opened",
                             name, (pps_expected[i].rise_ns - first_ns) / CORE_PERIOD_NS));
          continue;
        end
        taken[match] = 1'b1;
        $display("%s: pulse %0d rose on its edge, code %0d (model %0d), fell %.0f cycles from the expected edge, high %.0f cycles",
                 name, i, seen[match].code, pps_expected[i].code,
                 (seen[match].fall_ns - pps_expected[i].fall_ns) / CORE_PERIOD_NS,
                 (seen[match].fall_ns - seen[match].rise_ns) / CORE_PERIOD_NS);
        if (seen[match].code > pps_expected[i].code + 1 ||
            seen[match].code < pps_expected[i].code - 1) begin
          tb_error($sformatf("%s: pulse %0d code %0d, model %0d", name, i, seen[match].code,
                             pps_expected[i].code));
        end
        if (!pps_expected[i].width_open && (seen[match].fall_ns < 0.0 ||
            seen[match].fall_ns - pps_expected[i].fall_ns > slack ||
            pps_expected[i].fall_ns - seen[match].fall_ns > slack)) begin
          tb_error($sformatf("%s: pulse %0d fell %.1f cycles off the last edge before its tick plus the width",
                             name, i, (seen[match].fall_ns - pps_expected[i].fall_ns) / CORE_PERIOD_NS));
        end
      end
      foreach (seen[j]) begin
        if (!taken[j]) begin
          tb_error($sformatf("%s: extra pulse %.0f cycles after the window opened, code %0d", name,
                             (seen[j].rise_ns - first_ns) / CORE_PERIOD_NS, seen[j].code));
        end
      end
    endfunction
  endclass

  function automatic void pps_expect_segment(input real first_ns, input real last_ns,
                                             input int epoch);
    pps_expectation::pps_expect_segment(first_ns, last_ns, epoch);
  endfunction

  function automatic void pps_compare(input string name, input real first_ns, input real last_ns);
    pps_expectation::pps_compare(name, first_ns, last_ns);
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

  // The landing edge is taken from the published time-of-day bus, so a
  // snapshot must show the bus value of its own edge.
  task automatic pps_check_bus();
    snap_t s;
    bit    found = 1'b0;

    snapshot(s);
    foreach (pps_bus[i]) begin
      if (pps_bus_ns[i] > s.t_ns - 0.1 && pps_bus_ns[i] < s.t_ns + 0.1) begin
        found = 1'b1;
        if (longint'(pps_bus[i].sec) != s.sec || int'(pps_bus[i].ns) != s.ns ||
            int'(pps_bus[i].frac) != s.frac || int'(pps_bus[i].epoch) != s.epoch) begin
          tb_error($sformatf("snapshot %0d s %0d ns epoch %0d, bus of the same edge %0d s %0d ns epoch %0d",
                             s.sec, s.ns, s.epoch, pps_bus[i].sec, pps_bus[i].ns,
                             pps_bus[i].epoch));
        end
      end
    end
    if (!found) begin
      tb_error("no bus value recorded for the edge of the snapshot");
    end
  endtask

  // Zero-size steps give the number of rising edges from the call to the
  // edge on which the new epoch is first published, and from the edge at
  // which the STEP_CTRL write takes effect (59 by section 7.2).
  task automatic pps_measure_landing();
    int    seen[3];
    int    after_write;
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
      repeat (200) @(negedge clk);
      seen[i] = int'($floor((pps_epoch_edge_ns - call_ns) / CORE_PERIOD_NS + 0.5));
      after_write = int'($floor((pps_epoch_edge_ns - pps_write_edge_ns) / CORE_PERIOD_NS + 0.5));
      $display("zero-size step: new epoch on rising edge %0d after the call, %0d after the STEP_CTRL write took effect",
               seen[i], after_write);
      if (after_write != 59) begin
        tb_error($sformatf("step published %0d edges after the STEP_CTRL write took effect, 59 specified",
                           after_write));
      end
      pps_check_bus();
    end
    check_tod(s);
    // The count from the call depends on the bus handshakes as well, so the
    // placement takes the count that two of the three steps agree on.
    pps_land_cycles = (seen[0] == seen[2]) ? seen[0] : seen[1];
    if (seen[0] != seen[1] && seen[1] != seen[2] && seen[0] != seen[2] || pps_land_cycles < 1) begin
      tb_error($sformatf("zero-size steps landed %0d, %0d and %0d edges after the call", seen[0],
                         seen[1], seen[2]));
    end
  endtask

  // time of day now, whole ns, in the epoch of the last checked snapshot
  function automatic real pps_tod_ns(input real t_ns);
    return mtsu_model_tod_at(t_ns, last_snap.epoch);
  endfunction

  // One case. A setup step puts the time of day 4 us before old_ns. The step
  // then lands when the time of day reaches old_ns, either by amount
  // (fixed) or by whole ns so that tick_ns is reached on the edges_before-th
  // edge from the landing. Every pulse from the setup step to the end is
  // checked against the rule of section 7.4, from the edge on which the step
  // really landed. The case is tried again, up to three times, when the
  // write took effect on another edge than planned.
  class pps_cases;
    static task pps_case(input string name, input real old_ns, input real tick_ns,
                         input int edges_before, input bit fixed, input longint amount);
      for (int attempt = 0; attempt < 3; attempt++) begin
        bit placed;

        pps_case_once(name, old_ns, tick_ns, edges_before, fixed, amount, placed);
        if (placed) begin
          return;
        end
      end
      tb_error($sformatf("%s: step not placed on its edge in three tries", name));
    endtask

    static task pps_case_once(input string name, input real old_ns, input real tick_ns,
                              input int edges_before, input bit fixed, input longint amount,
                              output bit placed);
      snap_t  s;
      real    rate = mtsu_model_rate_ns();
      real    now_ns;
      real    call_ns;
      real    planned_call_ns;
      real    land_ns;
      real    setup_ns;
      real    end_ns;
      real    tod_land;
      real    t_before;
      longint delta;
      longint setup;
      int     lead;
      int     epoch_old;
      int     after_write;
      bit     neg;
      longint sec;
      int     ns;

      // setup step
      check_tod(s);
      setup = longint'($floor(old_ns - 4000.0 - pps_tod_ns(last_snap.t_ns) + 0.5));
      t_before = $realtime;
      tod_step(setup < 0, (setup < 0 ? -setup : setup) / 1_000_000_000,
               int'((setup < 0 ? -setup : setup) % 1_000_000_000));
      setup_ns = pps_epoch_edge_ns;
      if (setup_ns < t_before) begin
        tb_error($sformatf("%s: setup step not seen on the time-of-day bus", name));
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
      while ($realtime < planned_call_ns - 1.5 * CORE_PERIOD_NS) begin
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

      // latency from the write, then the pulses from where the step landed
      after_write = int'($floor((pps_epoch_edge_ns - pps_write_edge_ns) / CORE_PERIOD_NS + 0.5));
      if (after_write != 59) begin
        tb_error($sformatf("%s: step published %0d edges after the STEP_CTRL write took effect, 59 specified",
                           name, after_write));
      end
      placed = pps_epoch_edge_ns - land_ns < 0.1 && land_ns - pps_epoch_edge_ns < 0.1;
      if (!placed) begin
        $display("%s: step published %.0f edges from the planned edge, tried again", name,
                 (pps_epoch_edge_ns - land_ns) / CORE_PERIOD_NS);
        if (pps_epoch_edge_ns > call_ns) begin
          land_ns = pps_epoch_edge_ns;
        end
      end
      pps_expected.delete();
      pps_expect_segment(setup_ns, land_ns - CORE_PERIOD_NS, epoch_old);
      pps_expect_segment(land_ns, end_ns, (epoch_old + 1) & 16'hffff);
      pps_compare(name, setup_ns, end_ns);
      check_tod(s);
    endtask
  endclass

  task automatic pps_case(input string name, input real old_ns, input real tick_ns,
                          input int edges_before, input bit fixed, input longint amount);
    pps_cases::pps_case(name, old_ns, tick_ns, edges_before, fixed, amount);
  endtask

  task automatic pps_case_once(input string name, input real old_ns, input real tick_ns,
                               input int edges_before, input bit fixed, input longint amount,
                               output bit placed);
    pps_cases::pps_case_once(name, old_ns, tick_ns, edges_before, fixed, amount, placed);
  endtask

  // A new period and width written before a step apply at the first tick
  // after it. That tick's width is left open, and the two after it are
  // checked with the new settings.
  task automatic pps_config_then_step(input real base);
    snap_t s;
    real   land_ns;
    real   tick_ns;
    real   old_period = pps_period_ns;
    real   old_width = pps_width_ns;
    int    first;
    longint delta;
    longint magnitude;

    check_tod(s);
    reg_write(R_REF_PERIOD, 32'd50_000);
    reg_write(R_PPS_WIDTH, 32'd300);
    delta = longint'($floor(base + 3e6 - 30e3 - pps_tod_ns(last_snap.t_ns) + 0.5));
    magnitude = delta < 0 ? -delta : delta;
    tod_step(delta < 0, magnitude / 1_000_000_000, int'(magnitude % 1_000_000_000));
    land_ns = pps_epoch_edge_ns;
    #(3.5 * 50_000.0);

    // the tick on the old period, then two on the new
    pps_expected.delete();
    pps_expect_segment(land_ns, land_ns + 40e3, last_snap.epoch);
    first = pps_expected.size();
    if (first != 1) begin
      tb_error($sformatf("config then step: %0d pulses expected before the new period", first));
    end else begin
      pps_expected[0].width_open = 1'b1;
      pps_period_ns = 50_000.0;
      pps_width_ns = 300.0;
      pps_expect_segment(pps_expected[0].rise_ns + CORE_PERIOD_NS, $realtime - 10e3,
                         last_snap.epoch);
      pps_compare("period and width written before a step", land_ns, $realtime - 10e3);
    end
    pps_period_ns = old_period;
    pps_width_ns = old_width;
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
    int    first;

    servo_bring_up();
    tt_anchor("whole run");
    pps_period_ns = 100_000.0;
    pps_width_ns = 200.0;
    pps_delay_step = 655;
    period = pps_period_ns;

    // the new period and width apply at the tick of the next second
    // A tick at the reset release may give a pulse, so only later ones count.
    check_tod(s);
    tod_step(1'b0, 0, 1_000_000_000 - s.ns - 20000);
    first = pps_seen.size();
    reg_write(R_REF_PERIOD, 32'(longint'(pps_period_ns)));
    reg_write(R_PPS_WIDTH, 32'(longint'(pps_width_ns)));
    #(3.0 * pps_period_ns);
    if (pps_seen.size() - first != 3) begin
      tb_error($sformatf("%0d pulses at the 1 s tick and the two after it, 3 expected",
                         pps_seen.size() - first));
    end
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
    pps_config_then_step(base);
    $display("PPS output checked across %0d steps, %0d pulses seen", u_tod_mon.steps_seen,
             pps_seen.size());

    // every pulse of the run, widths included, against the cycle model
    void'(tt_pps_compare("whole run", tt_release_edge + 200, longint'(core_cycles) - 1));
    void'(tt_landing_check("whole run"));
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
