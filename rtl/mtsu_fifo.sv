// ============================================================================
// mtsu_fifo.sv : single-clock first-word-fall-through FIFO in flops
// ============================================================================

module mtsu_fifo #(
  parameter int  WIDTH = 32,
  parameter int  DEPTH = 8,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             flush,

  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,

  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data,

  output logic [CNT_W-1:0] count
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int SPAN   = 2 ** ADDR_W;

  logic [WIDTH-1:0]  mem_q   [DEPTH];
  logic [WIDTH-1:0]  mem_pad [SPAN];
  logic [ADDR_W-1:0] wr_q;
  logic [ADDR_W-1:0] rd_q;
  logic [CNT_W-1:0]  count_q;
  logic              push;
  logic              pop;

  assign in_ready  = (count_q != CNT_W'(DEPTH));
  assign out_valid = (count_q != '0);
  assign out_data  = mem_pad[rd_q];
  assign count     = count_q;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] a);
    return (int'(a) == DEPTH - 1) ? '0 : a + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else if (flush) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wr_q <= next_addr(wr_q);
      end
      if (pop) begin
        rd_q <= next_addr(rd_q);
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_q] <= in_data;
    end
  end

  // read padded to the pointer's range, so no read passes its end
  for (genvar i = 0; i < SPAN; i++) begin : g_pad
    if (i < DEPTH) begin : g_entry
      assign mem_pad[i] = mem_q[i];
    end else begin : g_zero
      assign mem_pad[i] = '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_count_range: assert property (@(posedge clk) disable iff (!rst_n)
    int'(count_q) <= DEPTH);
  a_out_known: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> !$isunknown(out_data));
  // Entries from the head on, for checks outside the FIFO. Lint sees no
  // reader of them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEPTH-1:0][WIDTH-1:0] slots;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      slots[j] = mem_pad[ADDR_W'((int'(rd_q) + j) % DEPTH)];
    end
  end

  a_pointers: assert property (@(posedge clk) disable iff (!rst_n)
    int'(rd_q) < DEPTH && int'(wr_q) == (int'(rd_q) + int'(count_q)) % DEPTH);
`endif

`ifdef FORMAL
  // entries from the head on, for checks outside the FIFO
  logic [DEPTH-1:0][WIDTH-1:0] slots;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      slots[j] = mem_pad[ADDR_W'((int'(rd_q) + j) % DEPTH)];
    end
  end

  f_count_range: assert property (@(posedge clk) !rst_n || int'(count_q) <= DEPTH);
  f_pointers: assert property (@(posedge clk)
    !rst_n || (int'(rd_q) < DEPTH && int'(wr_q) == (int'(rd_q) + int'(count_q)) % DEPTH));
`endif

endmodule
