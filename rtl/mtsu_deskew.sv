// ============================================================================
// mtsu_deskew.sv : lane deskew buffers of one port
// ============================================================================

module mtsu_deskew
  import mtsu_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enable,
    input logic                  fec_mode,
    input logic                  restart,
    input logic [INTERVAL_W-1:0] interval,

    input logic    [LANES-1:0] in_valid,
    input ml_blk_t [LANES-1:0] in_blk,
    input ml_map_t [LANES-1:0] map,

    output logic      out_valid,
    input  logic      out_ready,
    output dsk_word_t out_word,

    output logic     row_valid,
    output fec_row_t row,

    output logic                              aligned,
    output logic                              fault,
    output logic                              perr,
    output logic [PCS_LANES-1:0][DEPTH_W-1:0] skew
);

  localparam int RING_DEPTH = CFG.deskew_depth + RING_SLACK;
  localparam int BANK_DEPTH = SLOTS * RING_DEPTH;
  localparam int ADDR_W = $clog2(BANK_DEPTH);
  localparam int PAR_W = PAYLOAD_W / 8 + 2;
  localparam bit FEC = CFG.fec != 0;

  // Even parity: one bit per payload byte, one over header and marker flag,
  // and one over the tag.
  typedef struct packed {
    logic [PAR_W-1:0] par;
    logic             marker;
    tag_t             tag;
    block_t           blk;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  function automatic logic [PAR_W-1:0] parity(input block_t blk, input logic marker,
                                              input tag_t tag);
    logic [PAR_W-1:0] par;
    for (int b = 0; b < PAYLOAD_W / 8; b++) begin
      par[b] = ^blk.payload[8*b+:8];
    end
    par[PAR_W-2] = ^{blk.hdr, marker};
    par[PAR_W-1] = ^tag;
    return par;
  endfunction

  // ==========================================================================
  // Mode and restart
  // ==========================================================================

  // Mode and restart are registered together, and the rings, the aligner and
  // both readers take the mode one register later, so it changes at the edge
  // that ends their restart cycle. A build without RS-FEC ties the mode low.
  logic mode_d;
  logic mode_in_q;
  logic mode_q;
  logic restart_q;

  assign mode_d = FEC && fec_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_in_q <= 1'b0;
      mode_q    <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      mode_in_q <= mode_d;
      mode_q    <= mode_in_q;
      restart_q <= restart;
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic [LANES-1:0] in_valid_q;
  logic [LANES-1:0] write_q;
  ml_blk_t [LANES-1:0] in_blk_q;
  logic [LANES-1:0] wr_valid;
  logic [LANES-1:0][SLOTS-1:0] mark_wr;

  // A slot number out of range, or other than 0 in RS-FEC mode, is dropped,
  // and so is a block written in a restart. The write enable is decided a
  // cycle ahead from the mode and restart of the write cycle, which keeps the
  // mode's fanout off the occupancy adders.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
      write_q    <= '0;
    end else begin
      in_valid_q <= in_valid;
      for (int l = 0; l < LANES; l++) begin
        write_q[l] <= in_valid[l] && (int'(in_blk[l].slot) < SLOTS)
                      && (!mode_in_q || in_blk[l].slot == '0) && !restart;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (in_valid[l]) begin
        in_blk_q[l] <= in_blk[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      wr_valid[l] = write_q[l];
      for (int s = 0; s < SLOTS; s++) begin
        mark_wr[l][s] = wr_valid[l] && in_blk_q[l].marker && (in_blk_q[l].slot == SLOT_W'(s));
      end
    end
  end

  // ==========================================================================
  // Banks and rings
  // ==========================================================================

  logic                                           align_load;
  logic                                           round_aligned;
  logic                                           row_aligned;
  logic                                           take;
  logic                                           rd_valid;
  logic                                           row_take;
  logic   [SLOT_W-1:0]                            rd_slot;
  logic   [ LANES-1:0][   SLOTS-1:0][DEPTH_W-1:0] occ;
  logic   [ LANES-1:0][   SLOTS-1:0]              nonempty;
  logic   [ LANES-1:0][   SLOTS-1:0]              over;
  logic   [ LANES-1:0][   SLOTS-1:0]              age_ok;
  block_t [ LANES-1:0]                            rd_blk;
  tag_t   [ LANES-1:0]                            rd_tag;
  logic   [ LANES-1:0]                            rd_marker;
  logic   [ LANES-1:0]                            rd_perr;
  logic   [ LANES-1:0][CDEPTH_W-1:0]              chunk_occ;
  logic   [ LANES-1:0]                            chunk_nonempty;

  for (genvar l = 0; l < LANES; l++) begin : g_bank
    logic   [ADDR_W-1:0] waddr;
    logic   [ADDR_W-1:0] raddr;
    entry_t              wr_entry;
    entry_t              rd_entry;

    // The round reader is idle in RS-FEC mode, so its slot select rests at 0
    // and the row reader reads ring 0.
    mtsu_deskew_ring #(
        .CFG(CFG)
    ) u_ring (
        .clk           (clk),
        .rst_n         (rst_n),
        .fec_mode      (mode_q),
        .restart       (restart_q),
        .wr_valid      (wr_valid[l]),
        .wr_slot       (in_blk_q[l].slot),
        .wr_marker     (in_blk_q[l].marker),
        .waddr         (waddr),
        .aligned       (round_aligned),
        .chunk_aligned (row_aligned),
        .load          (align_load),
        .take          (take),
        .chunk_take    (row_take),
        .rd_valid      (rd_valid),
        .rd_slot       (rd_slot),
        .raddr         (raddr),
        .occ           (occ[l]),
        .nonempty      (nonempty[l]),
        .chunk_nonempty(chunk_nonempty[l]),
        .over          (over[l]),
        .age_ok        (age_ok[l]),
        .chunk_occ     (chunk_occ[l])
    );

    assign wr_entry.blk    = in_blk_q[l].blk;
    assign wr_entry.tag    = in_blk_q[l].tag;
    assign wr_entry.marker = in_blk_q[l].marker;
    assign wr_entry.par    = parity(in_blk_q[l].blk, in_blk_q[l].marker, in_blk_q[l].tag);

    mtsu_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (wr_valid[l]),
        .waddr(waddr),
        .wdata(wr_entry),
        .re   (rd_valid || row_take),
        .raddr(raddr),
        .rdata(rd_entry)
    );

    assign rd_blk[l]    = rd_entry.blk;
    assign rd_tag[l]    = rd_entry.tag;
    assign rd_marker[l] = rd_entry.marker;
    assign rd_perr[l]   = |(rd_entry.par ^ parity(rd_entry.blk, rd_entry.marker, rd_entry.tag));
  end

  // ==========================================================================
  // Alignment
  // ==========================================================================

  logic                             round_fault;
  logic [PCS_LANES-1:0][LANE_W-1:0] bank_of;
  logic [PCS_LANES-1:0][SLOT_W-1:0] slot_of;
  logic [FEC_LANES-1:0][LANE_W-1:0] fec_bank_of;

  mtsu_deskew_align #(
      .CFG(CFG)
  ) u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .fec_mode     (mode_q),
      .restart      (restart_q),
      .map          (map),
      .mark_wr      (mark_wr),
      .age_ok       (age_ok),
      .over         (over),
      .round_fault  (round_fault),
      .aligned      (aligned),
      .round_aligned(round_aligned),
      .row_aligned  (row_aligned),
      .load         (align_load),
      .fault        (fault),
      .bank_of      (bank_of),
      .slot_of      (slot_of),
      .fec_bank_of  (fec_bank_of)
  );

  // ==========================================================================
  // Round reader
  // ==========================================================================

  logic                              pcs_fault;
  logic                              pcs_perr;
  logic [PCS_LANES-1:0][DEPTH_W-1:0] pcs_skew;

  mtsu_deskew_reader u_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .aligned    (round_aligned),
      .restart    (restart_q),
      .nonempty   (nonempty),
      .occ        (occ),
      .bank_of    (bank_of),
      .slot_of    (slot_of),
      .take       (take),
      .rd_valid   (rd_valid),
      .rd_slot    (rd_slot),
      .rd_blk     (rd_blk),
      .rd_tag     (rd_tag),
      .rd_marker  (rd_marker),
      .rd_perr    (rd_perr),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_word   (out_word),
      .round_fault(pcs_fault),
      .perr       (pcs_perr),
      .skew       (pcs_skew)
  );

  // ==========================================================================
  // Row reader
  // ==========================================================================

  logic                              row_fault;
  logic                              row_perr;
  logic [FEC_LANES-1:0][DEPTH_W-1:0] row_skew;

  if (FEC) begin : g_rows
    mtsu_deskew_rows u_rows (
        .clk      (clk),
        .rst_n    (rst_n),
        .aligned  (row_aligned),
        .restart  (restart_q),
        .interval (interval),
        .nonempty (chunk_nonempty),
        .occ      (chunk_occ),
        .bank_of  (fec_bank_of),
        .take     (row_take),
        .rd_blk   (rd_blk),
        .rd_tag   (rd_tag),
        .rd_marker(rd_marker),
        .rd_perr  (rd_perr),
        .row_valid(row_valid),
        .row      (row),
        .row_fault(row_fault),
        .perr     (row_perr),
        .skew     (row_skew)
    );
  end else begin : g_no_rows
    assign row_take  = 1'b0;
    assign row_valid = 1'b0;
    assign row       = '0;
    assign row_fault = 1'b0;
    assign row_perr  = 1'b0;
    assign row_skew  = '0;

    logic unused_fec;
    assign unused_fec = ^{interval, chunk_occ, chunk_nonempty, fec_bank_of};
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign round_fault = pcs_fault || row_fault;
  assign perr        = pcs_perr || row_perr;

  always_comb begin
    skew = pcs_skew;
    if (mode_q) begin
      skew = '0;
      for (int x = 0; x < FEC_LANES; x++) begin
        skew[x] = row_skew[x];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CFG.deskew_depth >= 16 && CFG.deskew_depth <= 128)
    else $fatal(1, "deskew depth out of range");
    assert (RING_DEPTH < (1 << DEPTH_W))
    else $fatal(1, "ring occupancy does not fit the depth field");
  end

  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_q[l] |-> int'(in_blk_q[l].slot) < SLOTS);
  end

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !out_valid && !row_valid && !aligned && !fault);
  a_valid_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> aligned && !mode_q);
  a_row_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> aligned && mode_q);
  a_fault_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fault |-> !aligned && !out_valid && !row_valid);
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid && row_take));
  a_restart_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n) restart_q |=> !aligned && !fault);
  a_mode_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> mode_in_q == $past(
      mode_d
  ) && restart_q == $past(
      restart
  ));
  a_mode_with_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && (mode_in_q != mode_q) |-> restart_q);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid || row_take |-> aligned);
`endif

endmodule
