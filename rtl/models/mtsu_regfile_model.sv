// ============================================================================
// mtsu_regfile_model.sv : behaviour of a 1R1W register-file macro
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

  logic [BITS-1:0] mem[WORDS];

  // ==========================================================================
  // Write port
  // ==========================================================================

  // An unknown enable or address may write any word, so the whole array
  // becomes unknown. Plain always blocks let the parity hook write the array.
  always @(posedge wclk) begin
    if ($isunknown(wen) || (wen && $isunknown(waddr))) begin
      for (int w = 0; w < WORDS; w++) begin
        mem[w] <= 'x;
      end
    end else if (wen) begin
      // a set mask bit writes its data bit
      mem[waddr] <= (wdata & wmask) | (mem[waddr] & ~wmask);
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // The library gives read data only after a clock with ren high, and says
  // nothing of a read that meets a write of the same word. Both read as
  // unknown here, so that a user relying on either fails in simulation.
  always @(posedge rclk) begin
    if (ren !== 1'b1 || $isunknown(raddr)) begin
      rdata <= 'x;
    end else if (wen !== 1'b0 && waddr == raddr) begin
      rdata <= 'x;
    end else begin
      rdata <= mem[raddr];
    end
  end

  // testbench hook for parity error injection
  function automatic void flip_bit(input logic [ADDR_W-1:0] word, input logic [BIT_W-1:0] bit_idx);
    mem[word][bit_idx] = ~mem[word][bit_idx];
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_raddr_range :
  assert property (@(posedge rclk) ren === 1'b1 |-> int'(raddr) < WORDS);
  a_waddr_range :
  assert property (@(posedge wclk) wen === 1'b1 |-> int'(waddr) < WORDS);

endmodule
