// ============================================================================
// mtsu_ref_capture.sv : PPS and mailbox reference capture
// ============================================================================

module mtsu_ref_capture
  import mtsu_pkg::*;
#(
    parameter type ref_sample_t = mtsu_pkg::ref_sample_t,
    parameter type mbx_req_t    = mtsu_pkg::mbx_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic              pps_in,
    input logic [CODE_W-1:0] pps_code_in,

    input ref_cfg_t              ref_cfg,
    input logic     [  NS_W-1:0] period,
    input logic                  cal_start,
    input logic                  cal_abort,
    input mbx_req_t              mbx,
    input tod_t                  tod,
    input logic     [RATE_W-1:0] rate_tb,

    output logic        pps_smp_valid,
    output ref_sample_t pps_smp,
    input  logic        pps_smp_ready,

    output logic        mbx_smp_valid,
    output ref_sample_t mbx_smp,
    input  logic        mbx_smp_ready,

    output ref_stat_t stat,
    output ref_evt_t  evt
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Settings are registered once here, so no port reaches an adder directly.
  // The calibration pulses move with them, because a REF_CTRL write can set
  // CAL_LOG2 and CAL_START together.
  ref_cfg_t            cfg_q;
  logic     [NS_W-1:0] period_q;
  logic                cal_start_q;
  logic                cal_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q       <= REF_CFG_DEFAULT;
      period_q    <= TOD_CFG_DEFAULT.period;
      cal_start_q <= 1'b0;
      cal_abort_q <= 1'b0;
    end else begin
      cfg_q       <= ref_cfg;
      period_q    <= period;
      cal_start_q <= cal_start;
      cal_abort_q <= cal_abort;
    end
  end

  // ==========================================================================
  // Edge capture
  // ==========================================================================

  logic              edge_valid;
  logic [CODE_W-1:0] edge_code;
  logic [  TB_W-1:0] edge_tb_rise;
  logic [  TB_W-1:0] edge_tb_fall_early;
  logic [  TB_W-1:0] edge_tb_fall_late;
  logic [RATE_W-1:0] edge_rate_rise;
  logic [RATE_W-1:0] edge_rate_fall_early;
  logic [RATE_W-1:0] edge_rate_fall_late;
  logic              edge_fall_seen;
  logic              level;
  logic [  TB_W-1:0] tb_late;

  mtsu_ref_edge u_edge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pps_in              (pps_in),
      .pps_code_in         (pps_code_in),
      .tb                  (tod.tb),
      .rate_tb             (rate_tb),
      .edge_valid          (edge_valid),
      .edge_code           (edge_code),
      .edge_tb_rise        (edge_tb_rise),
      .edge_tb_fall_early  (edge_tb_fall_early),
      .edge_tb_fall_late   (edge_tb_fall_late),
      .edge_rate_rise      (edge_rate_rise),
      .edge_rate_fall_early(edge_rate_fall_early),
      .edge_rate_fall_late (edge_rate_fall_late),
      .edge_fall_seen      (edge_fall_seen),
      .level               (level),
      .tb_late             (tb_late)
  );

  // ==========================================================================
  // Calibration and captured instant
  // ==========================================================================

  logic              open;
  logic [CALF_W-1:0] frac;
  logic              cal_busy;
  logic              cal_valid;
  logic              cal_done;
  logic              capture_valid;
  logic [  TB_W-1:0] capture;

  mtsu_ref_cal u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .cal_start  (cal_start_q),
      .cal_abort  (cal_abort_q),
      .cal_log2   (cfg_q.cal_log2),
      .edge_valid (edge_valid),
      .edge_code  (edge_code),
      .lookup     (open),
      .lookup_code(edge_code),
      .lookup_frac(frac),
      .busy       (cal_busy),
      .valid      (cal_valid),
      .done       (cal_done)
  );

  mtsu_ref_stamp u_stamp (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (open),
      .tb_rise        (edge_tb_rise),
      .tb_fall_early  (edge_tb_fall_early),
      .tb_fall_late   (edge_tb_fall_late),
      .fall_seen      (edge_fall_seen),
      .rate_rise      (edge_rate_rise),
      .rate_fall_early(edge_rate_fall_early),
      .rate_fall_late (edge_rate_fall_late),
      .frac           (frac),
      .capture_valid  (capture_valid),
      .capture        (capture)
  );

  // ==========================================================================
  // Validation and offset
  // ==========================================================================

  logic              accept;
  logic              accept_reanchor;
  logic [  TB_W-1:0] accept_capture;
  logic              anchored;
  logic [ RUN_W-1:0] run;
  logic              missing;
  logic              early;
  logic              glitch;
  logic              conv_done;
  logic [SOFS_W-1:0] conv_offset;
  logic              conv_busy;

  mtsu_ref_valid u_valid (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_q),
      .period         (period_q),
      .cal_busy       (cal_busy),
      .edge_valid     (edge_valid),
      .level          (level),
      .tb_late_ns     (tb_late[TB_W-1:TB_FRAC_W]),
      .tb_ns          (tod.tb[TB_W-1:TB_FRAC_W]),
      .open           (open),
      .capture_valid  (capture_valid),
      .capture        (capture),
      .accept         (accept),
      .accept_reanchor(accept_reanchor),
      .accept_capture (accept_capture),
      .anchored       (anchored),
      .run            (run),
      .missing        (missing),
      .early          (early),
      .glitch         (glitch)
  );

  mtsu_ref_convert u_convert (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (accept),
      .capture(accept_capture),
      .tod    (tod),
      .period (period_q),
      .done   (conv_done),
      .offset (conv_offset),
      .busy   (conv_busy)
  );

  // ==========================================================================
  // PPS sample channel
  // ==========================================================================

  // The accept and reanchor events go out with the sample, so software that
  // takes the interrupt reads the new offset.
  logic              pps_valid_q;
  logic [SOFS_W-1:0] pps_offset_q;
  logic [  TB_W-1:0] pps_tb_q;
  logic [  TB_W-1:0] conv_capture_q;
  logic              conv_reanchor_q;
  logic              accept_evt_q;
  logic              reanchor_evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_valid_q     <= 1'b0;
      pps_offset_q    <= '0;
      pps_tb_q        <= '0;
      conv_capture_q  <= '0;
      conv_reanchor_q <= 1'b0;
      accept_evt_q    <= 1'b0;
      reanchor_evt_q  <= 1'b0;
    end else begin
      accept_evt_q   <= conv_done;
      reanchor_evt_q <= conv_done && conv_reanchor_q;

      if (accept) begin
        conv_capture_q  <= accept_capture;
        conv_reanchor_q <= accept_reanchor;
      end

      if (conv_done) begin
        pps_valid_q  <= 1'b1;
        pps_offset_q <= conv_offset;
        pps_tb_q     <= conv_capture_q;
      end else if (pps_smp_ready) begin
        pps_valid_q <= 1'b0;
      end
    end
  end

  assign pps_smp_valid  = pps_valid_q;
  assign pps_smp.offset = pps_offset_q;
  assign pps_smp.tb     = pps_tb_q;

  // ==========================================================================
  // Mailbox
  // ==========================================================================

  logic mbx_accept;
  logic mbx_reject;
  logic mbx_overwrite;

  mtsu_ref_mbx #(
      .ref_sample_t(ref_sample_t),
      .mbx_req_t   (mbx_req_t)
  ) u_mbx (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (ref_cfg.mbx_en),
      .mbx      (mbx),
      .tb       (tod.tb),
      .smp_valid(mbx_smp_valid),
      .smp      (mbx_smp),
      .smp_ready(mbx_smp_ready),
      .accept   (mbx_accept),
      .reject   (mbx_reject),
      .overwrite(mbx_overwrite)
  );

  // ==========================================================================
  // Status and events
  // ==========================================================================

  always_comb begin
    stat              = '0;
    stat.anchored     = anchored;
    stat.cal_busy     = cal_busy;
    stat.cal_valid    = cal_valid;
    stat.run          = run;
    stat.offset       = pps_offset_q;
    stat.tb           = pps_tb_q;
    stat.code         = edge_code;

    evt               = '0;
    evt.accept        = accept_evt_q;
    evt.missing       = missing;
    evt.early         = early;
    evt.glitch        = glitch;
    evt.reanchor      = reanchor_evt_q;
    evt.mbx_accept    = mbx_accept;
    evt.mbx_reject    = mbx_reject;
    evt.mbx_overwrite = mbx_overwrite;
    evt.cal_done      = cal_done;
  end

  // deadlines run on whole nanoseconds
  logic unused_tod;
  assign unused_tod = ^{tb_late[TB_FRAC_W-1:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pps_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pps_valid_q && !pps_smp_ready |=> pps_valid_q);

  a_pps_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pps_valid_q && !pps_smp_ready && !conv_done |=> $stable(
      {pps_offset_q, pps_tb_q}
  ));

  // accepted pulses are more than one conversion apart
  a_convert_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !conv_busy);

  a_reanchor_with_accept :
  assert property (@(posedge clk) disable iff (!rst_n) evt.reanchor |-> evt.accept);

  a_evt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) evt.accept |=> !evt.accept);
`endif

endmodule
