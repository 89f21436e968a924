// ============================================================================
// mtsu_lane_rx.sv : lane front end with block lock and tags
// ============================================================================

module mtsu_lane_rx
  import mtsu_pkg::*;
#(
  parameter cfg_t CFG = CFG_DEFAULT
) (
  input  logic               lane_clk,
  // verilator lint_off SYNCASYNCNET
  // reset input, only ever released through mtsu_rst_sync
  input  logic               lane_rst_n,
  // verilator lint_on SYNCASYNCNET
  input  logic               lane_valid,
  input  logic [  SER_W-1:0] lane_data,
  output logic [CYCLE_W-1:0] lane_gray,

  input  logic                                    clk,
  input  logic                                    rst_n,
  input  lane_cfg_t                               lane_cfg,
  input  logic                                    fec_mode,
  input  logic                                    restart,
  input  logic      [FEC_LANES-1:0][MARKER_W-1:0] fec_marker,
  input  logic                                    fec_restart,
  output logic                                    fec_mode_seen,
  output logic                                    blk_valid,
  output lane_blk_t                               blk,
  output logic      [    SLOTS-1:0]               blk_lock,
  output logic      [    SLOTS-1:0][  HCNT_W-1:0] hdr_err
);

  localparam int FIFO_DEPTH = 8;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam bit FEC_BUILD = (CFG.fec != 0);

  // lane settings and the FEC mode cross as one word
  typedef struct packed {
    lane_cfg_t                          cfg;
    logic                               fec_mode;
    logic [FEC_LANES-1:0][MARKER_W-1:0] fec_marker;
  } lane_set_t;

  localparam lane_set_t SET_DEFAULT = '{cfg: LANE_CFG_DEFAULT, fec_mode: 1'b0, fec_marker: '0};

  // the part applied at a window end
  typedef struct packed {
    lane_cfg_t cfg;
    logic      fec_mode;
  } lane_act_t;

  localparam lane_act_t ACT_DEFAULT = '{cfg: LANE_CFG_DEFAULT, fec_mode: 1'b0};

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

  lane_set_t set_in;
  lane_set_t cfg_hold_q;
  logic      restart_hold_q;
  logic      restart_wait_q;
  logic      epoch_core_q;
  logic      mode_core;
  logic      mode_seen_q;
  logic      req_q;
  logic      sent_q;
  logic      ack_q;
  logic      ack_core;
  logic      cfg_idle;
  logic      restart_due;
  logic      send;

  assign mode_core         = FEC_BUILD && fec_mode;
  assign set_in.cfg        = lane_cfg;
  assign set_in.fec_mode   = mode_core;
  assign set_in.fec_marker = FEC_BUILD ? fec_marker : '0;
  assign cfg_idle          = (req_q == ack_core);
  assign restart_due       = restart || restart_wait_q;
  assign send              = cfg_idle && (!sent_q || restart_due || set_in != cfg_hold_q);

  mtsu_sync u_sync_ack (
    .clk  (clk),
    .rst_n(link_core_rst_n),
    .d    (ack_q),
    .q    (ack_core)
  );

  // Resend after every reset, because the lane side may still hold the
  // settings of an earlier core session. A restart that meets a request in
  // flight waits for the acknowledge and then goes out with the settings of
  // that cycle, so the lane always ends on the last setting.
  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      cfg_hold_q     <= SET_DEFAULT;
      restart_hold_q <= 1'b0;
      restart_wait_q <= 1'b0;
      epoch_core_q   <= 1'b0;
      req_q          <= 1'b0;
      sent_q         <= 1'b0;
    end else begin
      if (send) begin
        cfg_hold_q     <= set_in;
        restart_hold_q <= restart_due;
        epoch_core_q   <= epoch_core_q ^ restart_due;
        req_q          <= !req_q;
        sent_q         <= 1'b1;
      end
      restart_wait_q <= restart_due && !send;
    end
  end

  // the lane acknowledges only once the held settings are applied
  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      mode_seen_q <= 1'b0;
    end else if (cfg_idle && sent_q) begin
      mode_seen_q <= cfg_hold_q.fec_mode;
    end
  end

  assign fec_mode_seen = mode_seen_q;

  // ==========================================================================
  // Settings handshake, lane side
  // ==========================================================================

  logic                   req_lane;
  logic      [SLOT_W-1:0] slot;
  logic                   pend_q;
  logic                   restart_pend_q;
  logic                   epoch_q;
  lane_act_t              cfg_pend_q;
  lane_act_t              cfg_act_q;
  logic                   window_end;
  logic                   take;
  logic                   apply;
  logic                   restart_apply;
  logic                   pcs_clear;
  logic                   fec_act;

  mtsu_sync u_sync_req (
    .clk  (lane_clk),
    .rst_n(link_lane_rst_n),
    .d    (req_q),
    .q    (req_lane)
  );

  assign take          = (req_lane != ack_q) && !pend_q;
  assign window_end    = (slot == LAST_SLOT);
  assign apply         = pend_q && window_end;
  assign restart_apply = apply && restart_pend_q;
  assign fec_act       = FEC_BUILD && cfg_act_q.fec_mode;

  // The block gearbox is idle in RS-FEC mode, so clearing it at every apply
  // in that mode only matters on entry, where it drops PCS lock at once.
  assign pcs_clear     = apply && cfg_pend_q.fec_mode;

  always_ff @(posedge lane_clk or negedge link_lane_rst_n) begin
    if (!link_lane_rst_n) begin
      ack_q          <= 1'b0;
      pend_q         <= 1'b0;
      restart_pend_q <= 1'b0;
      epoch_q        <= 1'b0;
      cfg_pend_q     <= ACT_DEFAULT;
    end else begin
      // cfg_hold_q and restart_hold_q have been stable since the request
      // toggled, so they are sampled here without a synchronizer
      if (take) begin
        pend_q              <= 1'b1;
        restart_pend_q      <= restart_hold_q;
        cfg_pend_q.cfg      <= cfg_hold_q.cfg;
        cfg_pend_q.fec_mode <= cfg_hold_q.fec_mode;
      end else if (apply) begin
        ack_q          <= !ack_q;
        pend_q         <= 1'b0;
        restart_pend_q <= 1'b0;
        epoch_q        <= epoch_q ^ restart_pend_q;
      end
    end
  end

  // apply between two windows, a header boundary for every slot
  always_ff @(posedge lane_clk or negedge lane_side_rst_n) begin
    if (!lane_side_rst_n) begin
      cfg_act_q <= ACT_DEFAULT;
    end else if (apply) begin
      cfg_act_q <= cfg_pend_q;
    end
  end

  // ==========================================================================
  // Search request crossing
  // ==========================================================================

  // Pulses that arrive while a request is in flight are merged into one
  // more request, so every pulse is followed by a new search in the lane.
  logic search_req_q;
  logic search_pend_q;
  logic search_ack_q;
  logic search_ack_core;
  logic search_req_lane;
  logic search_idle;
  logic search_again;

  assign search_idle  = (search_req_q == search_ack_core);
  assign search_again = (search_req_lane != search_ack_q);

  mtsu_sync u_sync_search_ack (
    .clk  (clk),
    .rst_n(link_core_rst_n),
    .d    (search_ack_q),
    .q    (search_ack_core)
  );

  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      search_req_q  <= 1'b0;
      search_pend_q <= 1'b0;
    end else if (search_idle && (search_pend_q || fec_restart)) begin
      search_req_q  <= !search_req_q;
      search_pend_q <= 1'b0;
    end else if (fec_restart) begin
      search_pend_q <= 1'b1;
    end
  end

  mtsu_sync u_sync_search_req (
    .clk  (lane_clk),
    .rst_n(link_lane_rst_n),
    .d    (search_req_q),
    .q    (search_req_lane)
  );

  always_ff @(posedge lane_clk or negedge link_lane_rst_n) begin
    if (!link_lane_rst_n) begin
      search_ack_q <= 1'b0;
    end else begin
      search_ack_q <= search_req_lane;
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

  // The PCS gearbox sees invalid windows in RS-FEC mode, which holds every
  // slot in its reset state.
  mtsu_lane_gearbox u_gearbox (
    .clk        (lane_clk),
    .rst_n      (lane_side_rst_n),
    .clear      (pcs_clear),
    .lane_cfg   (cfg_act_q.cfg),
    .slot       (slot),
    .slot_valid (slot_valid && !fec_act),
    .slot_word  (slot_word),
    .prev_first (prev_first),
    .prev2_first(prev2_first),
    .out_valid  (gb_valid),
    .out_blk    (gb_blk),
    .lock       (gb_lock),
    .err_gray   (gb_err_gray)
  );

  // ==========================================================================
  // FEC lane lock and chunk gearbox
  // ==========================================================================

  logic      fec_valid;
  lane_blk_t fec_blk;
  logic      fec_lock;

  if (FEC_BUILD) begin : g_fec
    logic [FEC_LANES-1:0][MARKER_W-1:0] marker_q;
    logic                               found;
    logic [ BITOFS_W-1:0]               found_pos;
    logic                               search_valid;
    logic [    SER_W-1:0]               search_word;
    logic [  CYCLE_W-1:0]               search_cycle;

    mtsu_lane_fec_search u_search (
      .clk       (lane_clk),
      .rst_n     (lane_side_rst_n),
      .enable    (fec_act),
      .marker    (marker_q),
      .word_valid(word_valid_q),
      .word      (word_q),
      .word_cycle(cycle_q),
      .out_valid (search_valid),
      .out_word  (search_word),
      .out_cycle (search_cycle),
      .found     (found),
      .found_pos (found_pos)
    );

    // The marker table is taken at once, because a change between two
    // window ends only moves what the search looks for.
    always_ff @(posedge lane_clk or negedge lane_side_rst_n) begin
      if (!lane_side_rst_n) begin
        marker_q <= '0;
      end else if (take) begin
        marker_q <= cfg_hold_q.fec_marker;
      end
    end

    mtsu_lane_fec_gearbox u_chunk (
      .clk      (lane_clk),
      .rst_n    (lane_side_rst_n),
      .clear    (!fec_act || restart_apply || search_again),
      .in_valid (search_valid),
      .in_word  (search_word),
      .in_cycle (search_cycle),
      .found    (found),
      .found_pos(found_pos),
      .out_valid(fec_valid),
      .out_blk  (fec_blk),
      .lock     (fec_lock)
    );
  end else begin : g_no_fec
    assign fec_valid = 1'b0;
    assign fec_blk   = '0;
    assign fec_lock  = 1'b0;
  end

  // ==========================================================================
  // Block crossing
  // ==========================================================================

  // Every entry carries the mode and restart epoch it was formed in. The
  // core side drops entries of another mode or epoch, and every entry from a
  // restart pulse on until the restart has been sent, so nothing formed
  // before the lane applied a restart is delivered after it.
  typedef struct packed {
    logic      fec;
    logic      epoch;
    lane_blk_t blk;
  } fifo_word_t;

  logic       fifo_wvalid;
  fifo_word_t fifo_wdata;
  logic       fifo_full;
  logic       fifo_valid;
  fifo_word_t fifo_rdata;
  logic       blk_valid_q;
  lane_blk_t  blk_q;

  assign fifo_wvalid      = fec_act ? fec_valid : gb_valid;
  assign fifo_wdata.fec   = fec_act;
  assign fifo_wdata.epoch = epoch_q;
  assign fifo_wdata.blk   = fec_act ? fec_blk : gb_blk;

  mtsu_cdc_fifo #(
    .WIDTH($bits(fifo_word_t)),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .wclk  (lane_clk),
    .wrst_n(link_lane_rst_n),
    .wvalid(fifo_wvalid),
    .wdata (fifo_wdata),
    .wfull (fifo_full),
    .rclk  (clk),
    .rrst_n(link_core_rst_n),
    .rvalid(fifo_valid),
    .rready(1'b1),
    .rdata (fifo_rdata)
  );

  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      blk_valid_q <= 1'b0;
    end else begin
      blk_valid_q <= fifo_valid && (fifo_rdata.fec == mode_core) &&
        (fifo_rdata.epoch == epoch_core_q) && !restart_due;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_valid) begin
      blk_q <= fifo_rdata.blk;
    end
  end

  assign blk_valid = blk_valid_q;
  assign blk       = blk_q;

  // ==========================================================================
  // Status crossing
  // ==========================================================================

  logic [SLOTS-1:0][HCNT_W-1:0] err_gray_core;
  logic [SLOTS-1:0][HCNT_W-1:0] hdr_err_q;
  logic [SLOTS-1:0]             lock_lane;

  // Both lock sources are registers cleared on entry to the other mode and
  // held clear in it, so the OR cannot glitch.
  assign lock_lane = gb_lock | SLOTS'(fec_lock);

  mtsu_sync #(
    .WIDTH(SLOTS)
  ) u_sync_lock (
    .clk  (clk),
    .rst_n(link_core_rst_n),
    .d    (lock_lane),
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
        hdr_err_q[s] <= mode_core ? '0 : gray2bin(err_gray_core[s]);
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
    fifo_wvalid |-> !fifo_full);
  a_one_lock_source: assert property (@(posedge lane_clk) disable iff (!lane_side_rst_n)
    !(fec_lock && (gb_lock != '0)));
  a_fec_lock_mode: assert property (@(posedge lane_clk) disable iff (!lane_side_rst_n)
    fec_lock |-> fec_act);
  a_search_once: assert property (@(posedge lane_clk) disable iff (!link_lane_rst_n || !lane_rst_n)
    search_again |=> !search_again);
  a_search_toggle: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    $changed(search_req_q) |-> $past(search_idle));
  a_restart_kept: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    restart && !send |=> restart_wait_q);
  a_restart_sent: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    restart_wait_q && cfg_idle |-> send);
  a_restart_held: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    send |=> restart_hold_q == $past(restart_due));
  a_restart_apply_once: assert property (@(posedge lane_clk) disable iff (!link_lane_rst_n || !lane_rst_n)
    restart_apply |=> !restart_apply);
  a_pend_in_flight: assert property (@(posedge lane_clk) disable iff (!link_lane_rst_n || !lane_rst_n)
    pend_q |-> req_lane != ack_q);
  a_mode_seen: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    cfg_idle && sent_q |=> fec_mode_seen == $past(cfg_hold_q.fec_mode));
  a_gray_step: assert property (@(posedge lane_clk) disable iff (!lane_side_rst_n)
    $past(lane_side_rst_n) |-> $countones(gray_q ^ $past(gray_q)) == 1);
  a_cfg_stable: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    !cfg_idle |=> $stable(cfg_hold_q));
  a_req_toggle: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    $changed(req_q) |-> $past(cfg_idle));
  a_take_once: assert property (@(posedge lane_clk) disable iff (!link_lane_rst_n || !lane_rst_n)
    take |=> !take);
  a_restart_cut: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    restart |=> !blk_valid);
  a_blk_known: assert property (@(posedge clk) disable iff (!link_core_rst_n || !rst_n)
    blk_valid |-> !$isunknown(blk));
  a_no_blk_in_reset: assert property (@(posedge clk)
    !rst_n |=> !blk_valid);
  // verilog_format: on
`endif

endmodule
