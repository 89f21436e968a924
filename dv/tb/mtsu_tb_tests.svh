// ============================================================================
// mtsu_tb_tests.svh : top-level test bodies
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  import "DPI-C" function void mtsu_model_set_clock_noise(input real jitter_ps,
                                                          input real wander_ppm,
                                                          input real wander_us);

  task automatic wait_delivered(input int frames, input real timeout_ns);
    real t0 = $realtime;

    forever begin
      int low = frames;
      for (int p = 0; p < NPORTS; p++) begin
        if (scoreboards[p].delivered < low) begin
          low = scoreboards[p].delivered;
        end
      end
      if (low >= frames) begin
        break;
      end
      if ($realtime - t0 > timeout_ns) begin
        tb_error($sformatf("only %0d of %0d frames delivered in %.0f ns", low, frames,
                           timeout_ns));
        break;
      end
      #1000.0;
    end
  endtask

  task automatic set_ready(input int mode);
    for (int p = 0; p < NPORTS; p++) begin
      ready_mode[p] = mode;
    end
  endtask

  function automatic real interval_ns();
    return 12.8 * real'(interval);
  endfunction

  // frames near a fault on port 0 may be lost, cut or stamped invalid
  function automatic void loose_around(input int port, input real from_ns, input real to_ns);
    mtsu_model_loose_window(port, from_ns - mtsu_model_skew_ns(port) - 1000.0, to_ns);
  endfunction

  task automatic wait_valid_after(input int port, input real from_ns, input real limit_ns,
                                  output real recovery_ns);
    scoreboards[port].watch_from_ns = from_ns;
    scoreboards[port].first_valid_after_ns = -1.0;
    while (scoreboards[port].first_valid_after_ns < 0.0 && $realtime < from_ns + limit_ns +
           20000.0) begin
      #500.0;
    end
    if (scoreboards[port].first_valid_after_ns < 0.0) begin
      recovery_ns = -1.0;
      tb_error($sformatf("port %0d: no valid stamp after %.0f ns", port, from_ns));
    end else begin
      recovery_ns = scoreboards[port].first_valid_after_ns - from_ns;
    end
  endtask

  // Waits for a port to read not aligned at or after from_ns and then
  // aligned again.
  task automatic wait_realigned(input int port, input real from_ns, input real timeout_ns,
                                output real aligned_ns);
    logic [31:0] data;
    bit          lost = 1'b0;

    aligned_ns = -1.0;
    forever begin
      reg_read(port_reg(port, P_STATUS), data);
      if (!data[0]) begin
        lost = 1'b1;
      end else if (lost) begin
        aligned_ns = $realtime;
        break;
      end
      if ($realtime - from_ns > timeout_ns) begin
        tb_error($sformatf("port %0d did not %s within %.0f ns", port,
                           lost ? "realign" : "leave alignment", timeout_ns));
        break;
      end
      #200.0;
    end
  endtask

  task automatic sum_mismatch(input int port, output int total);
    int value;

    total = 0;
    for (int i = 0; i < LANES * SLOTS; i++) begin
      read_port(port, P_MISMATCH_0 + 16'(4 * i), value);
      total += value;
    end
  endtask

  task automatic accuracy_figures(input int target);
    int measured = 0;
    int in_bound = 0;
    real worst = 0.0;
    real t0 = $realtime;

    while (measured < target && $realtime - t0 < 2_000_000.0) begin
      #5000.0;
      measured = 0;
      for (int p = 0; p < NPORTS; p++) begin
        measured += scoreboards[p].measured;
      end
    end
    drain(50000.0);
    measured = 0;
    for (int p = 0; p < NPORTS; p++) begin
      measured += scoreboards[p].measured;
      in_bound += scoreboards[p].within_400;
      if (scoreboards[p].worst_valid_ns > worst) begin
        worst = scoreboards[p].worst_valid_ns;
      end
    end
    $display("stamp accuracy: %0d stamps, %.3f %% within 400 ps, worst valid %.3f ns",
             measured, (measured != 0) ? 100.0 * in_bound / measured : 0.0, worst);
    if (measured < target) begin
      tb_error($sformatf("only %0d stamps measured", measured));
    end else if (real'(in_bound) < 0.999 * real'(measured)) begin
      tb_error("fewer than 99.9 % of stamps within 400 ps");
    end
  endtask

  // ==========================================================================
  // End to end
  // ==========================================================================

  task automatic test_smoke();
    check_start = 1'b1;
    bring_up();
    traffic_all(1, 64, 256, 1, 4);
    wait_delivered(300, 80000.0);
    drain(50000.0);
  endtask

  task automatic test_end_to_end();
    int sizes[$] = '{64, 65, 71, 72, 73, 95, 96, 97, 127, 128, 129, 255, 256, 257, 1517, 1518};

    set_ready(READY_RANDOM);
    bring_up();
    for (int p = 0; p < NPORTS; p++) begin
      foreach (sizes[i]) begin
        mtsu_model_directed(p, sizes[i], 0, 0);
      end
    end
    traffic_all(1, 64, 1518, 0, 3);
    #60000.0;
    for (int p = 0; p < NPORTS; p++) begin
      foreach (sizes[i]) begin
        mtsu_model_directed(p, sizes[i], (i % 2), 0);
      end
    end
    #20000.0;
    drain(60000.0);
  endtask

  // ==========================================================================
  // Targets
  // ==========================================================================

  task automatic test_stamp_accuracy();
    int  target = 10000;
    real jitter_ps = 3.0;
    real wander_ppm = 50.0;
    real wander_us = 100.0;

    void'($value$plusargs("STAMPS=%d", target));
    void'($value$plusargs("JITTER=%f", jitter_ps));
    void'($value$plusargs("WANDER=%f", wander_ppm));
    void'($value$plusargs("WANDER_US=%f", wander_us));
    mtsu_model_set_clock_noise(jitter_ps, wander_ppm, wander_us);
    $display("lane clocks: %.1f ps rms edge jitter, %.1f ppm wander toward zero over %.0f us",
             jitter_ps, wander_ppm, wander_us);
    set_ready(READY_ALWAYS);
    bring_up();
    traffic_all(1, 64, 256, 1, 3);
    settle();
    accuracy_figures(target);
  endtask

  task automatic test_throughput();
    real t0;
    int  start_count[MAX_PORTS];

    set_ready(READY_ONE_IN_FOUR);
    bring_up();
    traffic_all(1, 64, 64, 0, 0);
    #5000.0;
    t0 = $realtime;
    for (int p = 0; p < NPORTS; p++) begin
      start_count[p] = scoreboards[p].delivered;
    end
    #40000.0;
    for (int p = 0; p < NPORTS; p++) begin
      real mpps = real'(scoreboards[p].delivered - start_count[p]) / (($realtime - t0) * 1e-3);
      $display("throughput: port %0d delivered %.1f Mpps of 64-byte frames with ready low one cycle in four",
               p, mpps);
    end
    drain(50000.0);
  endtask

  task automatic test_lane_fault_recovery();
    real t_loss;
    real t_end;
    real recovery;
    int  lane = 1;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);
    settle();
    #10000.0;
    gray_allowed[0][lane] = 1'b1;
    t_loss = mtsu_model_lane_time(0, lane);
    mtsu_model_lane_loss(0, lane, 1000);
    t_end = t_loss + real'((1000 * 330 + 63) / 64) * mtsu_model_lane_period(0);
    $display("%0t lane %0d of port 0 down from %.1f ns to %.1f ns", $realtime, lane, t_loss, t_end);
    #(t_end - $realtime);
    wait_valid_after(0, t_end, 4.0 * interval_ns(), recovery);
    $display("lane fault recovery: valid stamps resumed %.2f us after the lane returned (limit %.2f us)",
             recovery / 1000.0, 2.0 * interval_ns() / 1000.0);
    if (recovery > 2.0 * interval_ns()) begin
      tb_error("valid stamps did not resume within two marker intervals");
    end
    #(3.0 * interval_ns());
    drain(50000.0);
  endtask

  task automatic test_deskew_limit();
    int extra = 0;
    int value;

    void'($value$plusargs("EXTRA=%d", extra));
    exact_skew = DESKEW;
    set_ready(READY_RANDOM);
    bring_up();
    for (int p = 0; p < NPORTS; p++) begin
      $display("port %0d: skew %.3f ns, deskew depth %.3f ns", p, mtsu_model_skew_ns(p),
               12.8 * DESKEW);
    end
    traffic_all(1, 64, 512, 1, 3);
    #20000.0;
    read_port(0, P_FAULT_CNT, value);
    if (value != 0) begin
      tb_error($sformatf("%0d port faults at a skew of exactly the deskew depth", value));
    end
    // retrain with the skew beyond the limit, then back at the limit
    if (extra > 0) begin
      int  aligned;
      real t_return;
      real t_aligned;
      real recovery;
      int  faults_return;
      int  faults_aligned;
      int  valid_aligned;

      mtsu_model_lane_loss(0, 1, 200);
      mtsu_model_set_skew(0, 5, (DESKEW + extra) * 66);
      loose_around(0, $realtime, $realtime + 1e9);
      $display("port 0: lane 1 retrained with skew %.3f ns", mtsu_model_skew_ns(0));
      #(6.0 * interval_ns());
      read_port(0, P_FAULT_CNT, value);
      read_port(0, P_STATUS, aligned);
      $display("port faults at depth + %0d blocks: %0d, aligned %0d", extra, value, aligned & 1);
      if (value == 0) begin
        tb_error("no port fault at a skew beyond the deskew depth plus three blocks");
      end

      // The lane returns within range, so the port must leave its fault,
      // realign and stamp valid again within two marker intervals.
      t_return = mtsu_model_lane_time(0, 1) +
                 real'((200 * 66 * SLOTS + SER_W - 1) / SER_W) * mtsu_model_lane_period(0);
      scoreboards[0].watch_from_ns = t_return;
      scoreboards[0].first_valid_after_ns = -1.0;
      mtsu_model_lane_loss(0, 1, 200);
      mtsu_model_set_skew(0, 5, DESKEW * 66);
      read_port(0, P_FAULT_CNT, faults_return);
      wait_realigned(0, $realtime, 20.0 * interval_ns(), t_aligned);
      read_port(0, P_FAULT_CNT, faults_aligned);
      while (scoreboards[0].first_valid_after_ns < 0.0 &&
             $realtime < t_return + 4.0 * interval_ns() + 20000.0) begin
        #500.0;
      end
      recovery = scoreboards[0].first_valid_after_ns - t_return;
      if (scoreboards[0].first_valid_after_ns < 0.0) begin
        recovery = -1.0;
        tb_error("port 0: no valid stamp after the skew returned within range");
      end
      $display("realignment at the limit: port 0 aligned %.2f us and valid stamps %.2f us after lane 1 returned (limit %.2f us), next marker of PCS lane 5 %.2f us after the return, %0d port faults in between",
               (t_aligned - t_return) / 1000.0, recovery / 1000.0, 2.0 * interval_ns() / 1000.0,
               (mtsu_model_next_marker_time(0, 5, t_return) - t_return) / 1000.0,
               faults_aligned - faults_return);
      if (recovery > 2.0 * interval_ns()) begin
        tb_error("valid stamps did not resume within two marker intervals after the skew returned within range");
      end

      // From the first valid stamp on, every stamp is usable and no frame
      // may be lost, and the port stays aligned without a further fault.
      if (recovery >= 0.0) begin
        mtsu_model_loose_close(0, scoreboards[0].first_valid_after_ns);
        scoreboards[0].strict_from_ns = scoreboards[0].first_valid_after_ns;
      end
      valid_aligned = scoreboards[0].n_valid;
      #(4.0 * interval_ns());
      read_port(0, P_FAULT_CNT, value);
      read_port(0, P_STATUS, aligned);
      $display("after realignment: %0d further port faults, aligned %0d, %0d valid stamps",
               value - faults_aligned, aligned & 1, scoreboards[0].n_valid - valid_aligned);
      if (value != faults_aligned || (aligned & 1) == 0) begin
        tb_error("port did not stay aligned after the skew returned within range");
      end
      if (scoreboards[0].n_valid == valid_aligned) begin
        tb_error("no valid stamp in four marker intervals after realignment");
      end
    end
    drain(50000.0);
  endtask

  // A whole-block slip keeps block lock, so the PCS sees it only at the
  // slipped lane's next marker position, where it must fault the port.
  task automatic test_block_slip();
    real t_slip;
    real t_marker;
    real recovery;
    int  faults;

    exact_skew = DESKEW / 2;
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);
    settle();
    #20000.0;

    // slip PCS lane 5 (physical lane 1) by 5 blocks
    t_slip = mtsu_model_lane_time(0, 1);
    t_marker = mtsu_model_next_marker_time(0, 5, t_slip);
    mtsu_model_set_skew(0, 5, (DESKEW / 2 + 5) * 66);
    loose_around(0, t_slip, t_slip + 1e9);
    $display("%0t PCS lane 5 of port 0 slipped at %.1f ns, next marker position %.1f ns",
             $realtime, t_slip, t_marker);

    // fault, realignment and valid stamps again
    #(t_marker + 2000.0 - $realtime);
    read_port(0, P_FAULT_CNT, faults);
    $display("port faults after the slip: %0d", faults);
    if (faults == 0) begin
      tb_error("no port fault at the slipped lane's marker position");
    end
    wait_aligned(0, 4.0 * interval_ns());
    wait_valid_after(0, $realtime, 4.0 * interval_ns(), recovery);
    mtsu_model_loose_close(0, scoreboards[0].first_valid_after_ns);
    scoreboards[0].strict_from_ns = scoreboards[0].first_valid_after_ns;
    $display("port 0 realigned, valid stamps from %.1f ns (%.2f us after the marker position), %0d frames altered, %0d failed their FCS check",
             scoreboards[0].first_valid_after_ns,
             (scoreboards[0].first_valid_after_ns - t_marker) / 1000.0,
             scoreboards[0].altered, scoreboards[0].fcs_frames);
    #(3.0 * interval_ns());
    drain(50000.0);
  endtask

  task automatic test_frames_65();
    set_ready(READY_ONE_IN_FOUR);
    for (int p = 0; p < NPORTS; p++) begin
      scoreboards[p].allow_drop = 1'b1;
    end
    bring_up();
    traffic_all(1, 65, 65, 0, 1);
    #40000.0;
    drain(50000.0);
    for (int p = 0; p < NPORTS; p++) begin
      $display("65-byte frames: port %0d delivered %0d, dropped %0d", p,
               scoreboards[p].delivered, scoreboards[p].dropped);
    end
  endtask

  // ==========================================================================
  // Pairing, drops and errors
  // ==========================================================================

  task automatic test_start_then_error();
    int value;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 300, 1, 3);
    settle();
    for (int i = 0; i < 20; i++) begin
      mtsu_model_directed(0, 64, 0, DIR_ERR_AFTER_START);
      mtsu_model_directed(0, 80, 1, 0);
      mtsu_model_directed(0, 64, 0, DIR_TERM_EMPTY);
      mtsu_model_directed(0, 120, 0, DIR_ERR_MID);
      mtsu_model_directed(0, 64, 1, 0);
      #2000.0;
    end
    drain(50000.0);
    read_port(0, P_CANCEL_CNT, value);
    $display("port 0: %0d cancels counted, %0d expected", value, scoreboards[0].cancelled);
    if (value != scoreboards[0].cancelled) begin
      tb_error("cancel counter does not match the cancelled frames");
    end
  endtask

  // Data bit errors keep their sync headers, so the PCS sees nothing and only
  // the FCS check marks the frames they reach. The descrambler turns each
  // line bit error into three payload bit errors.
  task automatic test_fcs_bit_errors();
    int rounds = 8;
    int sizes[2][2] = '{'{64, 64}, '{128, 1518}};

    set_ready(READY_ONE_IN_FOUR);
    bring_up();
    foreach (sizes[phase]) begin
      traffic_all(1, sizes[phase][0], sizes[phase][1], 0, 0);
      #3000.0;
      for (int r = 0; r < rounds; r++) begin
        for (int p = 0; p < NPORTS; p++) begin
          mtsu_model_data_bit_error(p, (r + p) % LANES, 2);
        end
        #4000.0;
      end
    end
    drain(50000.0);
    for (int p = 0; p < NPORTS; p++) begin
      $display("port %0d: %0d frames altered by bit errors, %0d failed their FCS check, %0d lost, %0d delivered",
               p, scoreboards[p].altered, scoreboards[p].fcs_frames,
               scoreboards[p].loose_missing, scoreboards[p].delivered);
      if (scoreboards[p].fcs_frames == 0) begin
        tb_error($sformatf("port %0d: no frame failed its FCS check", p));
      end
    end
  endtask

  task automatic test_fault_after_start();
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 300, 1, 3);
    settle();
    for (int i = 0; i < 3; i++) begin
      mtsu_model_directed(0, 200, 1, DIR_LOSS_AFTER_START);
      #(4.0 * interval_ns() + 5000.0);
      wait_aligned(0, 20.0 * interval_ns());
    end
    #(3.0 * interval_ns());
    drain(50000.0);
  endtask

  task automatic test_buffer_full();
    int short_frames = 0;

    void'($value$plusargs("SMALL=%d", short_frames));
    scoreboards[0].allow_drop = 1'b1;
    set_ready(READY_ALWAYS);
    bring_up();
    if (short_frames != 0) begin
      traffic_all(1, 64, 64, 1, 2);
    end else begin
      traffic_all(1, 1000, 1518, 1, 2);
    end
    #5000.0;
    ready_mode[0] = READY_HOLD_LOW;
    #20000.0;
    ready_mode[0] = READY_ALWAYS;
    #10000.0;
    drain(50000.0);
    $display("port 0: %0d frames dropped while TREADY was held low", scoreboards[0].dropped);
    if (scoreboards[0].dropped == 0) begin
      tb_error("no frame dropped with TREADY held low for 20 us");
    end
  endtask

  task automatic test_max_len();
    set_ready(READY_RANDOM);
    bring_up();
    for (int p = 0; p < NPORTS; p++) begin
      reg_write(port_reg(p, P_MAX_LEN), 32'd200);
      mtsu_model_set_max_len(p, 200);
    end
    #1000.0;
    traffic_all(1, 64, 400, 1, 3);
    #30000.0;
    drain(50000.0);
    if (scoreboards[0].trunc_frames == 0) begin
      tb_error("no frame truncated");
    end
  endtask

  // A frame buffer word is read once, so PERR_CNT equals the altered beats
  // delivered. The deskew count is the number of bank entries written and
  // not yet read at the flip, which depends on the reader's timing, so it is
  // bounded by the lead of each PCS lane of the bank at the PMA. The margins
  // cover the front end spread below and the reader's hold and read cycles
  // above.
  localparam int PERR_BELOW = 3;
  localparam int PERR_ABOVE = 5;

  task automatic test_parity(input bit frame_ram);
    int value;
    int settled = 0;
    int low = 0;
    int high = 0;

    if (!`MTSU_HOOKS_CONNECTED) begin
      $fatal(1, "TEST FAILED: RAM hooks are not connected, so parity errors cannot be injected");
    end
    void'($value$plusargs("SETTLED=%d", settled));
    scoreboards[0].allow_err = 1'b1;
    scoreboards[0].read_parity = frame_ram;
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);

    // After settling every stamp is usable, so each one must pick its frame
    // on its own, and a frame that the flips alter pairs only where its stamp
    // fits.
    if (settled != 0) begin
      settle();
      scoreboards[0].strict_from_ns = $realtime;
      scoreboards[0].pair_by_stamp = 1'b1;
    end
    #10000.0;
    loose_around(0, $realtime, $realtime + 3.0 * interval_ns() + 5000.0);
    if (frame_ram) begin
      ready_mode[0] = READY_HOLD_LOW;
      #2000.0;
      for (int a = 0; a < `MTSU_FRAME_RAM_DEPTH; a++) begin
        `MTSU_FLIP_FRAME(a, 3)
      end
      ready_mode[0] = READY_RANDOM;
    end else begin
      for (int k = 0; k < PCS_LANES; k++) begin
        if (mtsu_model_lane_phys(0, k) == 1) begin
          real lead = mtsu_model_lane_lead(0, k);

          low += ($floor(lead) > PERR_BELOW) ? int'($floor(lead)) - PERR_BELOW : 0;
          high += int'($ceil(lead)) + PERR_ABOVE;
        end
      end
      for (int a = 0; a < `MTSU_DESKEW_RAM_DEPTH; a++) begin
        `MTSU_FLIP_DESKEW(1, a, 9)
      end
    end
    #(4.0 * interval_ns());
    drain(50000.0);
    read_port(0, P_PERR_CNT, value);
    if (frame_ram) begin
      $display("port 0: %0d parity errors counted, %0d beats read with a flipped bit, %0d frames with err",
               value, scoreboards[0].read_beats, scoreboards[0].err_frames);
      if (value != scoreboards[0].read_beats || value == 0) begin
        tb_error($sformatf("PERR_CNT %0d, %0d beats delivered with a flipped bit",
                           value, scoreboards[0].read_beats));
      end
    end else begin
      $display("port 0: %0d parity errors counted, %0d to %0d entries of lane 1 unread at the flip, %0d frames with err",
               value, low, high, scoreboards[0].err_frames);
      if (value < low || value > high) begin
        tb_error($sformatf("PERR_CNT %0d, %0d to %0d entries of lane 1 unread at the flip",
                           value, low, high));
      end
    end
    if (scoreboards[0].err_frames == 0) begin
      tb_error("no frame poisoned");
    end
    if (settled != 0) begin
      $display("port 0: %0d frames paired by their stamps alone", scoreboards[0].stamp_paired);
      if (scoreboards[0].stamp_paired == 0) begin
        tb_error("no frame paired by its stamp");
      end
    end
    if (frame_ram && settled != 0 && scoreboards[0].read_altered_stamped == 0) begin
      tb_error("no frame altered by frame buffer parity was delivered with a usable stamp");
    end
  endtask

  // ==========================================================================
  // Lane faults
  // ==========================================================================

  task automatic test_lane_reset(input bit earliest, input bit read_at_release);
    int  lane;
    real t0;
    real recovery;

    set_ready(READY_RANDOM);
    bring_up();
    lane = earliest ? mtsu_model_earliest_phys(0) : 2;
    traffic_all(1, 64, 512, 1, 3);
    settle();
    #5000.0;
    gray_allowed[0][lane] = 1'b1;
    t0 = $realtime;
    loose_around(0, t0, t0 + 4.0 * interval_ns() + 10000.0);
    lane_rst_n[0][lane] = 1'b0;
    #200.0;
    @(negedge lane_clk[0][lane]);
    lane_rst_n[0][lane] = 1'b1;
    if (read_at_release) begin
      logic [31:0] data;
      reg_read(R_ID, data);
      if (data != 32'h4D545355) begin
        tb_error($sformatf("ID read at the end of a lane reset returned %h", data));
      end
    end
    $display("%0t lane %0d of port 0 reset", $realtime, lane);
    wait_aligned(0, 20.0 * interval_ns());
    wait_valid_after(0, $realtime, 4.0 * interval_ns(), recovery);
    $display("valid stamps resumed %.2f us after realignment", recovery / 1000.0);
    #(2.0 * interval_ns());
    drain(50000.0);
  endtask

  task automatic test_marker_parity();
    longint round;
    real    t_marker;
    int     lane;

    if (!`MTSU_HOOKS_CONNECTED) begin
      $fatal(1, "TEST FAILED: RAM hooks are not connected, so parity errors cannot be injected");
    end
    scoreboards[0].allow_err = 1'b1;
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);
    settle();
    lane = mtsu_model_earliest_phys(0);
    round = (mtsu_model_round_now(0) / longint'(interval) + 1) * longint'(interval);
    t_marker = mtsu_model_round_time(0, round);

    // The flip waits until the earliest lane's marker is in its ring.
    #(t_marker + 400.0 - $realtime);
    loose_around(0, t_marker, t_marker + 3.0 * interval_ns());
    for (int a = 0; a < `MTSU_DESKEW_RAM_DEPTH; a++) begin
      case (lane)
        0: `MTSU_FLIP_DESKEW(0, a, 9)
        1: `MTSU_FLIP_DESKEW(1, a, 9)
        2: `MTSU_FLIP_DESKEW(2, a, 9)
        default: `MTSU_FLIP_DESKEW(3, a, 9)
      endcase
    end
    #(3.0 * interval_ns());
    drain(50000.0);
  endtask

  task automatic test_marker_bit_error();
    int count_start;
    int count_end;
    int faults;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);
    #(2.0 * interval_ns());
    sum_mismatch(0, count_start);
    mtsu_model_marker_error(0, 3, 10);
    #(2.0 * interval_ns());
    sum_mismatch(0, count_end);
    read_port(0, P_FAULT_CNT, faults);
    $display("port 0: marker mismatches %0d before, %0d after one marker bit error, %0d faults",
             count_start, count_end, faults);
    if (count_end - count_start != 1 || faults != 0) begin
      tb_error("one marker bit error must count one mismatch and no port fault");
    end
    drain(50000.0);
  endtask

  task automatic test_lane_clock_stop();
    int  lane = 2;
    real t0;
    real recovery;
    real stop_ns = 100000.0;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);
    settle();
    #5000.0;
    gray_allowed[0][lane] = 1'b1;
    t0 = $realtime;
    loose_around(0, t0, t0 + stop_ns + 4.0 * interval_ns() + 10000.0);
    lane_stop[0][lane] = 1'b1;
    #(stop_ns);
    lane_stop[0][lane] = 1'b0;
    $display("%0t lane %0d clock of port 0 resumed", $realtime, lane);
    wait_aligned(0, 20.0 * interval_ns());
    wait_valid_after(0, $realtime, 4.0 * interval_ns(), recovery);
    $display("valid stamps resumed %.2f us after realignment", recovery / 1000.0);
    #(2.0 * interval_ns());
    drain(50000.0);
  endtask

  // ==========================================================================
  // Time
  // ==========================================================================

  task automatic test_time_step();
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 256, 0, 2);
    settle();
    tod_step(1'b0, 100, 12345);
    #3000.0;
    tod_step(1'b1, 7, 500);
    #3000.0;
    tod_step(1'b0, 1, 999_999_999);
    #3000.0;
    tod_step(1'b1, 0, 1);
    #3000.0;
    drain(50000.0);
  endtask

  task automatic test_seconds_rollover();
    snap_t s;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 256, 0, 2);
    settle();
    check_tod(s);
    tod_step(1'b0, 41, 1_000_000_000 - s.ns - 4000);
    #8000.0;
    check_tod(s);
    $display("time of day after the rollover: %0d s %0d ns", s.sec, s.ns);
    if (s.ns > 10000) begin
      tb_error("the time of day did not roll over");
    end
    drain(50000.0);
  endtask

  task automatic test_start_after_marker();
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 256, 1, 3);
    settle();
    for (int i = 0; i < 8; i++) begin
      mtsu_model_directed(0, 64 + i, 1, DIR_LAST_LANE | DIR_AFTER_MARKER);
    end
    #(9.0 * interval_ns());
    drain(50000.0);
  endtask

  task automatic test_latency_change();
    int values[$] = '{50 * 65536, -20 * 65536, -30 * 65536 + 12345, 7 * 65536};
    int cycles;

    set_ready(READY_ONE_IN_FOUR);
    bring_up();
    traffic_all(1, 64, 64, 0, 0);
    settle();
    foreach (values[i]) begin
      set_port_offset(0, (i % 2) == 1, values[i], cycles);
      $display("port 0 %s %0d applied after at most %0d cycles",
               ((i % 2) == 1) ? "asymmetry" : "latency", values[i], cycles);
      if (cycles > 2000) begin
        tb_error("latency or asymmetry change took more than 2000 cycles");
      end
      #3000.0;
    end
    drain(50000.0);
  endtask

  // ==========================================================================
  // Degraded stamps
  // ==========================================================================

  localparam logic [15:0] R_TRK_LOOP = 16'h030;

  typedef struct {
    int valid;
    int degraded;
    int invalid;
    int measured;
    int within_400;
    int within_800;
  } stamp_tally_t;

  function automatic stamp_tally_t stamp_tally(input int port);
    stamp_tally_t tally;

    tally.valid      = scoreboards[port].n_valid;
    tally.degraded   = scoreboards[port].n_degraded;
    tally.invalid    = scoreboards[port].n_invalid;
    tally.measured   = scoreboards[port].measured;
    tally.within_400 = scoreboards[port].within_400;
    tally.within_800 = scoreboards[port].within_800;
    return tally;
  endfunction

  task automatic expect_trk_degraded(input string where, input logic [3:0] expected);
    int value;

    read_port(0, P_STATUS, value);
    if (value[0] !== 1'b1 || value[7:4] !== 4'hF || value[11:8] !== expected) begin
      tb_error($sformatf("%s: PORT_STATUS %h, ALIGNED %b TRK_ACQUIRED %h TRK_DEGRADED %h, expected 1 f %h",
                         where, value, value[0], value[7:4], value[11:8], expected));
    end
  endtask

  // Stamps delivered in one window after a guard time, so frames in flight
  // when the threshold changed are left out.
  task automatic stamp_window(input string where, input bit degraded, input real length_ns);
    stamp_tally_t first;
    stamp_tally_t last;
    int           measured;

    first = stamp_tally(0);
    #(length_ns);
    last = stamp_tally(0);
    measured = last.measured - first.measured;
    $display("%s: %0d valid, %0d degraded, %0d invalid, %0d of %0d measured within 400 ps",
             where, last.valid - first.valid, last.degraded - first.degraded,
             last.invalid - first.invalid, last.within_400 - first.within_400, measured);
    if (last.invalid != first.invalid) begin
      tb_error($sformatf("%s: %0d invalid stamps", where, last.invalid - first.invalid));
    end
    if (degraded && (last.valid != first.valid || last.degraded == first.degraded)) begin
      tb_error($sformatf("%s: %0d valid and %0d degraded stamps, expected only degraded", where,
                         last.valid - first.valid, last.degraded - first.degraded));
    end
    if (!degraded && (last.degraded != first.degraded || last.valid == first.valid)) begin
      tb_error($sformatf("%s: %0d valid and %0d degraded stamps, expected only valid", where,
                         last.valid - first.valid, last.degraded - first.degraded));
    end

    // The threshold leaves the fit alone, so degraded stamps are held to the
    // bound of valid ones as well as to the 99.9 % target.
    if (measured == 0) begin
      tb_error($sformatf("%s: no stamp measured", where));
    end else if (last.within_800 - first.within_800 != measured) begin
      tb_error($sformatf("%s: %0d stamps off by more than 800 ps", where,
                         measured - (last.within_800 - first.within_800)));
    end else if (real'(last.within_400 - first.within_400) < 0.999 * real'(measured)) begin
      tb_error($sformatf("%s: fewer than 99.9 %% of stamps within 400 ps", where));
    end
  endtask

  task automatic test_stamp_degraded();
    logic [31:0] loop_word;
    real         t_restore;
    real         recovery;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 256, 1, 3);
    settle();
    #5000.0;
    expect_trk_degraded("settled", 4'h0);
    stamp_window("settled", 1'b0, 20000.0);

    // zero residual threshold
    reg_read(R_TRK_LOOP, loop_word);
    reg_write(R_TRK_LOOP, {16'h0, loop_word[15:0]});
    #5000.0;
    expect_trk_degraded("threshold zero", 4'hF);
    stamp_window("threshold zero", 1'b1, 30000.0);
    expect_trk_degraded("threshold zero, end", 4'hF);

    // threshold restored
    reg_write(R_TRK_LOOP, loop_word);
    t_restore = $realtime;
    wait_valid_after(0, t_restore, 10000.0, recovery);
    $display("valid stamps resumed %.2f us after the threshold was restored", recovery / 1000.0);
    #5000.0;
    expect_trk_degraded("threshold restored", 4'h0);
    stamp_window("threshold restored", 1'b0, 20000.0);
    drain(50000.0);
  endtask

  task automatic test_pps_default_period();
    snap_t s;
    int    expected;
    int    rises;
    real   t0;
    real   rise_tod;
    real   fall_tod;
    real   fall_rest;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 256, 1, 3);
    check_tod(s);
    rises = pps_rises;
    tod_step(1'b0, 0, 1_000_000_000 - s.ns - 3000);
    t0 = $realtime;
    while (pps_rises == rises && $realtime - t0 < 20000.0) begin
      @(posedge clk);
    end
    if (pps_rises == rises) begin
      $fatal(1, "TEST FAILED: no PPS output within 20 us of the tick");
    end
    expected = mtsu_model_pps_code(pps_rise_ns, last_snap.epoch, 1_000_000_000, 655);
    rise_tod = mtsu_model_tod_at(pps_rise_ns, last_snap.epoch);
    $display("pps_out rose at ToD %.3f ns into the second (%.3f ns before the tick), code %0d, model %0d",
             rise_tod - 1e9 * $floor(rise_tod / 1e9), 1e9 - (rise_tod - 1e9 * $floor(rise_tod / 1e9)),
             pps_code_seen, expected);
    if (expected < 0) begin
      tb_error("pps_out did not rise on the last edge before the tick");
    end else if (pps_code_seen > expected + 1 || pps_code_seen < expected - 1) begin
      tb_error("pps_code_out differs from the model");
    end
    t0 = $realtime;
    while (pps_out === 1'b1 && $realtime - t0 < 120000.0) begin
      #100.0;
    end
    fall_tod = mtsu_model_tod_at(pps_fall_ns, last_snap.epoch);
    fall_tod = fall_tod - 1e9 * $floor(fall_tod / 1e9);
    fall_rest = mtsu_model_pps_rest(pps_fall_ns, last_snap.epoch, 1_000_000_000, 100_000);
    $display("pps_out fell %.3f ns after the tick, %.3f ns before the tick plus the width",
             fall_tod, fall_rest);
    if (pps_out === 1'b1 || fall_rest <= 0.0 || fall_rest > mtsu_model_rate_ns()) begin
      tb_error("pps_out did not fall on the last edge before the tick plus the PPS width");
    end
    drain(50000.0);
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Released at a falling edge, the first cycle that may accept opens at the
  // second rising edge, 1.5 cycles later.
  function automatic void check_first_cycle(input string kind, input real after_ns);
    real cycles = after_ns / CORE_PERIOD_NS;

    if (cycles < 1.49 || cycles > 1.51) begin
      tb_error($sformatf("%s presented in reset accepted in the cycle opened %.2f cycles after the release, not 1.5",
                         kind, cycles));
    end
  endfunction

  // core reset held 100 ns, then released at a falling edge
  task automatic release_core_reset(output real t_release);
    #100.0;
    @(negedge clk);
    rst_n = 1'b1;
    t_release = $realtime;
  endtask

  task automatic test_reset_core();
    logic [31:0] data;
    logic [1:0]  resp;
    real t0;
    real t_release;

    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 512, 1, 3);
    #10000.0;
    reg_write(R_IRQ_MASK, 32'h1f);
    t0 = $realtime;
    for (int p = 0; p < NPORTS; p++) begin
      loose_around(p, t0, t0 + 6.0 * interval_ns() + 40000.0);
    end
    tod_monitor_on = 1'b0;

    // write presented in reset
    #0.37;
    rst_n = 1'b0;
    fork
      release_core_reset(t_release);
      u_axil.write(R_IRQ_MASK, 32'h5, resp);
    join
    reg_read(R_IRQ_MASK, data);
    $display("write presented in reset accepted %.2f cycles after the release, responded %0d, IRQ_MASK reads %h",
             (u_axil.last_aw_ns - t_release) / CORE_PERIOD_NS, resp, data);
    if (resp != 2'b00 || data != 32'h5) begin
      tb_error("write in the first cycle after core reset did not take effect");
    end
    check_first_cycle("write", u_axil.last_aw_ns - t_release);

    // read presented in reset
    #0.37;
    rst_n = 1'b0;
    fork
      release_core_reset(t_release);
      u_axil.read(R_IRQ_MASK, data, resp);
    join
    $display("read presented in reset accepted %.2f cycles after the release, data %h",
             (u_axil.last_ar_ns - t_release) / CORE_PERIOD_NS, data);
    if (data != 32'h0 || resp != 2'b00) begin
      tb_error($sformatf("first read after core reset returned %h, response %0d", data, resp));
    end
    check_first_cycle("read", u_axil.last_ar_ns - t_release);
    reset_release_ns = t_release;
    have_last_snap = 1'b0;
    check_start = 1'b1;
    repeat (200) @(posedge clk);
    for (int p = 0; p < NPORTS; p++) begin
      scoreboards[p].count_base = scoreboards[p].delivered + scoreboards[p].garbage +
                                  scoreboards[p].garbage_clean;
      scoreboards[p].err_base = scoreboards[p].err_frames;
      scoreboards[p].fcs_base = scoreboards[p].fcs_model;
      scoreboards[p].have_last = 1'b0;
    end
    anchor_tod();
    program_block();
    for (int p = 0; p < NPORTS; p++) begin
      wait_aligned(p, 20.0 * interval_ns());
    end
    settle();
    #(6.0 * interval_ns() + 40000.0 - ($realtime - t0));
    #10000.0;
    drain(50000.0);
  endtask

  `include "mtsu_tb_time_mon.svh"
  `include "mtsu_tb_tests_ref.svh"
  `include "mtsu_tb_tests_servo.svh"
  `include "mtsu_tb_tests_pps.svh"
  `include "mtsu_tb_tests_time.svh"
  `include "mtsu_tb_tests_fcs.svh"
  `include "mtsu_tb_tests_fec.svh"
  `include "mtsu_tb_tests_fec_ctrl.svh"
  `include "mtsu_tb_tests_interval.svh"

  // The reference, servo and PPS output tests run in processes of their own.
  // A simulator that inlines tasks into their caller's process then builds
  // several smaller functions, which compile in a fraction of the time of one.
  string group_test;
  bit    group_ref_go = 1'b0;
  bit    group_ref_done = 1'b0;
  bit    group_ref_found = 1'b0;
  bit    group_servo_go = 1'b0;
  bit    group_servo_done = 1'b0;
  bit    group_servo_found = 1'b0;
  bit    group_pps_go = 1'b0;
  bit    group_pps_done = 1'b0;
  bit    group_pps_found = 1'b0;
  bit    group_time_go = 1'b0;
  bit    group_time_done = 1'b0;
  bit    group_time_found = 1'b0;
  bit    group_fcs_go = 1'b0;
  bit    group_fcs_done = 1'b0;
  bit    group_fcs_found = 1'b0;
  bit    group_fec_go = 1'b0;
  bit    group_fec_done = 1'b0;
  bit    group_fec_found = 1'b0;
  bit    group_ctrl_go = 1'b0;
  bit    group_ctrl_done = 1'b0;
  bit    group_ctrl_found = 1'b0;
  bit    group_interval_go = 1'b0;
  bit    group_interval_done = 1'b0;
  bit    group_interval_found = 1'b0;

  initial begin
    wait (group_ref_go);
    run_ref_test(group_test, group_ref_found);
    group_ref_done = 1'b1;
  end

  initial begin
    wait (group_servo_go);
    run_servo_test(group_test, group_servo_found);
    group_servo_done = 1'b1;
  end

  initial begin
    wait (group_pps_go);
    run_pps_test(group_test, group_pps_found);
    group_pps_done = 1'b1;
  end

  initial begin
    wait (group_time_go);
    run_time_test(group_test, group_time_found);
    group_time_done = 1'b1;
  end

  initial begin
    wait (group_fcs_go);
    run_fcs_test(group_test, group_fcs_found);
    group_fcs_done = 1'b1;
  end

  initial begin
    wait (group_fec_go);
    run_fec_test(group_test, group_fec_found);
    group_fec_done = 1'b1;
  end

  initial begin
    wait (group_ctrl_go);
    run_ctrl_test(group_test, group_ctrl_found);
    group_ctrl_done = 1'b1;
  end

  initial begin
    wait (group_interval_go);
    run_interval_test(group_test, group_interval_found);
    group_interval_done = 1'b1;
  end

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_test(input string name);
    case (name)
      "smoke":               test_smoke();
      "end_to_end":          test_end_to_end();
      "stamp_accuracy":      test_stamp_accuracy();
      "lane_assign":         test_stamp_accuracy();
      "throughput":          test_throughput();
      "lane_fault_recovery": test_lane_fault_recovery();
      "deskew_limit":        test_deskew_limit();
      "frames_65":           test_frames_65();
      "block_slip":          test_block_slip();
      "fcs_bit_errors":      test_fcs_bit_errors();
      "start_then_error":    test_start_then_error();
      "fault_after_start":   test_fault_after_start();
      "buffer_full":         test_buffer_full();
      "max_len":             test_max_len();
      "parity_deskew":       test_parity(1'b0);
      "parity_frame":        test_parity(1'b1);
      "lane_reset_earliest": test_lane_reset(1'b1, 1'b0);
      "reset_lane":          test_lane_reset(1'b0, 1'b1);
      "relock_ppm":          test_lane_reset(1'b0, 1'b0);
      "marker_parity":       test_marker_parity();
      "marker_bit_error":    test_marker_bit_error();
      "lane_clock_stop":     test_lane_clock_stop();
      "time_step":           test_time_step();
      "seconds_rollover":    test_seconds_rollover();
      "start_after_marker":  test_start_after_marker();
      "latency_change":      test_latency_change();
      "stamp_degraded":      test_stamp_degraded();
      "pps_default_period":  test_pps_default_period();
      "reset_core":          test_reset_core();
      default: begin
        group_test = name;
        group_ref_go = 1'b1;
        wait (group_ref_done);
        if (!group_ref_found) begin
          group_servo_go = 1'b1;
          wait (group_servo_done);
        end
        if (!group_ref_found && !group_servo_found) begin
          group_pps_go = 1'b1;
          wait (group_pps_done);
        end
        if (!group_ref_found && !group_servo_found && !group_pps_found) begin
          group_time_go = 1'b1;
          wait (group_time_done);
        end
        if (!group_ref_found && !group_servo_found && !group_pps_found && !group_time_found) begin
          group_fcs_go = 1'b1;
          wait (group_fcs_done);
        end
        if (!group_ref_found && !group_servo_found && !group_pps_found && !group_time_found &&
            !group_fcs_found) begin
          group_fec_go = 1'b1;
          wait (group_fec_done);
        end
        if (!group_ref_found && !group_servo_found && !group_pps_found && !group_time_found &&
            !group_fcs_found && !group_fec_found) begin
          group_ctrl_go = 1'b1;
          wait (group_ctrl_done);
        end
        if (!group_ref_found && !group_servo_found && !group_pps_found && !group_time_found &&
            !group_fcs_found && !group_fec_found && !group_ctrl_found) begin
          group_interval_go = 1'b1;
          wait (group_interval_done);
        end
        if (!group_ref_found && !group_servo_found && !group_pps_found && !group_time_found &&
            !group_fcs_found && !group_fec_found && !group_ctrl_found &&
            !group_interval_found) begin
          $fatal(1, "unknown test %s", name);
        end
      end
    endcase
    finish_test();
  endtask
