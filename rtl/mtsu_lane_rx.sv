// ============================================================================
// mtsu_lane_rx.sv : lane front end with block lock and tags
// ============================================================================

module mtsu_lane_rx
  import mtsu_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // kept so every unit of the port takes the same build struct
  parameter cfg_t CFG = CFG_DEFAULT
  // verilator lint_on UNUSEDPARAM
) (
  input  logic               lane_clk,
  // verilator lint_off SYNCASYNCNET
  // reset input, only ever released through mtsu_rst_sync
  input  logic               lane_rst_n,
  // verilator lint_on SYNCASYNCNET
  input  logic               lane_valid,
  input  logic [  SER_W-1:0] lane_data,
  output logic [CYCLE_W-1:0] lane_gray,

  input  logic                              clk,
  input  logic                              rst_n,
  input  lane_cfg_t                         lane_cfg,
  output logic                              blk_valid,
  output lane_blk_t                         blk,
  output logic      [SLOTS-1:0]             blk_lock,
  output logic      [SLOTS-1:0][HCNT_W-1:0] hdr_err
);

  localparam int FIFO_DEPTH = 8;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);

  // ==========================================================================
  // Resets
  // ==========================================================================

  // The crossing logic (FIFO, settings handshake, status synchronizers) is
  // held in reset by either domain's reset, on both sides, so that neither
  // half runs against a pointer or toggle that the other half has cleared.
  logic lane_side_rst_n;
  // verilator lint_off SYNCASYNCNET
  // reset input, only ever released through mtsu_rst_sync
  logic link_rst_n;
  // verilator lint_on SYNCASYNCNET
  logic link_lane_rst_n;
  logic link_core_rst_n;

  assign link_rst_n = rst_n & lane_rst_n;

  mtsu_rst_sync u_lane_rst_sync (
    .clk       (lane_clk),
    .rst_n     (lane_rst_n),
    .rst_n_sync(lane_side_rst_n)
  );

  mtsu_rst_sync u_link_lane_rst_sync (
    .clk       (lane_clk),
    .rst_n     (link_rst_n),
    .rst_n_sync(link_lane_rst_n)
  );

  mtsu_rst_sync u_link_core_rst_sync (
    .clk       (clk),
    .rst_n     (link_rst_n),
    .rst_n_sync(link_core_rst_n)
  );

  // ==========================================================================
  // Lane word capture and cycle counter
  // ==========================================================================

  logic [  SER_W-1:0] word_q;
  logic               word_valid_q;
  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] cycle_next;
  logic [CYCLE_W-1:0] gray_q;

  assign cycle_next = cycle_q + 1'b1;

  always_ff @(posedge lane_clk) begin
    word_q <= lane_data;
  end

  always_ff @(posedge lane_clk or negedge lane_side_rst_n) begin
    if (!lane_side_rst_n) begin
      word_valid_q <= 1'b0;
      cycle_q      <= '0;
      gray_q       <= '0;
    end else begin
      word_valid_q <= lane_valid;
      cycle_q      <= cycle_next;
      gray_q       <= bin2gray(cycle_next);
    end
  end

  assign lane_gray = gray_q;

  // ==========================================================================
  // Settings handshake, core side
  // ==========================================================================

  lane_cfg_t cfg_hold_q;
  logic      req_q;
  logic      sent_q;
  logic      ack_q;
  logic      ack_core;
  logic      cfg_idle;

  assign cfg_idle = (req_q == ack_core);

  mtsu_sync u_sync_ack (
    .clk  (clk),
    .rst_n(link_core_rst_n),
    .d    (ack_q),
    .q    (ack_core)
  );

  // Resend after every reset, because the lane side may still hold the
  // settings of an earlier core session.
  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      cfg_hold_q <= LANE_CFG_DEFAULT;
      req_q      <= 1'b0;
      sent_q     <= 1'b0;
    end else if (cfg_idle && (!sent_q || lane_cfg != cfg_hold_q)) begin
      cfg_hold_q <= lane_cfg;
      req_q      <= !req_q;
      sent_q     <= 1'b1;
    end
  end

  // ==========================================================================
  // Settings handshake, lane side
  // ==========================================================================

  logic                   req_lane;
  logic      [SLOT_W-1:0] slot;
  logic                   pend_q;
  lane_cfg_t              cfg_pend_q;
  lane_cfg_t              cfg_act_q;
  logic                   window_end;
  logic                   take;

  mtsu_sync u_sync_req (
    .clk  (lane_clk),
    .rst_n(link_lane_rst_n),
    .d    (req_q),
    .q    (req_lane)
  );

  assign take       = (req_lane != ack_q);
  assign window_end = (slot == LAST_SLOT);

  always_ff @(posedge lane_clk or negedge link_lane_rst_n) begin
    if (!link_lane_rst_n) begin
      ack_q      <= 1'b0;
      pend_q     <= 1'b0;
      cfg_pend_q <= LANE_CFG_DEFAULT;
    end else begin
      // cfg_hold_q has been stable since the request toggled, so it is
      // sampled here without a synchronizer
      if (take) begin
        ack_q      <= req_lane;
        pend_q     <= 1'b1;
        cfg_pend_q <= cfg_hold_q;
      end else if (window_end) begin
        pend_q <= 1'b0;
      end
    end
  end

  // apply between two windows, a header boundary for every slot
  always_ff @(posedge lane_clk or negedge lane_side_rst_n) begin
    if (!lane_side_rst_n) begin
      cfg_act_q <= LANE_CFG_DEFAULT;
    end else if (pend_q && window_end) begin
      cfg_act_q <= cfg_pend_q;
    end
  end

  // ==========================================================================
  // Demultiplexer and gearbox
  // ==========================================================================

  logic                                slot_valid;
  logic      [  SER_W-1:0]             slot_word;
  logic      [CYCLE_W-1:0]             prev_first;
  logic      [CYCLE_W-1:0]             prev2_first;
  logic                                gb_valid;
  lane_blk_t                           gb_blk;
  logic      [  SLOTS-1:0]             gb_lock;
  logic      [  SLOTS-1:0][HCNT_W-1:0] gb_err_gray;

  mtsu_lane_demux u_demux (
    .clk        (lane_clk),
    .rst_n      (lane_side_rst_n),
    .word_valid (word_valid_q),
    .word       (word_q),
    .word_cycle (cycle_q),
    .slot       (slot),
    .slot_valid (slot_valid),
    .slot_word  (slot_word),
    .prev_first (prev_first),
    .prev2_first(prev2_first)
  );

  mtsu_lane_gearbox u_gearbox (
    .clk        (lane_clk),
    .rst_n      (lane_side_rst_n),
    .lane_cfg   (cfg_act_q),
    .slot       (slot),
    .slot_valid (slot_valid),
    .slot_word  (slot_word),
    .prev_first (prev_first),
    .prev2_first(prev2_first),
    .out_valid  (gb_valid),
    .out_blk    (gb_blk),
    .lock       (gb_lock),
    .err_gray   (gb_err_gray)
  );

  // ==========================================================================
  // Block crossing
  // ==========================================================================

  logic      fifo_full;
  logic      fifo_valid;
  lane_blk_t fifo_blk;
  logic      blk_valid_q;
  lane_blk_t blk_q;

  mtsu_cdc_fifo #(
    .WIDTH($bits(lane_blk_t)),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .wclk  (lane_clk),
    .wrst_n(link_lane_rst_n),
    .wvalid(gb_valid),
    .wdata (gb_blk),
    .wfull (fifo_full),
    .rclk  (clk),
    .rrst_n(link_core_rst_n),
    .rvalid(fifo_valid),
    .rready(1'b1),
    .rdata (fifo_blk)
  );

  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      blk_valid_q <= 1'b0;
    end else begin
      blk_valid_q <= fifo_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_valid) begin
      blk_q <= fifo_blk;
    end
  end

  assign blk_valid = blk_valid_q;
  assign blk       = blk_q;

  // ==========================================================================
  // Status crossing
  // ==========================================================================

  logic [SLOTS-1:0][HCNT_W-1:0] err_gray_core;
  logic [SLOTS-1:0][HCNT_W-1:0] hdr_err_q;

  mtsu_sync #(
    .WIDTH(SLOTS)
  ) u_sync_lock (
    .clk  (clk),
    .rst_n(link_core_rst_n),
    .d    (gb_lock),
    .q    (blk_lock)
  );

  mtsu_sync #(
    .WIDTH(SLOTS * HCNT_W)
  ) u_sync_err (
    .clk  (clk),
    .rst_n(link_core_rst_n),
    .d    (gb_err_gray),
    .q    (err_gray_core)
  );

  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      hdr_err_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        hdr_err_q[s] <= gray2bin(err_gray_core[s]);
      end
    end
  end

  assign hdr_err = hdr_err_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_fifo_room: assert property (@(posedge lane_clk) disable iff (!link_lane_rst_n || !lane_rst_n)
    gb_valid |-> !fifo_full);
  a_gray_step: assert property (@(posedge lane_clk) disable iff (!lane_side_rst_n)
    $past(lane_side_rst_n) |-> $countones(gray_q ^ $past(gray_q)) == 1);
  a_cfg_stable: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    !cfg_idle |=> $stable(cfg_hold_q));
  a_req_toggle: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    $changed(req_q) |-> $past(cfg_idle));
  a_take_once: assert property (@(posedge lane_clk) disable iff (!link_lane_rst_n || !lane_rst_n)
    take |=> !take);
  a_blk_known: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    blk_valid |-> !$isunknown(blk));
  a_no_blk_in_reset: assert property (@(posedge clk)
    !rst_n |=> !blk_valid);
  // verilog_format: on
`endif

endmodule
