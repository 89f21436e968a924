// ============================================================================
// mtsu_ram_1r1w.sv : one-read one-write RAM, simulation model
// ============================================================================

module mtsu_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64,
  localparam int ADDR_W = $clog2(DEPTH),
  localparam int BIT_W  = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [WIDTH-1:0]  wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [WIDTH-1:0]  rdata
);

  // Read data is registered and follows re by one cycle. A read and a write
  // of one address in one cycle return the old word.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

`ifndef SYNTHESIS
  // testbench hook for parity error injection
  function automatic void flip_bit(input logic [ADDR_W-1:0] addr,
                                   input logic [BIT_W-1:0]  bit_idx);
    mem[addr][bit_idx] = ~mem[addr][bit_idx];
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_waddr_range: assert property (@(posedge clk) we |-> int'(waddr) < DEPTH);
  a_raddr_range: assert property (@(posedge clk) re |-> int'(raddr) < DEPTH);
`endif

endmodule
