// ============================================================================
// mtsu_deskew_ring.sv : ring pointers and occupancy of one bank
// ============================================================================

module mtsu_deskew_ring
  import mtsu_pkg::*;
#(
    parameter  cfg_t CFG        = CFG_DEFAULT,
    localparam int   RING_DEPTH = CFG.deskew_depth + RING_SLACK,
    localparam int   BANK_DEPTH = SLOTS * RING_DEPTH,
    localparam int   ADDR_W     = $clog2(BANK_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic fec_mode,
    input logic restart,

    input  logic              wr_valid,
    input  logic [SLOT_W-1:0] wr_slot,
    input  logic              wr_marker,
    output logic [ADDR_W-1:0] waddr,

    input  logic              aligned,
    input  logic              chunk_aligned,
    input  logic              load,
    input  logic              take,
    input  logic              chunk_take,
    input  logic              rd_valid,
    input  logic [SLOT_W-1:0] rd_slot,
    output logic [ADDR_W-1:0] raddr,

    output logic [   SLOTS-1:0][DEPTH_W-1:0] occ,
    output logic [   SLOTS-1:0]              nonempty,
    output logic                             chunk_nonempty,
    output logic [   SLOTS-1:0]              over,
    output logic [   SLOTS-1:0]              age_ok,
    output logic [CDEPTH_W-1:0]              chunk_occ
);

  localparam bit FEC = CFG.fec != 0;
  localparam int LIMIT = CFG.deskew_depth + FAULT_MARGIN;
  localparam int CHUNK_LIMIT = SLOTS * LIMIT;
  localparam logic [ADDR_W-1:0] BANK_LAST = ADDR_W'(BANK_DEPTH - 1);
  localparam logic [CDEPTH_W-1:0] CHUNK_AGE_NONE = '1;
  localparam int SLOT_SPAN = 2 ** SLOT_W;
  localparam logic [DEPTH_W-1:0] AGE_NONE = '1;

  function automatic logic [ADDR_W-1:0] ring_base(input int slot);
    return ADDR_W'(slot * RING_DEPTH);
  endfunction

  function automatic logic [ADDR_W-1:0] ring_last(input int slot);
    return ADDR_W'(slot * RING_DEPTH + RING_DEPTH - 1);
  endfunction

  // In RS-FEC mode ring 0 spans the whole bank.
  logic [SLOTS-1:0][ADDR_W-1:0] last;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      last[s] = ring_last(s);
    end
    if (fec_mode) begin
      last[0] = BANK_LAST;
    end
  end

  // ==========================================================================
  // Ring state
  // ==========================================================================

  logic [SLOTS-1:0][ ADDR_W-1:0] wr_ptr_q;
  logic [SLOTS-1:0][ ADDR_W-1:0] rd_ptr_q;
  logic [SLOTS-1:0][ ADDR_W-1:0] mark_pos_q;
  logic [SLOTS-1:0][DEPTH_W-1:0] age_q;
  logic [SLOTS-1:0][DEPTH_W-1:0] occ_q;
  logic [SLOTS-1:0]              nonempty_q;
  logic [SLOTS-1:0]              over_q;
  logic [SLOTS-1:0]              age_ok_q;

  logic [SLOTS-1:0][ ADDR_W-1:0] mark_pos_d;
  logic [SLOTS-1:0][DEPTH_W-1:0] age_d;
  logic [SLOTS-1:0][DEPTH_W-1:0] occ_keep;
  logic [SLOTS-1:0][DEPTH_W-1:0] occ_take;
  logic [SLOTS-1:0][DEPTH_W-1:0] occ_d;
  logic [SLOTS-1:0]              nonempty_d;
  logic [SLOTS-1:0]              over_d;
  logic [SLOTS-1:0]              wr_hit;

  // Pointers are padded to the slot number's range, so no read passes their
  // end. The RAM address then stays inside the bank for any slot number.
  always_comb begin
    logic [SLOT_SPAN-1:0][ADDR_W-1:0] wr_ptr_pad;
    logic [SLOT_SPAN-1:0][ADDR_W-1:0] rd_ptr_pad;

    wr_ptr_pad = {{((SLOT_SPAN - SLOTS) * ADDR_W) {1'b0}}, wr_ptr_q};
    rd_ptr_pad = {{((SLOT_SPAN - SLOTS) * ADDR_W) {1'b0}}, rd_ptr_q};
    waddr      = wr_ptr_pad[wr_slot];
    raddr      = rd_ptr_pad[rd_slot];
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  // Slot occupancies rest at zero in RS-FEC mode. The slot take and aligned
  // flag come from the round reader's side, which is idle in that mode.
  logic slot_load;

  assign slot_load = load && !fec_mode;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      wr_hit[s]     = wr_valid && (wr_slot == SLOT_W'(s));

      // latest marker
      mark_pos_d[s] = mark_pos_q[s];
      age_d[s]      = age_q[s];
      if (wr_hit[s] && wr_marker) begin
        mark_pos_d[s] = wr_ptr_q[s];
        age_d[s]      = DEPTH_W'(1);
      end else if (wr_hit[s] && age_q[s] != AGE_NONE) begin
        age_d[s] = age_q[s] + 1'b1;
      end

      // occupancy without and with a take
      if (slot_load) begin
        occ_keep[s] = age_d[s];
        occ_take[s] = age_d[s];
      end else if (!aligned) begin
        occ_keep[s] = '0;
        occ_take[s] = '0;
      end else begin
        occ_keep[s] = occ_q[s] + DEPTH_W'(wr_hit[s]);
        occ_take[s] = occ_q[s] + DEPTH_W'(wr_hit[s]) - 1'b1;
      end
    end
  end

  // The take decision depends on out_ready, which arrives late, so both
  // occupancy results and their flags are formed ahead and selected last.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      if (take) begin
        occ_d[s]      = occ_take[s];
        nonempty_d[s] = (occ_take[s] != '0);
        over_d[s]     = (int'(occ_take[s]) > LIMIT);
      end else begin
        occ_d[s]      = occ_keep[s];
        nonempty_d[s] = (occ_keep[s] != '0);
        over_d[s]     = (int'(occ_keep[s]) > LIMIT);
      end
    end
  end

  // Slot 0 is read only in the cycle that takes a round, so its pointer
  // steps on the take itself and keeps the late take off the slot decode.
  logic [SLOTS-1:0] rd_step;

  always_comb begin
    rd_step[0] = take || chunk_take;
    for (int s = 1; s < SLOTS; s++) begin
      rd_step[s] = rd_valid && (rd_slot == SLOT_W'(s));
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        wr_ptr_q[s]   <= ring_base(s);
        rd_ptr_q[s]   <= ring_base(s);
        mark_pos_q[s] <= ring_base(s);
      end
      age_q      <= {SLOTS{AGE_NONE}};
      occ_q      <= '0;
      nonempty_q <= '0;
      over_q     <= '0;
      age_ok_q   <= '0;
    end else begin
      // A restart returns ring 0's write pointer into the ring of the new
      // mode. Nothing else needs clearing, because no ring aligns before it
      // has written a marker after the restart.
      for (int s = 0; s < SLOTS; s++) begin
        if (s == 0 && restart) begin
          wr_ptr_q[s] <= ring_base(s);
        end else if (wr_hit[s]) begin
          wr_ptr_q[s] <= (wr_ptr_q[s] == last[s]) ? ring_base(s) : wr_ptr_q[s] + 1'b1;
        end

        if (load) begin
          rd_ptr_q[s] <= mark_pos_d[s];
        end else if (rd_step[s]) begin
          rd_ptr_q[s] <= (rd_ptr_q[s] == last[s]) ? ring_base(s) : rd_ptr_q[s] + 1'b1;
        end

        age_ok_q[s] <= (int'(age_d[s]) <= LIMIT);
      end
      nonempty_q <= nonempty_d;
      over_q     <= over_d;
      mark_pos_q <= mark_pos_d;
      age_q      <= age_d;
      occ_q      <= occ_d;
    end
  end

  // ==========================================================================
  // Chunk ring of RS-FEC mode
  // ==========================================================================

  logic fec_over;
  logic fec_age_ok;

  if (FEC) begin : g_fec
    logic [CDEPTH_W-1:0] chunk_age_q;
    logic [CDEPTH_W-1:0] chunk_occ_q;
    logic                chunk_nonempty_q;
    logic                chunk_over_q;
    logic                chunk_age_ok_q;

    logic [CDEPTH_W-1:0] chunk_age_d;
    logic [CDEPTH_W-1:0] chunk_occ_keep;
    logic [CDEPTH_W-1:0] chunk_occ_take;
    logic [CDEPTH_W-1:0] chunk_occ_d;
    logic                chunk_nonempty_d;
    logic                chunk_over_d;

    // same steps as the slot rings, on ring 0 with chunk counts
    always_comb begin
      chunk_age_d = chunk_age_q;
      if (wr_hit[0] && wr_marker) begin
        chunk_age_d = CDEPTH_W'(1);
      end else if (wr_hit[0] && chunk_age_q != CHUNK_AGE_NONE) begin
        chunk_age_d = chunk_age_q + 1'b1;
      end

      if (load) begin
        chunk_occ_keep = chunk_age_d;
        chunk_occ_take = chunk_age_d;
      end else if (!chunk_aligned) begin
        chunk_occ_keep = '0;
        chunk_occ_take = '0;
      end else begin
        chunk_occ_keep = chunk_occ_q + CDEPTH_W'(wr_hit[0]);
        chunk_occ_take = chunk_occ_q + CDEPTH_W'(wr_hit[0]) - 1'b1;
      end
      if (chunk_take) begin
        chunk_occ_d      = chunk_occ_take;
        chunk_nonempty_d = (chunk_occ_take != '0);
        chunk_over_d     = (int'(chunk_occ_take) > CHUNK_LIMIT);
      end else begin
        chunk_occ_d      = chunk_occ_keep;
        chunk_nonempty_d = (chunk_occ_keep != '0);
        chunk_over_d     = (int'(chunk_occ_keep) > CHUNK_LIMIT);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chunk_age_q      <= CHUNK_AGE_NONE;
        chunk_occ_q      <= '0;
        chunk_nonempty_q <= 1'b0;
        chunk_over_q     <= 1'b0;
        chunk_age_ok_q   <= 1'b0;
      end else if (restart || !fec_mode) begin
        chunk_age_q      <= CHUNK_AGE_NONE;
        chunk_occ_q      <= '0;
        chunk_nonempty_q <= 1'b0;
        chunk_over_q     <= 1'b0;
        chunk_age_ok_q   <= 1'b0;
      end else begin
        chunk_age_q      <= chunk_age_d;
        chunk_occ_q      <= chunk_occ_d;
        chunk_nonempty_q <= chunk_nonempty_d;
        chunk_over_q     <= chunk_over_d;
        chunk_age_ok_q   <= (int'(chunk_age_d) <= CHUNK_LIMIT);
      end
    end

    assign chunk_nonempty = chunk_nonempty_q;
    assign fec_over       = chunk_over_q;
    assign fec_age_ok     = chunk_age_ok_q;
    assign chunk_occ      = chunk_occ_q;
  end else begin : g_no_fec
    assign chunk_nonempty = 1'b0;
    assign fec_over       = 1'b0;
    assign fec_age_ok     = 1'b0;
    assign chunk_occ      = '0;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // In RS-FEC mode slot 0 reports the chunk ring toward the aligner, which
  // masks the other slots. The readers take their own flags.
  always_comb begin
    occ      = occ_q;
    nonempty = nonempty_q;
    over     = over_q;
    age_ok   = age_ok_q;
    if (fec_mode) begin
      over[0]   = fec_over;
      age_ok[0] = fec_age_ok;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> int'(wr_slot) < SLOTS);
  if (FEC) begin : g_fec_check
    a_chunk_occ_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(chunk_occ) <= BANK_DEPTH);
    a_chunk_take :
    assert property (@(posedge clk) disable iff (!rst_n) chunk_take |-> fec_mode && chunk_nonempty);
  end

  a_fec_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fec_mode && wr_valid |-> wr_slot == '0);
  a_rd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> int'(rd_slot) < SLOTS);
  a_slot0_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_slot == '0 |-> take);
  a_take_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !fec_mode && &nonempty_q);
  a_load_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !aligned && !chunk_aligned);

  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    a_occ_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(occ_q[s]) <= RING_DEPTH);
    a_wr_ptr_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wr_ptr_q[s]) >= int'(ring_base(
        s
    )) && wr_ptr_q[s] <= last[s]);
    a_rd_ptr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      aligned || chunk_aligned |-> int'(rd_ptr_q[s]) >= int'(ring_base(
        s
    )) && rd_ptr_q[s] <= last[s]);
  end
`endif

endmodule
