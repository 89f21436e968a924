// ============================================================================
// mtsu_tb_cover.sv : cover points of the test plan
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_cover
  import mtsu_pkg::*;
  import mtsu_tb_pkg::*;
#(
  parameter int NPORTS = 2
) (
  input logic                   clk,
  input logic                   rst_n,
  input axis_req_t [NPORTS-1:0] rx_axis_req,
  input axis_rsp_t [NPORTS-1:0] rx_axis_rsp,
  input axil_req_t              axil_req,
  input axil_rsp_t              axil_rsp
);

  localparam int EV_AFTER_TERM = 0;
  localparam int EV_MARKER_GAP = 1;
  localparam int EV_CANCELLED  = 2;
  localparam int EV_DROPPED    = 3;
  localparam int EV_TRUNCATED  = 4;
  localparam int EV_PARITY     = 5;

  localparam int EV_FCS_PASS      = 0;
  localparam int EV_FCS_FAIL      = 1;
  localparam int EV_FCS_EMPTY_END = 2;
  localparam int EV_FCS_TRUNC     = 3;

  localparam int EV_NEW_EPOCH  = 0;
  localparam int EV_ROLLOVER   = 1;

  localparam int EV_REALIGNED  = 0;
  localparam int EV_GRAY_JUMP  = 1;

  localparam int EV_FEC_ONE     = 0;
  localparam int EV_FEC_SEVEN   = 1;
  localparam int EV_FEC_UNCORR  = 2;
  localparam int EV_FEC_MARKER  = 3;
  localparam int EV_FEC_RESTART = 4;
  localparam int EV_FEC_TO_FEC  = 5;
  localparam int EV_FEC_TO_PCS  = 6;

  // model events polled once in this many core cycles
  localparam int FEC_POLL_CYCLES = 4096;

  // global page registers of the reference capture unit and the servo
  localparam logic [11:0] R_REF_IRQ      = 12'h018;
  localparam logic [11:0] R_SERVO_STATE  = 12'h230;
  localparam logic [11:0] R_SERVO_COUNTS = 12'h250;
  localparam logic [11:0] R_REF_COUNTS   = 12'h340;
  localparam int          SERVO_COUNTS   = 4;
  localparam int          REF_COUNTS     = 9;
  localparam int          SERVO_STEP     = 1;
  localparam int          SERVO_HOLD     = 3;
  localparam int          SERVO_LEAVE    = 4;
  localparam int          REF_CAL_DONE   = 8;

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup cg_start with function sample (int lane);
    cp_lane: coverpoint lane {
      bins lane[] = {[0 : PCS_LANES - 1]};
    }
  endgroup

  covergroup cg_end with function sample (int term, int last_bytes);
    cp_term: coverpoint term {
      bins type_of_last[] = {[0 : 7]};
    }
    cp_last_beat: coverpoint last_bytes {
      bins bytes[] = {[1 : AXIS_KEEP_W]};
    }
  endgroup

  covergroup cg_frame with function sample (int kind);
    cp_event: coverpoint kind {
      bins after_term = {EV_AFTER_TERM};
      bins marker_gap = {EV_MARKER_GAP};
      bins cancelled  = {EV_CANCELLED};
      bins dropped    = {EV_DROPPED};
      bins truncated  = {EV_TRUNCATED};
      bins parity     = {EV_PARITY};
    }
  endgroup

  covergroup cg_fcs with function sample (int kind);
    cp_event: coverpoint kind {
      bins pass      = {EV_FCS_PASS};
      bins fail      = {EV_FCS_FAIL};
      bins empty_end = {EV_FCS_EMPTY_END};
      bins truncated = {EV_FCS_TRUNC};
    }
  endgroup

  covergroup cg_stamp with function sample (int status);
    cp_status: coverpoint status {
      bins invalid  = {STAT_INVALID};
      bins degraded = {STAT_DEGRADED};
    }
  endgroup

  covergroup cg_stamp_time with function sample (int kind);
    cp_event: coverpoint kind {
      bins new_epoch = {EV_NEW_EPOCH};
      bins rollover  = {EV_ROLLOVER};
    }
  endgroup

  covergroup cg_port with function sample (int kind);
    cp_event: coverpoint kind {
      bins realigned = {EV_REALIGNED};
      bins gray_jump = {EV_GRAY_JUMP};
    }
  endgroup

  // one bin per counter, in register order
  covergroup cg_reference with function sample (int counter);
    cp_event: coverpoint counter {
      bins accept        = {0};
      bins missing       = {1};
      bins early         = {2};
      bins glitch        = {3};
      bins reanchor      = {4};
      bins mbx_accept    = {5};
      bins mbx_reject    = {6};
      bins mbx_overwrite = {7};
      bins cal_done      = {8};
    }
  endgroup

  covergroup cg_servo with function sample (int counter);
    cp_event: coverpoint counter {
      bins update  = {0};
      bins step    = {1};
      bins outlier = {2};
      bins hold    = {3};
      bins leave   = {4};
    }
  endgroup

  covergroup cg_fec with function sample (int kind);
    cp_event: coverpoint kind {
      bins corrected_one   = {EV_FEC_ONE};
      bins corrected_seven = {EV_FEC_SEVEN};
      bins uncorrectable   = {EV_FEC_UNCORR};
      bins marker_codeword = {EV_FEC_MARKER};
      bins restart         = {EV_FEC_RESTART};
      bins to_fec          = {EV_FEC_TO_FEC};
      bins to_pcs          = {EV_FEC_TO_PCS};
    }
  endgroup

  covergroup cg_control with function sample (int kind, int position);
    cp_kind: coverpoint kind {
      bins kind[] = {[0 : CTRL_KINDS - 1]};
    }
    cp_position: coverpoint position {
      bins position[] = {[0 : 3]};
    }
    x_first: cross cp_kind, cp_position;
  endgroup

  cg_start      start_cover = new();
  cg_end        end_cover = new();
  cg_frame      frame_cover = new();
  cg_fcs        fcs_cover = new();
  cg_stamp      stamp_cover = new();
  cg_stamp_time stamp_time_cover = new();
  cg_port       port_cover = new();
  cg_reference  reference_cover = new();
  cg_servo      servo_cover = new();
  cg_fec        fec_cover = new();
  cg_control    control_cover = new();

  // ==========================================================================
  // Frame stream of every port
  // ==========================================================================

  // A frame counts for the end points only when it ends without err, and a
  // stamp counts for the epoch points only when it is not invalid. The first
  // stamp after a core reset starts a new history.
  int     frame_bytes[NPORTS] = '{default: 0};
  bit     in_frame[NPORTS] = '{default: 1'b0};
  int     err_frames[NPORTS] = '{default: 0};
  bit     have_stamp[NPORTS] = '{default: 1'b0};
  int     stamp_epoch[NPORTS] = '{default: 0};
  longint stamp_sec[NPORTS] = '{default: 0};

  always @(negedge clk) begin
    for (int p = 0; p < NPORTS; p++) begin
      axis_req_t beat;

      beat = rx_axis_req[p];
      if (rst_n !== 1'b1) begin
        in_frame[p]   = 1'b0;
        have_stamp[p] = 1'b0;
        frame_bytes[p] = 0;
      end else if (beat.tvalid === 1'b1 && rx_axis_rsp[p].tready === 1'b1) begin

        // first beat
        if (!in_frame[p]) begin
          in_frame[p] = 1'b1;
          frame_bytes[p] = 0;
          if (beat.tuser.status != STAT_VALID) begin
            stamp_cover.sample(int'(beat.tuser.status));
          end
          if (beat.tuser.status != STAT_INVALID) begin
            if (have_stamp[p] && int'(beat.tuser.epoch) != stamp_epoch[p]) begin
              stamp_time_cover.sample(EV_NEW_EPOCH);
            end else if (have_stamp[p] && longint'(beat.tuser.sec) != stamp_sec[p]) begin
              stamp_time_cover.sample(EV_ROLLOVER);
            end
            have_stamp[p]  = 1'b1;
            stamp_epoch[p] = int'(beat.tuser.epoch);
            stamp_sec[p]   = longint'(beat.tuser.sec);
          end
        end
        frame_bytes[p] += $countones(beat.tkeep);

        // last beat
        if (beat.tlast === 1'b1) begin
          in_frame[p] = 1'b0;
          if (beat.tuser.err === 1'b1) begin
            err_frames[p]++;
          end else begin
            end_cover.sample(frame_bytes[p] % 8, (frame_bytes[p] - 1) % AXIS_KEEP_W + 1);
          end
          if (beat.tuser.trunc === 1'b1) begin
            frame_cover.sample(EV_TRUNCATED);
          end
          if (beat.tuser.trunc === 1'b1 && beat.tuser[TUSER_FCS] === 1'b1) begin
            fcs_cover.sample(EV_FCS_TRUNC);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Scoreboard events
  // ==========================================================================

  // The start lane and the position of a start in the stream are known only
  // to the model, so these points follow the scoreboard's counts of frames
  // that were paired with the model, arrived whole and carried no err.
  int seen_lane[NPORTS][PCS_LANES] = '{default: '{default: 0}};
  int seen_after_term[NPORTS] = '{default: 0};
  int seen_marker_gap[NPORTS] = '{default: 0};
  int seen_cancelled[NPORTS] = '{default: 0};
  int seen_dropped[NPORTS] = '{default: 0};

  // frame check results, counted by the probes bound to every unit
  int seen_fcs_pass = 0;
  int seen_fcs_fail = 0;
  int seen_fcs_empty_end = 0;

  always @(negedge clk) begin
    for (; seen_fcs_pass < fcs_unit_pass; seen_fcs_pass++) begin
      fcs_cover.sample(EV_FCS_PASS);
    end
    for (; seen_fcs_fail < fcs_unit_fail; seen_fcs_fail++) begin
      fcs_cover.sample(EV_FCS_FAIL);
    end
    for (; seen_fcs_empty_end < fcs_unit_empty_end; seen_fcs_empty_end++) begin
      fcs_cover.sample(EV_FCS_EMPTY_END);
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < NPORTS; p++) begin
      mtsu_scoreboard sb;

      sb = scoreboards[p];
      if (sb == null) begin
        continue;
      end
      for (int k = 0; k < PCS_LANES; k++) begin
        for (; seen_lane[p][k] < sb.start_lane[k]; seen_lane[p][k]++) begin
          start_cover.sample(k);
        end
      end
      for (; seen_after_term[p] < sb.after_term; seen_after_term[p]++) begin
        frame_cover.sample(EV_AFTER_TERM);
      end
      for (; seen_marker_gap[p] < sb.marker_gap; seen_marker_gap[p]++) begin
        frame_cover.sample(EV_MARKER_GAP);
      end
      for (; seen_cancelled[p] < sb.cancelled; seen_cancelled[p]++) begin
        frame_cover.sample(EV_CANCELLED);
      end
      for (; seen_dropped[p] < sb.dropped; seen_dropped[p]++) begin
        frame_cover.sample(EV_DROPPED);
      end
    end
  end

  // ==========================================================================
  // RS-FEC decodes of the model
  // ==========================================================================

  // Codewords with one and with seven corrections, and marker codewords
  // with corrected symbol errors, are known only to the model. A restart
  // counts where the model saw three uncorrectable codewords in a row. The
  // position of a control block in its word is known only to the model as
  // well.
  int fec_poll = 0;
  int fec_seen[NPORTS][3] = '{default: '{default: 0}};
  int fec_restarts[NPORTS] = '{default: 0};
  bit fec_on[NPORTS] = '{default: 1'b0};
  bit fec_restart_due[NPORTS] = '{default: 1'b0};

  // each kind of control block as the first control block of its word at
  // each position, as the model sent them
  int control_seen[NPORTS][CTRL_KINDS][4] = '{default: '{default: '{default: 0}}};

  always @(negedge clk) begin
    fec_poll++;
    if (fec_poll >= FEC_POLL_CYCLES) begin
      automatic int kinds[3] = '{EV_FEC_ONE, EV_FEC_SEVEN, EV_FEC_MARKER};
      automatic int model_kinds[3] = '{FEC_EV_ONE, FEC_EV_SEVEN, FEC_EV_MARKER};

      fec_poll = 0;
      for (int p = 0; p < NPORTS; p++) begin
        for (int i = 0; i < 3; i++) begin
          automatic int count = mtsu_fec_events(p, model_kinds[i]);
          if (count > fec_seen[p][i]) begin
            fec_cover.sample(kinds[i]);
          end
          fec_seen[p][i] = count;
        end
        if (mtsu_fec_events(p, FEC_EV_RESTART) > fec_restarts[p]) begin
          fec_restart_due[p] = 1'b1;
        end
        fec_restarts[p] = mtsu_fec_events(p, FEC_EV_RESTART);
        for (int k = 0; k < CTRL_KINDS; k++) begin
          for (int m = 0; m < 4; m++) begin
            automatic int count = mtsu_model_control_seen(p, k, m, 1);
            if (count > control_seen[p][k][m]) begin
              control_cover.sample(k, m);
            end
            control_seen[p][k][m] = count;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Register reads
  // ==========================================================================

  // Reads complete in order, so each read data beat pairs with the oldest
  // accepted read address.
  logic [AXIL_ADDR_W-1:0] read_addr[$];
  logic [AXIL_ADDR_W-1:0] write_addr[$];
  logic [31:0]            write_data[$];
  bit                     was_aligned[NPORTS] = '{default: 1'b0};
  bit                     lost_alignment[NPORTS] = '{default: 1'b0};
  int                     fault_count[NPORTS] = '{default: 0};

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      read_addr.delete();
      write_addr.delete();
      write_data.delete();
      for (int p = 0; p < NPORTS; p++) begin
        fec_on[p]         = 1'b0;
        fec_restart_due[p] = 1'b0;
        was_aligned[p]    = 1'b0;
        lost_alignment[p] = 1'b0;
        fault_count[p]    = 0;
      end
    end else begin
      if (axil_req.arvalid === 1'b1 && axil_rsp.arready === 1'b1) begin
        read_addr.push_back(axil_req.araddr);
      end
      if (axil_rsp.rvalid === 1'b1 && axil_req.rready === 1'b1 && read_addr.size() != 0) begin
        register_read(read_addr.pop_front(), axil_rsp.rdata);
      end
      if (axil_req.awvalid === 1'b1 && axil_rsp.awready === 1'b1) begin
        write_addr.push_back(axil_req.awaddr);
      end
      if (axil_req.wvalid === 1'b1 && axil_rsp.wready === 1'b1) begin
        write_data.push_back(axil_req.wdata);
      end
      while (write_addr.size() != 0 && write_data.size() != 0) begin
        register_write(write_addr.pop_front(), write_data.pop_front());
      end
    end
  end

  // A write that changes FEC_CTRL.ENABLE of an aligned port is a mode change
  // under traffic. The write at bring-up finds the port not yet aligned.
  function automatic void register_write(input logic [AXIL_ADDR_W-1:0] addr,
                                         input logic [31:0] data);
    int p = int'(addr[15:12]) - 1;

    if (p < 0 || p >= NPORTS || (addr[11:0] & 12'hffc) != P_FEC_CTRL[11:0]) begin
      return;
    end
    if (was_aligned[p] && data[0] != fec_on[p]) begin
      fec_cover.sample(data[0] ? EV_FEC_TO_FEC : EV_FEC_TO_PCS);
    end
    fec_on[p] = data[0];
  endfunction

  // A port fault shows as a lower ALIGNED or a higher FAULT_CNT, and it is
  // covered once ALIGNED reads one again.
  function automatic void register_read(input logic [AXIL_ADDR_W-1:0] addr,
                                        input logic [31:0] data);
    int          page;
    logic [11:0] offset;
    int          p;

    page   = int'(addr[15:12]);
    offset = addr[11:0] & 12'hffc;

    // A counter that has counted, a status bit that was set, or the servo
    // state in holdover. Only REF_IRQ_STATUS tells of a holdover exit.
    if (page == 0) begin
      if (offset == R_REF_IRQ) begin
        for (int i = 0; i < 7; i++) begin
          if (data[i]) begin
            reference_cover.sample(i);
          end
        end
        if (data[7]) begin
          reference_cover.sample(REF_CAL_DONE);
        end
        if (data[8]) begin
          servo_cover.sample(SERVO_STEP);
        end
        if (data[9]) begin
          servo_cover.sample(SERVO_HOLD);
        end
        if (data[10]) begin
          servo_cover.sample(SERVO_LEAVE);
        end
      end
      if (offset == R_SERVO_STATE && data[1:0] == 2'd3) begin
        servo_cover.sample(SERVO_HOLD);
      end
      if (data != 0 && offset >= R_REF_COUNTS && offset < R_REF_COUNTS + 12'(4 * REF_COUNTS)) begin
        reference_cover.sample(int'((offset - R_REF_COUNTS) >> 2));
      end
      if (data != 0 && offset >= R_SERVO_COUNTS &&
          offset < R_SERVO_COUNTS + 12'(4 * SERVO_COUNTS)) begin
        servo_cover.sample(int'((offset - R_SERVO_COUNTS) >> 2));
      end
      return;
    end
    if (page > NPORTS) begin
      return;
    end
    p = page - 1;
    case (offset)
      P_STATUS[11:0]: begin
        if (data[0] && lost_alignment[p]) begin
          port_cover.sample(EV_REALIGNED);
          if (fec_restart_due[p]) begin
            fec_cover.sample(EV_FEC_RESTART);
            fec_restart_due[p] = 1'b0;
          end
          lost_alignment[p] = 1'b0;
        end
        if (!data[0] && was_aligned[p]) begin
          lost_alignment[p] = 1'b1;
        end
        was_aligned[p] = data[0];
      end
      P_FAULT_CNT[11:0]: begin
        if (int'(data) > fault_count[p]) begin
          lost_alignment[p] = 1'b1;
        end
        fault_count[p] = int'(data);
      end
      P_FEC_UNCORR_CNT[11:0]: begin
        if (data != 0) begin
          fec_cover.sample(EV_FEC_UNCORR);
        end
      end
      P_PERR_CNT[11:0]: begin
        if (data != 0 && err_frames[p] != 0) begin
          frame_cover.sample(EV_PARITY);
        end
      end
      default: begin
        if (offset >= P_GRAY_JUMP_0[11:0] && offset < P_GRAY_JUMP_0[11:0] + 12'(4 * LANES) &&
            data != 0) begin
          port_cover.sample(EV_GRAY_JUMP);
        end
      end
    endcase
  endfunction

endmodule
