// ============================================================================
// mtsu_port.sv : one 100GBASE-R receive port
// ============================================================================

module mtsu_port
  import mtsu_pkg::*;
#(
  parameter cfg_t CFG        = CFG_DEFAULT,
  parameter type  axis_req_t = mtsu_pkg::axis_req_t,
  parameter type  axis_rsp_t = mtsu_pkg::axis_rsp_t
) (
  input  logic                        clk,
  input  logic                        rst_n,

  input  logic [LANES-1:0]            lane_clk,
  input  logic [LANES-1:0]            lane_rst_n,
  input  logic [LANES-1:0]            lane_valid,
  input  logic [LANES-1:0][SER_W-1:0] lane_data,

  input  lane_cfg_t                   lane_cfg,
  input  marker_cfg_t                 marker_cfg,
  input  trk_cfg_t                    trk_cfg,
  input  port_cfg_t                   port_cfg,
  input  fec_cfg_t                    fec_cfg,

  input  logic [TB_W-1:0]             nom,
  input  rate_hist_t                  hist,
  output logic                        zstep_req,

  output axis_req_t                   axis_req,
  input  axis_rsp_t                   axis_rsp,

  output port_stat_t                  stat,
  output port_evt_t                   evt
);

  // ==========================================================================
  // Mode, interval and restart
  // ==========================================================================

  // Every unit of the port acts on these three registers. A change of the
  // mode or of the interval in use restarts the whole port, and a write of
  // MARKER_INTERVAL that rounds to the same interval in RS-FEC mode does not.

  // MARKER_INTERVAL's reset value, so leaving reset does not restart the port
  localparam logic [INTERVAL_W-1:0] INTERVAL_RESET = INTERVAL_W'(16384);

  logic                  mode_d;
  logic [INTERVAL_W-1:0] interval_d;
  logic                  mode_q;
  logic [INTERVAL_W-1:0] interval_q;
  logic                  restart_q;
  logic                  interval_rounded_q;
  logic                  dec_restart;
  logic [     LANES-1:0] fec_restart;
  logic [     LANES-1:0] ml_drop;

  assign mode_d     = (CFG.fec != 0) && fec_cfg.enable;
  assign interval_d = mode_d ? {marker_cfg.interval[INTERVAL_W-1:2], 2'b00} : marker_cfg.interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q             <= 1'b0;
      interval_q         <= INTERVAL_RESET;
      restart_q          <= 1'b0;
      interval_rounded_q <= 1'b0;
    end else begin
      mode_q             <= mode_d;
      interval_q         <= interval_d;
      restart_q          <= (mode_d != mode_q) || (interval_d != interval_q);
      interval_rounded_q <= mode_d && (marker_cfg.interval[1:0] != 2'b00);
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      fec_restart[l] = mode_q && (dec_restart || ml_drop[l]);
    end
  end

  // ==========================================================================
  // Lane front ends, marker lock and trackers
  // ==========================================================================

  logic [LANES-1:0][CYCLE_W-1:0]       lane_gray;
  logic [LANES-1:0]                    fec_mode_seen;
  logic [LANES-1:0]                    rx_valid;
  lane_blk_t [LANES-1:0]               rx_blk;
  logic [LANES-1:0][SLOTS-1:0]         blk_lock;

  logic [LANES-1:0]                    ml_valid;
  ml_blk_t [LANES-1:0]                 ml_blk;
  ml_map_t [LANES-1:0]                 ml_map;
  logic [LANES-1:0][PCS_LANES-1:0]     ml_held;
  logic [LANES-1:0]                    ml_marker_seen;
  logic [PCS_LANES-1:0]                port_held;
  logic                                round_open;

  trk_t [LANES-1:0]                    trk;
  logic [LANES-1:0]                    trk_reacq;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    mtsu_lane_rx #(
      .CFG (CFG)
    ) u_lane_rx (
      .lane_clk      (lane_clk[l]),
      .lane_rst_n    (lane_rst_n[l]),
      .lane_valid    (lane_valid[l]),
      .lane_data     (lane_data[l]),
      .lane_gray     (lane_gray[l]),
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_cfg      (lane_cfg),
      .fec_mode      (mode_q),
      .restart       (restart_q),
      .fec_marker    (marker_cfg.table_m[FEC_LANES-1:0]),
      .fec_restart   (fec_restart[l]),
      .fec_mode_seen (fec_mode_seen[l]),
      .blk_valid     (rx_valid[l]),
      .blk           (rx_blk[l]),
      .blk_lock      (blk_lock[l]),
      .hdr_err       (stat.hdr_err[l])
    );

    mtsu_marker_lock #(
      .CFG (CFG)
    ) u_marker_lock (
      .clk         (clk),
      .rst_n       (rst_n),
      .marker_cfg  (marker_cfg),
      .fec_mode    (mode_q),
      .restart     (restart_q),
      .interval    (interval_q),
      .in_valid    (rx_valid[l]),
      .in_blk      (rx_blk[l]),
      .blk_lock    (blk_lock[l]),
      .port_held   (port_held),
      .round_open  (round_open),
      .out_valid   (ml_valid[l]),
      .out_blk     (ml_blk[l]),
      .map         (ml_map[l]),
      .held        (ml_held[l]),
      .marker_seen (ml_marker_seen[l]),
      .drop        (ml_drop[l]),
      .mismatch    (evt.mismatch[l])
    );

    mtsu_lane_tracker u_tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .trk_cfg   (trk_cfg),
      .tb        (nom),
      .rate      (RATE_NOMINAL),
      .lane_gray (lane_gray[l]),
      .trk       (trk[l]),
      .reacq     (trk_reacq[l]),
      .gray_jump (evt.gray_jump[l])
    );

    assign stat.fec_lock[l]     = mode_q && blk_lock[l][0];
    assign stat.trk_acquired[l] = trk[l].acquired;
    assign stat.trk_degraded[l] = trk[l].degraded;
  end

  always_comb begin
    port_held = '0;
    for (int l = 0; l < LANES; l++) begin
      port_held |= ml_held[l];
    end
  end

  mtsu_marker_round #(
    .CFG (CFG)
  ) u_marker_round (
    .clk         (clk),
    .rst_n       (rst_n),
    .marker_seen (ml_marker_seen),
    .round_open  (round_open)
  );

  assign stat.blk_lock         = blk_lock;
  assign stat.map              = ml_map;
  assign stat.fec_mode         = mode_q;
  assign stat.interval_rounded = interval_rounded_q;

  // ==========================================================================
  // Deskew and decode
  // ==========================================================================

  logic        dsk_valid;
  logic        dsk_ready;
  dsk_word_t   dsk_word;
  logic        aligned;
  logic        port_fault;
  logic        dsk_perr;
  logic        row_valid;
  fec_row_t    row;

  mtsu_deskew #(
    .CFG (CFG)
  ) u_deskew (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (port_cfg.enable),
    .fec_mode  (mode_q),
    .restart   (restart_q),
    .interval  (interval_q),
    .in_valid  (ml_valid),
    .in_blk    (ml_blk),
    .map       (ml_map),
    .out_valid (dsk_valid),
    .out_ready (dsk_ready),
    .out_word  (dsk_word),
    .row_valid (row_valid),
    .row       (row),
    .aligned   (aligned),
    .fault     (port_fault),
    .perr      (dsk_perr),
    .skew      (stat.skew)
  );

  assign stat.aligned    = aligned;
  assign evt.port_fault  = port_fault;

  // ==========================================================================
  // RS-FEC decoder
  // ==========================================================================

  logic       aligned_q;
  logic       dec_clear;
  logic       fec_valid;
  logic       fec_ready;
  fec_word_t  fec_word;
  logic       fec_mrk_valid;
  fec_mrk_t   fec_mrk;
  logic       dec_perr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_q <= 1'b0;
    end else begin
      aligned_q <= aligned;
    end
  end

  assign dec_clear          = restart_q || port_fault || (aligned_q && !aligned);
  assign evt.fec_align_loss = mode_q && aligned_q && !aligned;

  if (CFG.fec != 0) begin : g_fec
    mtsu_fec_dec u_fec_dec (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (dec_clear),
      .fec_cfg   (fec_cfg),
      .row_valid (row_valid && mode_q),
      .row       (row),
      .out_valid (fec_valid),
      .out_ready (fec_ready),
      .out       (fec_word),
      .mrk_valid (fec_mrk_valid),
      .mrk       (fec_mrk),
      .evt       (evt.fec),
      .restart   (dec_restart),
      .perr      (dec_perr)
    );
  end else begin : g_no_fec
    // verilator lint_off UNUSEDSIGNAL
    // the rows, the clear and the bypass bits have no reader without the decoder
    logic unused_fec;
    assign unused_fec = ^{row_valid, row, dec_clear, fec_ready, fec_cfg.bypass_corr,
                          fec_cfg.bypass_ind};
    // verilator lint_on UNUSEDSIGNAL

    assign fec_valid     = 1'b0;
    assign fec_word      = '0;
    assign fec_mrk_valid = 1'b0;
    assign fec_mrk       = '0;
    assign evt.fec       = '0;
    assign dec_restart   = 1'b0;
    assign dec_perr      = 1'b0;
  end

  logic        start_valid;
  start_rec_t  start_rec;
  logic        mrk_valid;
  mrk_word_t   mrk_word;
  logic        dec_valid;
  dec_word_t   dec_word;
  logic        fo_perr;

  mtsu_pcs_decode #(
    .CFG (CFG)
  ) u_decode (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (dsk_valid),
    .in_ready    (dsk_ready),
    .in_word     (dsk_word),
    .fec_mode    (mode_q),
    .restart     (restart_q),
    .fec_valid   (fec_valid),
    .fec_ready   (fec_ready),
    .fec_word    (fec_word),
    .fec_mrk_valid (fec_mrk_valid),
    .fec_mrk     (fec_mrk),
    .aligned     (aligned),
    .fault       (port_fault),
    .start_valid (start_valid),
    .start       (start_rec),
    .mrk_valid   (mrk_valid),
    .mrk         (mrk_word),
    .out_valid   (dec_valid),
    .out         (dec_word),
    .blk_err     (evt.blk_err),
    .cancel      (evt.cancel)
  );

  // ==========================================================================
  // Stamp calculator and frame output
  // ==========================================================================

  logic    stamp_valid;
  stamp_t  stamp;

  mtsu_stamp u_stamp (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_cfg      (port_cfg),
    .fec_mode      (mode_q),
    .restart       (restart_q),
    .hist          (hist),
    .trk           (trk),
    .trk_reacq     (trk_reacq),
    .aligned       (aligned),
    .fault         (port_fault),
    .start_valid   (start_valid),
    .start         (start_rec),
    .mrk_valid     (mrk_valid),
    .mrk           (mrk_word),
    .stamp_valid   (stamp_valid),
    .stamp         (stamp),
    .zstep_req     (zstep_req),
    .offsets_valid (stat.offsets_valid),
    .offset        (stat.offset),
    .stamp_invalid (evt.stamp_invalid)
  );

  mtsu_frame_out #(
    .CFG        (CFG),
    .axis_req_t (axis_req_t),
    .axis_rsp_t (axis_rsp_t)
  ) u_frame_out (
    .clk         (clk),
    .rst_n       (rst_n),
    .max_len     (port_cfg.max_len),
    .in_valid    (dec_valid),
    .in          (dec_word),
    .stamp_valid (stamp_valid),
    .stamp       (stamp),
    .axis_req    (axis_req),
    .axis_rsp    (axis_rsp),
    .frame       (evt.frame),
    .frame_err   (evt.frame_err),
    .drop        (evt.drop),
    .trunc       (evt.trunc),
    .resync      (evt.resync),
    .perr        (fo_perr),
    .fcs_err     (evt.fcs_err)
  );

  assign evt.perr = dsk_perr | fo_perr | dec_perr;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // two settings handshakes (one already in flight), each within 8 lane and 3 core cycles
  localparam int MODE_SEEN_CYCLES = 32;
  localparam int SETTLE_W = $clog2(MODE_SEEN_CYCLES + 1);

  // Core cycles since the last restart, per lane. A lane in reset resends its
  // settings when it leaves it, so its reset starts the count again.
  logic [LANES-1:0][SETTLE_W-1:0] settle_q;

  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (restart_q || !lane_rst_n[l]) begin
          settle_q[l] <= SETTLE_W'(1);
        end else if (int'(settle_q[l]) < MODE_SEEN_CYCLES) begin
          settle_q[l] <= settle_q[l] + 1'b1;
        end
      end
    end
  end
  // verilator lint_on SYNCASYNCNET

  a_restart_on_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> restart_q == ((mode_q != $past(mode_q)) || (interval_q != $past(interval_q))));

  a_interval_fec :
  assert property (@(posedge clk) disable iff (!rst_n) mode_q |-> interval_q[1:0] == 2'b00);

  for (genvar l = 0; l < LANES; l++) begin : g_mode_check
    // A lane reset clears the lane's view at once, ahead of the count.
    a_lane_mode_seen :
    assert property (@(posedge clk) disable iff (!rst_n)
      !restart_q && lane_rst_n[l] && int'(settle_q[l]) >= MODE_SEEN_CYCLES |->
        fec_mode_seen[l] == mode_q);

    // A block in the restart cycle was formed in the old mode.
    a_lane_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid[l] && !restart_q |-> fec_mode_seen[l] == mode_q);
  end
`endif

endmodule
