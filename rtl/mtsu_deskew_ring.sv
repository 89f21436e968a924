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

    input  logic              wr_valid,
    input  logic [SLOT_W-1:0] wr_slot,
    input  logic              wr_marker,
    output logic [ADDR_W-1:0] waddr,

    input  logic              aligned,
    input  logic              load,
    input  logic              take,
    input  logic              rd_valid,
    input  logic [SLOT_W-1:0] rd_slot,
    output logic [ADDR_W-1:0] raddr,

    output logic [SLOTS-1:0][DEPTH_W-1:0] occ,
    output logic [SLOTS-1:0]              nonempty,
    output logic [SLOTS-1:0]              over,
    output logic [SLOTS-1:0]              age_ok
);

  localparam int LIMIT = CFG.deskew_depth + FAULT_MARGIN;
  localparam int SLOT_SPAN = 2 ** SLOT_W;
  localparam logic [DEPTH_W-1:0] AGE_NONE = '1;

  function automatic logic [ADDR_W-1:0] ring_base(input int slot);
    return ADDR_W'(slot * RING_DEPTH);
  endfunction

  function automatic logic [ADDR_W-1:0] ring_last(input int slot);
    return ADDR_W'(slot * RING_DEPTH + RING_DEPTH - 1);
  endfunction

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
      if (load) begin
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
      for (int s = 0; s < SLOTS; s++) begin
        if (wr_hit[s]) begin
          wr_ptr_q[s] <= (wr_ptr_q[s] == ring_last(s)) ? ring_base(s) : wr_ptr_q[s] + 1'b1;
        end

        if (load) begin
          rd_ptr_q[s] <= mark_pos_d[s];
        end else if (rd_valid && rd_slot == SLOT_W'(s)) begin
          rd_ptr_q[s] <= (rd_ptr_q[s] == ring_last(s)) ? ring_base(s) : rd_ptr_q[s] + 1'b1;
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

  assign occ      = occ_q;
  assign nonempty = nonempty_q;
  assign over     = over_q;
  assign age_ok   = age_ok_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> int'(wr_slot) < SLOTS);
  a_rd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> int'(rd_slot) < SLOTS);
  a_take_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> &nonempty_q);
  a_load_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !aligned);

  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    a_occ_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(occ_q[s]) <= RING_DEPTH);
    a_wr_ptr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(wr_ptr_q[s]) >= s * RING_DEPTH && int'(wr_ptr_q[s]) < (s + 1) * RING_DEPTH);
    a_rd_ptr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(rd_ptr_q[s]) >= s * RING_DEPTH && int'(rd_ptr_q[s]) < (s + 1) * RING_DEPTH);
  end
`endif

endmodule
