// ============================================================================
// mtsu_tb_tests_fec_ctrl.svh : control block types in both modes
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic string control_name(input int kind);
    string names[CTRL_KINDS] = '{"idle", "error", "local fault", "remote fault", "start",
                                 "terminate 0", "terminate 1", "terminate 2", "terminate 3",
                                 "terminate 4", "terminate 5", "terminate 6", "terminate 7",
                                 "type 0x2D", "type 0x33", "type 0x55", "type 0x66"};
    return names[kind];
  endfunction

  function automatic string padded(input string text, input int width);
    while (text.len() < width) begin
      text = {text, " "};
    end
    return text;
  endfunction

  // Kinds that a mode sends, and those among them that end frames. Starts
  // and terminates go with every frame, and idles fill gaps in every mode.
  // Only the accepted kinds cut frames with a start.
  function automatic bit control_sent(input int mode, input int kind);
    if (kind == 0 || (kind >= CTRL_KIND_START && kind < CTRL_KIND_2D)) begin
      return 1'b1;
    end
    return (kind < CTRL_KIND_START) ? mode[0] : mode[1];
  endfunction

  function automatic bit control_ends_frame(input int mode, input int kind);
    if (kind >= CTRL_KIND_TERM && kind < CTRL_KIND_2D) begin
      return 1'b1;
    end
    return (kind <= CTRL_KIND_START) ? mode[0] : mode[1];
  endfunction

  // ==========================================================================
  // Control block types
  // ==========================================================================

  // Gaps filled with the mode's control blocks and half of the frames cut
  // by one of them, for MIX_US after settling. Every frame is checked byte
  // by byte with its stamp, the counters against the model's counts, and
  // each kind must end a delivered frame as the first control block of its
  // word at each of the four positions.
  task automatic test_control_types();
    string which = "accepted";
    int    mode;
    int    mix_us = 30;
    int    value;
    int    model;
    int    ended[CTRL_KINDS][4];
    int    sent[CTRL_KINDS][4];
    int    anywhere[CTRL_KINDS][4];
    int    status[int];
    bit    whole[int];
    real   worst_cut_ns = 0.0;
    int    cut_frames = 0;
    int    missing = 0;

    void'($value$plusargs("CTRL=%s", which));
    void'($value$plusargs("MIX_US=%d", mix_us));
    case (which)
      "accepted":  mode = CTRL_ACCEPTED;
      "undecoded": mode = CTRL_UNDECODED;
      "all":       mode = CTRL_ALL;
      default:     $fatal(1, "CTRL=%s, expected accepted, undecoded or all", which);
    endcase
    $display("control blocks: %s, %s mode, %0d us of mix", which, fec_mode ? "RS-FEC" : "PCS",
             mix_us);
    for (int p = 0; p < NPORTS; p++) begin
      scoreboards[p].keep_stamps = 1'b1;
    end
    set_ready(READY_RANDOM);
    bring_up();
    traffic_all(1, 64, 200, 0, 3);
    settle();

    // idle stream so far
    for (int p = 0; p < NPORTS; p++) begin
      read_port(p, P_BLK_ERR_CNT, value);
      if (value != 0) begin
        tb_error($sformatf("port %0d: BLK_ERR_CNT %0d before any error block was sent", p,
                           value));
      end
      mtsu_model_control_mix(p, mode);
    end
    #(real'(mix_us) * 1000.0);
    for (int p = 0; p < NPORTS; p++) begin
      mtsu_model_control_mix(p, CTRL_OFF);
    end
    drain(60000.0);

    // the last gap blocks reach the decoder well within this
    #(5000.0 + 12.8 * real'(DESKEW));

    for (int p = 0; p < NPORTS; p++) begin
      foreach (ended[k, m]) begin
        ended[k][m] = 0;
        sent[k][m] = mtsu_model_control_seen(p, k, m, 1);
        anywhere[k][m] = mtsu_model_control_seen(p, k, m, 0);
      end

      // delivered frames by the block that ended them
      fec_delivered(p, status, whole);
      foreach (status[i]) begin
        int code = mtsu_model_frame_end_kind(p, i);

        if (code < 0) begin
          continue;
        end
        if (code % 2 == 1) begin
          ended[code / 8][(code / 2) % 4]++;
        end
      end
      for (int j = 0; j < scoreboards[p].kept_index.size(); j++) begin
        int  code = mtsu_model_frame_end_kind(p, scoreboards[p].kept_index[j]);
        real error_ns = scoreboards[p].kept_error_ns[j];

        if (code < 0 || scoreboards[p].kept_wire_ns[j] < scoreboards[p].settle_ns) begin
          continue;
        end
        error_ns = error_ns < 0.0 ? -error_ns : error_ns;
        if (scoreboards[p].kept_whole[j] && scoreboards[p].kept_status[j] == int'(STAT_INVALID)) begin
          tb_error($sformatf("port %0d frame %0d: whole after settling with an invalid stamp", p,
                             scoreboards[p].kept_index[j]));
        end
        if (!scoreboards[p].kept_whole[j]) begin
          cut_frames++;
          if (error_ns > worst_cut_ns) begin
            worst_cut_ns = error_ns;
          end
          if (error_ns > scoreboards[p].pair_bound_ns) begin
            tb_error($sformatf("port %0d frame %0d: cut frame with stamp fields %.3f ns off its wire time",
                               p, scoreboards[p].kept_index[j], error_ns));
          end
        end
      end

      // kinds at each position
      for (int k = 0; k < CTRL_KINDS; k++) begin
        if (!control_sent(mode, k)) begin
          continue;
        end
        $display("port %0d %s first control at 0 to 3: %5d %5d %5d %5d, at all: %5d %5d %5d %5d, outside frames: %5d, ending delivered frames as first: %4d %4d %4d %4d",
                 p, padded(control_name(k), 12), sent[k][0], sent[k][1], sent[k][2], sent[k][3],
                 anywhere[k][0], anywhere[k][1], anywhere[k][2], anywhere[k][3],
                 mtsu_model_control_outside(p, k), ended[k][0], ended[k][1], ended[k][2],
                 ended[k][3]);
        for (int m = 0; m < 4; m++) begin
          if (anywhere[k][m] == 0) begin
            missing++;
            tb_error($sformatf("port %0d: %s never sent at position %0d", p, control_name(k), m));
          end
          if (sent[k][m] == 0 && (m == 0 || control_ends_frame(mode, k))) begin
            missing++;
            tb_error($sformatf("port %0d: %s never sent as the first control block at position %0d",
                               p, control_name(k), m));
          end
          if (control_ends_frame(mode, k) && ended[k][m] == 0) begin
            missing++;
            tb_error($sformatf("port %0d: no delivered frame ended by %s as the first control block at position %0d",
                               p, control_name(k), m));
          end
        end
      end

      // counters against the model
      model = mtsu_model_control_count(p, CTRL_ERROR_BLOCKS);
      read_port(p, P_BLK_ERR_CNT, value);
      $display("port %0d: BLK_ERR_CNT %0d, model %0d error blocks outside frames in %0d words", p,
               value, model, mtsu_model_control_count(p, CTRL_ERROR_WORDS));
      if (value != model) begin
        tb_error($sformatf("port %0d: BLK_ERR_CNT %0d, the model sent %0d error blocks outside frames (in %0d words)",
                           p, value, model, mtsu_model_control_count(p, CTRL_ERROR_WORDS)));
      end
      model = mtsu_model_control_count(p, CTRL_CANCELLED);
      read_port(p, P_CANCEL_CNT, value);
      $display("port %0d: CANCEL_CNT %0d, model %0d", p, value, model);
      if (value != model) begin
        tb_error($sformatf("port %0d: CANCEL_CNT %0d, the model cut %0d frames before their first data byte",
                           p, value, model));
      end
      model = mtsu_model_control_count(p, CTRL_ENDED_ERR);
      read_port(p, P_FRAME_ERR_CNT, value);
      $display("port %0d: FRAME_ERR_CNT %0d, model %0d of %0d cut frames", p, value, model,
               mtsu_model_control_count(p, CTRL_CUT));
      if (value != model) begin
        tb_error($sformatf("port %0d: FRAME_ERR_CNT %0d, the model cut %0d frames after data",
                           p, value, model));
      end

      // A frame cut just after its own FCS passes the check.
      model = 0;
      for (int i = 0; i < mtsu_model_frame_count(p); i++) begin
        if ((mtsu_model_frame_flags(p, i) & FR_FCS) != 0) begin
          model++;
        end
      end
      read_port(p, P_FCS_ERR_CNT, value);
      $display("port %0d: FCS_ERR_CNT %0d, model %0d", p, value, model);
      if (value != model) begin
        tb_error($sformatf("port %0d: FCS_ERR_CNT %0d, %0d frames fail the model's check", p,
                           value, model));
      end
      read_port(p, P_FAULT_CNT, value);
      if (value != 0) begin
        tb_error($sformatf("port %0d: %0d port faults from control blocks", p, value));
      end
    end
    $display("cut frames after settling: %0d, worst stamp field error %.3f ns", cut_frames,
             worst_cut_ns);
    if (missing != 0) begin
      tb_error($sformatf("%0d kind and position bins not reached", missing));
    end
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_ctrl_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "fec_control_types": begin
        fec_mode = 1'b1;
        test_control_types();
      end
      "control_types": test_control_types();
      default: found = 1'b0;
    endcase
  endtask
