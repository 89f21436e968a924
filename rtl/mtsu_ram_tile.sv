// ============================================================================
// mtsu_ram_tile.sv : one register-file macro of the RAM wrapper
// ============================================================================

module mtsu_ram_tile #(
    parameter  int WORDS  = 64,
    parameter  int BITS   = 64,
    localparam int WORD_W = $clog2(WORDS),
    localparam int BIT_W  = $clog2(BITS)
) (
    input logic clk,

    input logic              we,
    input logic [WORD_W-1:0] waddr,
    input logic [  BITS-1:0] wdata,

    input  logic              re,
    input  logic [WORD_W-1:0] raddr,
    output logic [  BITS-1:0] rdata
);

  // The library gives no polarity for wmask_in. A set bit is taken to write
  // its data bit, so the whole word is written.
  localparam logic [BITS-1:0] MASK_ALL = '1;

  // ==========================================================================
  // Macro
  // ==========================================================================

  // The branches share one name, so that the hook below reaches the cell
  // whichever size was chosen.
  if (WORDS == 32 && BITS == 46) begin : g_cell
    fakeregfile_32x46 u_cell (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (MASK_ALL)
    );
  end else begin : g_cell
    fakeregfile_64x64 u_cell (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (MASK_ALL)
    );
  end

`ifndef SYNTHESIS
  // testbench hook for parity error injection
  function automatic void flip_bit(input logic [WORD_W-1:0] word, input logic [BIT_W-1:0] bit_idx);
    g_cell.u_cell.flip_bit(word, bit_idx);
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================

  initial begin
    assert ((WORDS == 32 && BITS == 46) || (WORDS == 64 && BITS == 64))
    else $fatal(1, "no register-file macro of %0d words by %0d bits", WORDS, BITS);
  end
`endif

endmodule
