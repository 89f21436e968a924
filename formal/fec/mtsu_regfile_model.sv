// ============================================================================
// mtsu_regfile_model.sv : register-file macro model for the prover
// ============================================================================

module mtsu_regfile_model #(
    parameter  int WORDS  = 32,
    parameter  int BITS   = 46,
    localparam int ADDR_W = $clog2(WORDS),
    localparam int BIT_W  = $clog2(BITS)
) (
    input  logic              rclk,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [  BITS-1:0] rdata,

    input logic              wclk,
    input logic              wen,
    input logic [ADDR_W-1:0] waddr,
    input logic [  BITS-1:0] wdata,
    input logic [  BITS-1:0] wmask
);

  // The simulation model marks a read without ren, or of the word being
  // written, as unknown. Here those reads return x, which the proof script
  // turns into a free value in every cycle.
  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge wclk) begin
    if (wen) begin
      mem[waddr] <= (wdata & wmask) | (mem[waddr] & ~wmask);
    end
  end

  always_ff @(posedge rclk) begin
    if (!ren || (wen && waddr == raddr)) begin
      rdata <= 'x;
    end else begin
      rdata <= mem[raddr];
    end
  end

  // parity injection hook of the macro models, never called in a proof
  function automatic void flip_bit(input logic [ADDR_W-1:0] word, input logic [BIT_W-1:0] bit_idx);
    mem[word][bit_idx] = ~mem[word][bit_idx];
  endfunction

endmodule
