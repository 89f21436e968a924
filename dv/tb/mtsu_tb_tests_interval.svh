// ============================================================================
// mtsu_tb_tests_interval.svh : marker interval writes while aligned
// ============================================================================

  import "DPI-C" function longint mtsu_model_change_interval(input int interval);
  import "DPI-C" function longint mtsu_model_next_marker_round(input longint round);

  // ==========================================================================
  // Helpers
  // ==========================================================================

  localparam int FEC_STATUS_ROUNDED = 14;

  // Margin of the write ahead of the link's first marker at the new
  // interval, on top of the port's skew. The lock checks after the write
  // must finish inside it.
  localparam real INTERVAL_LEAD_NS  = 1500.0;
  localparam real LOCK_DROP_NS      = 1200.0;

  function automatic string recovery_text(input real recovery_ns);
    return (recovery_ns < 0.0) ? "none" : $sformatf("%.2f us (%.2f intervals)",
                                                    recovery_ns / 1000.0,
                                                    recovery_ns / interval_ns());
  endfunction

  function automatic real port_skew_ns(input int port);
    return fec_mode ? mtsu_fec_skew_ns(port) : mtsu_model_skew_ns(port);
  endfunction

  // earliest wire time of the link's marker round on one port
  function automatic real marker_round_time(input int port, input longint round);
    return fec_mode ? mtsu_fec_codeword_time(port, round / 4) : mtsu_model_round_time(port, round);
  endfunction

  function automatic longint round_now_min();
    longint low = mtsu_model_round_now(0);

    for (int p = 1; p < NPORTS; p++) begin
      if (mtsu_model_round_now(p) < low) begin
        low = mtsu_model_round_now(p);
      end
    end
    return low;
  endfunction

  function automatic longint round_now_max();
    longint high = mtsu_model_round_now(0);

    for (int p = 1; p < NPORTS; p++) begin
      if (mtsu_model_round_now(p) > high) begin
        high = mtsu_model_round_now(p);
      end
    end
    return high;
  endfunction

  // Waits for the last marker round of the link to be generated on every
  // port, so the next one lies a whole interval ahead.
  task automatic wait_marker_passed();
    longint marker = mtsu_model_next_marker_round(round_now_max());

    while (round_now_min() <= marker) begin
      #100.0;
    end
  endtask

  // Waits until shortly before a marker round first crosses the PMA on any
  // port, and gives the time left to it.
  task automatic wait_before_marker(input longint round, output real lead_ns);
    real t_marker = 1e18;
    real skew = 0.0;

    for (int p = 0; p < NPORTS; p++) begin
      if (marker_round_time(p, round) < t_marker) begin
        t_marker = marker_round_time(p, round);
      end
      if (port_skew_ns(p) > skew) begin
        skew = port_skew_ns(p);
      end
    end
    lead_ns = skew + INTERVAL_LEAD_NS + real'(mtsu_model_pick(0, 1000));
    if (t_marker - lead_ns > $realtime) begin
      #(t_marker - lead_ns - $realtime);
    end
    lead_ns = t_marker - $realtime;
  endtask

  // Moves the link of every port to a new interval at its next marker
  // round and writes MARKER_INTERVAL shortly before that marker, so the
  // port's first marker after the restart is the first at the new spacing.
  task automatic link_interval_move(input int to, output real t_write, output real lead_ns);
    longint switch_round;

    wait_marker_passed();
    switch_round = mtsu_model_change_interval(to);
    wait_before_marker(switch_round, lead_ns);
    t_write = $realtime;
    reg_write(R_MARKER_INTERVAL, 32'(to));
    interval = to;
    $display("%0t MARKER_INTERVAL %0d written, link at %0d from round %0d, %.2f us after the write",
             $realtime, to, to, switch_round, lead_ns / 1000.0);
  endtask

  // After a restart, with no marker on the link yet, every port must read
  // not aligned with every marker lock dropped. RS-FEC lanes also drop their
  // lane lock, and PCS lanes keep block lock.
  task automatic expect_locks_dropped(input real t_write);
    logic [31:0] status[MAX_PORTS];
    logic [31:0] locks[MAX_PORTS];
    logic [31:0] blocks;
    real         seen_ns[MAX_PORTS];
    bit          waiting = 1'b1;

    for (int p = 0; p < NPORTS; p++) begin
      seen_ns[p] = -1.0;
    end
    while (waiting && $realtime < t_write + LOCK_DROP_NS) begin
      waiting = 1'b0;
      for (int p = 0; p < NPORTS; p++) begin
        if (seen_ns[p] >= 0.0) begin
          continue;
        end
        reg_read(port_reg(p, P_STATUS), status[p]);
        if (fec_mode) begin
          reg_read(port_reg(p, P_FEC_STATUS), locks[p]);
          if (!status[p][0] && locks[p][4:1] == 4'h0 && !locks[p][13]) begin
            seen_ns[p] = $realtime - t_write;
          end
        end else begin
          reg_read(port_reg(p, P_MARKER_LOCK), locks[p]);
          reg_read(port_reg(p, P_BLOCK_LOCK), blocks);
          if (!status[p][0] && locks[p][19:0] == '0) begin
            seen_ns[p] = $realtime - t_write;
          end
          if (blocks[19:0] !== '1) begin
            tb_error($sformatf("port %0d: BLOCK_LOCK %h after an interval change in PCS mode", p,
                               blocks));
          end
        end
        waiting |= seen_ns[p] < 0.0;
      end
    end
    for (int p = 0; p < NPORTS; p++) begin
      if (seen_ns[p] < 0.0) begin
        tb_error($sformatf("port %0d: PORT_STATUS %h and %s %h, alignment and locks not dropped within %.0f ns of the interval change",
                           p, status[p], fec_mode ? "FEC_STATUS" : "MARKER_LOCK", locks[p],
                           LOCK_DROP_NS));
      end else begin
        $display("port %0d: not aligned and locks dropped %.0f ns after the write", p,
                 seen_ns[p]);
      end
    end
  endtask

  // first valid stamp of every port on a frame that left the wire after
  // from_ns, as a delay from from_ns
  task automatic wait_valid_ports(input real from_ns, input real limit_ns,
                                  output real recovery[MAX_PORTS]);
    bit waiting = 1'b1;

    for (int p = 0; p < NPORTS; p++) begin
      scoreboards[p].watch_from_ns = from_ns;
      scoreboards[p].first_valid_after_ns = -1.0;
    end
    while (waiting && $realtime < from_ns + limit_ns + 20000.0) begin
      #500.0;
      waiting = 1'b0;
      for (int p = 0; p < NPORTS; p++) begin
        if (scoreboards[p].first_valid_after_ns < 0.0) begin
          waiting = 1'b1;
        end
      end
    end
    for (int p = 0; p < NPORTS; p++) begin
      recovery[p] = scoreboards[p].first_valid_after_ns - from_ns;
      if (scoreboards[p].first_valid_after_ns < 0.0) begin
        recovery[p] = -1.0;
        tb_error($sformatf("port %0d: no valid stamp after %.0f ns", p, from_ns));
      end
    end
  endtask

  // From the first valid stamp on every frame must arrive with a usable
  // stamp, and frames must keep arriving.
  task automatic expect_flowing(input real length_ns);
    int delivered_start[MAX_PORTS];
    int value;

    for (int p = 0; p < NPORTS; p++) begin
      if (scoreboards[p].first_valid_after_ns >= 0.0) begin
        mtsu_model_loose_close(p, scoreboards[p].first_valid_after_ns);
        scoreboards[p].strict_from_ns = scoreboards[p].first_valid_after_ns;
      end
      delivered_start[p] = scoreboards[p].delivered;
    end
    #(length_ns);
    for (int p = 0; p < NPORTS; p++) begin
      read_port(p, P_STATUS, value);
      $display("port %0d: %0d frames in %.1f us after recovery, PORT_STATUS %h", p,
               scoreboards[p].delivered - delivered_start[p], length_ns / 1000.0, value);
      if (scoreboards[p].delivered - delivered_start[p] < 20 || !value[0]) begin
        tb_error($sformatf("port %0d: %0d frames delivered and ALIGNED %b after realignment", p,
                           scoreboards[p].delivered - delivered_start[p], value[0]));
      end
    end
  endtask

  task automatic expect_rounded(input int port, input bit expected, input string where);
    logic [31:0] data;

    reg_read(port_reg(port, P_FEC_STATUS), data);
    if (data[FEC_STATUS_ROUNDED] !== expected) begin
      tb_error($sformatf("port %0d: FEC_STATUS.INTERVAL_ROUNDED %b %s, expected %b", port,
                         data[FEC_STATUS_ROUNDED], where, expected));
    end
  endtask

  // ==========================================================================
  // Interval change with the link
  // ==========================================================================

  // The link and MARKER_INTERVAL move together to half the interval and
  // then to twice the starting one, on every port at once.
  task automatic test_interval_change();
    int  moves[2];
    real t_write;
    real lead;
    real recovery[MAX_PORTS];
    int  faults[MAX_PORTS];
    int  value;

    moves[0] = interval / 2;
    moves[1] = interval * 2;
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);
    settle();
    for (int p = 0; p < NPORTS; p++) begin
      scoreboards[p].strict_from_ns = $realtime;
    end
    #5000.0;
    for (int p = 0; p < NPORTS; p++) begin
      if (scoreboards[p].n_valid == 0) begin
        tb_error($sformatf("port %0d: no valid stamp before the first interval change", p));
      end
    end

    foreach (moves[m]) begin
      int from = interval;

      for (int p = 0; p < NPORTS; p++) begin
        scoreboards[p].strict_from_ns = 1e18;
        read_port(p, P_FAULT_CNT, faults[p]);
      end
      link_interval_move(moves[m], t_write, lead);
      for (int p = 0; p < NPORTS; p++) begin
        loose_around(p, t_write, t_write + 3.0 * interval_ns() + lead);
      end
      expect_locks_dropped(t_write);
      wait_valid_ports(t_write, 4.0 * interval_ns(), recovery);
      for (int p = 0; p < NPORTS; p++) begin
        read_port(p, P_FAULT_CNT, value);
        $display("interval %0d to %0d: port %0d valid stamps %s after the write (limit %.2f us), link marker %.2f us after the write, %0d port faults",
                 from, moves[m], p, recovery_text(recovery[p]), 2.0 * interval_ns() / 1000.0,
                 lead / 1000.0, value - faults[p]);
        if (recovery[p] > 2.0 * interval_ns()) begin
          tb_error($sformatf("port %0d: valid stamps did not resume within two marker intervals of the change from %0d to %0d",
                             p, from, moves[m]));
        end
      end
      expect_flowing(2.0 * interval_ns());
      for (int p = 0; p < NPORTS; p++) begin
        if (fec_mode) begin
          bring_up_steps::check_fec_status(p);
          expect_rounded(p, 1'b0, "at an interval that is a multiple of 4");
        end
      end
    end
    drain(60000.0);
    for (int p = 0; p < NPORTS; p++) begin
      if (scoreboards[p].invalid_clean != 0) begin
        tb_error($sformatf("port %0d: %0d invalid stamps on frames outside the change windows", p,
                           scoreboards[p].invalid_clean));
      end
    end
  endtask

  // ==========================================================================
  // Rounding in RS-FEC mode
  // ==========================================================================

  // A write that leaves the port's interval as it is must not disturb the
  // traffic: no frame with err, no invalid stamp, no fault.
  task automatic interval_write_quiet(input int value, input bit rounded);
    int  faults_before;
    int  faults_after;
    int  err_before = scoreboards[0].err_frames;
    int  invalid_before = scoreboards[0].n_invalid;
    int  valid_before = scoreboards[0].n_valid;
    int  delivered_before = scoreboards[0].delivered;
    logic [31:0] data;

    read_port(0, P_FAULT_CNT, faults_before);
    reg_write(R_MARKER_INTERVAL, 32'(value));
    expect_rounded(0, rounded, $sformatf("after MARKER_INTERVAL %0d", value));
    #(1.5 * interval_ns());
    read_port(0, P_FAULT_CNT, faults_after);
    fec_status(0, data);
    $display("MARKER_INTERVAL %0d (port interval unchanged): %0d frames, %0d valid, %0d invalid, %0d with err, %0d port faults, FEC_STATUS %h",
             value, scoreboards[0].delivered - delivered_before,
             scoreboards[0].n_valid - valid_before, scoreboards[0].n_invalid - invalid_before,
             scoreboards[0].err_frames - err_before, faults_after - faults_before, data);
    if (scoreboards[0].err_frames != err_before || scoreboards[0].n_invalid != invalid_before ||
        faults_after != faults_before || !data[13] || scoreboards[0].n_valid == valid_before) begin
      tb_error($sformatf("MARKER_INTERVAL %0d left the port's interval unchanged but disturbed the traffic",
                         value));
    end
  endtask

  // A write whose rounded value differs from the link's interval: the port
  // restarts and must stay unaligned with no valid stamp.
  task automatic interval_write_mismatch(input int value, input real length_ns);
    real         t_write;
    real         t_end;
    int          delivered_before;
    int          polls = 0;
    int          aligned_seen = 0;
    int          faults_before;
    int          faults_after;
    real         lead;
    logic [31:0] status;
    logic [31:0] data;

    read_port(0, P_FAULT_CNT, faults_before);
    wait_marker_passed();
    wait_before_marker(mtsu_model_next_marker_round(round_now_max()), lead);
    scoreboards[0].strict_from_ns = 1e18;
    t_write = $realtime;
    loose_around(0, t_write, t_write + 1e9);
    scoreboards[0].watch_from_ns = t_write;
    scoreboards[0].first_valid_after_ns = -1.0;
    reg_write(R_MARKER_INTERVAL, 32'(value));
    expect_locks_dropped(t_write);
    expect_rounded(0, (value % 4) != 0, $sformatf("after MARKER_INTERVAL %0d", value));
    delivered_before = scoreboards[0].delivered;
    t_end = t_write + length_ns;
    while ($realtime < t_end) begin
      reg_read(port_reg(0, P_STATUS), status);
      fec_status(0, data);
      polls++;
      if (status[0] || data[13]) begin
        aligned_seen++;
      end
      #1000.0;
    end
    read_port(0, P_FAULT_CNT, faults_after);
    $display("MARKER_INTERVAL %0d (port %0d, link %0d): aligned in %0d of %0d reads over %.1f us, %0d frames delivered after the write, %0d port faults",
             value, value / 4 * 4, interval, aligned_seen, polls, length_ns / 1000.0,
             scoreboards[0].delivered - delivered_before, faults_after - faults_before);
    if (aligned_seen != 0) begin
      tb_error($sformatf("port aligned at MARKER_INTERVAL %0d with the link at %0d", value,
                         interval));
    end
    if (scoreboards[0].first_valid_after_ns >= 0.0) begin
      tb_error($sformatf("valid stamp on a frame from %.1f ns at MARKER_INTERVAL %0d with the link at %0d",
                         scoreboards[0].first_valid_after_ns, value, interval));
    end
  endtask

  // A write back to the link's interval after a mismatch, placed shortly
  // before a marker of the link: realignment and valid stamps within two
  // intervals.
  task automatic interval_write_realign(input int value, input bit rounded);
    real t_write;
    real lead;
    real recovery[MAX_PORTS];

    wait_marker_passed();
    wait_before_marker(mtsu_model_next_marker_round(round_now_max()), lead);
    t_write = $realtime;
    reg_write(R_MARKER_INTERVAL, 32'(value));
    expect_rounded(0, rounded, $sformatf("after MARKER_INTERVAL %0d", value));
    wait_valid_ports(t_write, 4.0 * interval_ns(), recovery);
    $display("MARKER_INTERVAL %0d (port %0d, link %0d): valid stamps %s after the write (limit %.2f us), link marker %.2f us after the write",
             value, value / 4 * 4, interval, recovery_text(recovery[0]),
             2.0 * interval_ns() / 1000.0, lead / 1000.0);
    if (recovery[0] > 2.0 * interval_ns()) begin
      tb_error($sformatf("valid stamps did not resume within two marker intervals of MARKER_INTERVAL %0d",
                         value));
    end
    if (recovery[0] >= 0.0) begin
      expect_flowing(1.5 * interval_ns());
      bring_up_steps::check_fec_status(0);
      expect_rounded(0, rounded, $sformatf("after realignment at MARKER_INTERVAL %0d", value));
    end
  endtask

  // The link stays at the starting interval (1024) throughout.
  task automatic test_fec_interval_round();
    int base;

    set_ready(READY_RANDOM);
    bring_up();
    base = interval;
    traffic_all(1, 64, 512, 1, 3);
    settle();
    scoreboards[0].strict_from_ns = $realtime;
    #5000.0;
    expect_rounded(0, 1'b0, "after bring-up");

    interval_write_quiet(base + 2, 1'b1);
    interval_write_quiet(base + 3, 1'b1);
    interval_write_mismatch(base + 6, 4.0 * interval_ns());
    interval_write_realign(base, 1'b0);
    interval_write_quiet(base + 2, 1'b1);
    interval_write_quiet(base + 3, 1'b1);
    interval_write_mismatch(base + 6, 3.0 * interval_ns());
    interval_write_realign(base + 2, 1'b1);
    drain(60000.0);
    if (scoreboards[0].invalid_clean != 0) begin
      tb_error($sformatf("port 0: %0d invalid stamps on frames outside the restart windows",
                         scoreboards[0].invalid_clean));
    end
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_interval_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "interval_change":     begin
        fec_mode = 1'b0;
        test_interval_change();
      end
      "fec_interval_change": begin
        fec_mode = 1'b1;
        test_interval_change();
      end
      "fec_interval_round":  begin
        fec_mode = 1'b1;
        test_fec_interval_round();
      end
      default: found = 1'b0;
    endcase
  endtask
