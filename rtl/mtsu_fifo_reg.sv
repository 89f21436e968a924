// ============================================================================
// mtsu_fifo_reg.sv : flop FIFO with its head in a register
// ============================================================================

module mtsu_fifo_reg #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [CNT_W-1:0] count
);

  // The head register is one of the DEPTH entries and the rest wait behind
  // it, so the capacity and the one-cycle fall-through match mtsu_fifo.
  // Occupancy is kept as a thermometer code, so that the handshakes only
  // steer multiplexers and never feed a counter's carry chain.
  localparam int TAIL_DEPTH = DEPTH - 1;
  localparam int ADDR_W = (TAIL_DEPTH > 1) ? $clog2(TAIL_DEPTH) : 1;
  localparam int TAIL_SPAN = 2 ** ADDR_W;

  logic [ WIDTH-1:0] mem_q      [TAIL_DEPTH];
  logic [ WIDTH-1:0] tail_pad   [ TAIL_SPAN];
  logic [ADDR_W-1:0] wr_q;
  logic [ADDR_W-1:0] rd_q;
  logic [ DEPTH-1:0] fill_q;
  logic [ WIDTH-1:0] head_q;

  logic              head_valid;
  logic              tail_valid;
  logic              head_load;
  logic              bypass;
  logic              push;
  logic              pop;
  logic              tail_push;
  logic              tail_pop;

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
    return (int'(addr) == TAIL_DEPTH - 1) ? '0 : addr + 1'b1;
  endfunction

  // ==========================================================================
  // Occupancy and tail
  // ==========================================================================

  // A word goes straight to the head register when nothing waits before it.
  assign head_valid = fill_q[0];
  assign tail_valid = fill_q[1];
  assign in_ready   = !fill_q[DEPTH-1];
  assign head_load  = !head_valid || out_ready;
  assign bypass     = head_load && !tail_valid;
  assign push       = in_valid && in_ready;
  assign pop        = head_valid && out_ready;
  assign tail_push  = push && !bypass;
  assign tail_pop   = head_load && tail_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      wr_q   <= '0;
      rd_q   <= '0;
    end else begin
      if (push && !pop) begin
        fill_q <= {fill_q[DEPTH-2:0], 1'b1};
      end else if (pop && !push) begin
        fill_q <= {1'b0, fill_q[DEPTH-1:1]};
      end
      if (tail_push) begin
        wr_q <= next_addr(wr_q);
      end
      if (tail_pop) begin
        rd_q <= next_addr(rd_q);
      end
    end
  end

  // Every accepted word is written to the free slot at wr_q, and only the
  // pointer waits for the bypass decision. This keeps the output handshake
  // off the write enable of the whole store.
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_q] <= in_data;
    end
  end

  // ==========================================================================
  // Head register
  // ==========================================================================

  // tail read padded to the pointer's range, so no read passes its end
  for (genvar i = 0; i < TAIL_SPAN; i++) begin : g_tail_pad
    if (i < TAIL_DEPTH) begin : g_entry
      assign tail_pad[i] = mem_q[i];
    end else begin : g_pad
      assign tail_pad[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load && (tail_valid || in_valid)) begin
      head_q <= tail_valid ? tail_pad[rd_q] : in_data;
    end
  end

  assign out_valid = head_valid;
  assign out_data  = head_q;
  assign count     = CNT_W'($countones(fill_q));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "mtsu_fifo_reg needs at least two entries");
  end

  a_fill_code :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_q & (fill_q + 1'b1)) == '0);
  a_tail_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_q == rd_q) == (!tail_valid || fill_q[DEPTH-1]));
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));
  // Entries from the head on, for checks outside the FIFO. Lint sees no
  // reader of them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEPTH-1:0][WIDTH-1:0] slots;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    slots[0] = head_q;
    for (int j = 1; j < DEPTH; j++) begin
      slots[j] = tail_pad[ADDR_W'((int'(rd_q)+j-1)%TAIL_DEPTH)];
    end
  end

  a_tail_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(rd_q) < TAIL_DEPTH
    && int'(wr_q) == (int'(rd_q) + $countones(
      fill_q[DEPTH-1:1]
  )) % TAIL_DEPTH);
`endif

`ifdef FORMAL
  // entries from the head on, for checks outside the FIFO
  logic [DEPTH-1:0][WIDTH-1:0] slots;

  always_comb begin
    slots[0] = head_q;
    for (int j = 1; j < DEPTH; j++) begin
      slots[j] = tail_pad[ADDR_W'((int'(rd_q)+j-1)%TAIL_DEPTH)];
    end
  end

  f_fill_code :
  assert property (@(posedge clk) !rst_n || ((fill_q & (fill_q + 1'b1)) == '0));
  f_tail_pointers :
  assert property (@(posedge clk)
    !rst_n || (int'(rd_q) < TAIL_DEPTH
    && int'(wr_q) == (int'(rd_q) + $countones(
      fill_q[DEPTH-1:1]
  )) % TAIL_DEPTH));
`endif

endmodule
