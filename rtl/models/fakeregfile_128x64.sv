// ============================================================================
// fakeregfile_128x64.sv : simulation model of the platform macro
// ============================================================================

module fakeregfile_128x64 #(
    localparam int WORDS  = 128,
    localparam int BITS   = 64,
    localparam int ADDR_W = $clog2(WORDS),
    localparam int BIT_W  = $clog2(BITS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,

    input logic              wclk,
    input logic              wen_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [  BITS-1:0] wdata_in,
    input logic [  BITS-1:0] wmask_in
);

  mtsu_regfile_model #(
      .WORDS(WORDS),
      .BITS (BITS)
  ) u_array (
      .rclk (rclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out),
      .wclk (wclk),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in)
  );

  function automatic void flip_bit(input logic [ADDR_W-1:0] word, input logic [BIT_W-1:0] bit_idx);
    u_array.flip_bit(word, bit_idx);
  endfunction

endmodule
