// ============================================================================
// mtsu_descrambler.sv : x^58 + x^39 + 1 descrambler, four blocks wide
// ============================================================================

module mtsu_descrambler
  import mtsu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic                                  clear,
  input  logic                                  step,
  input  logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] scrambled,
  output logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] plain,
  output logic                                  synced
);

  localparam int TAP_SHORT = 39;
  localparam int TAP_LONG = 58;
  localparam int WORD_W = WORD_BLOCKS * PAYLOAD_W;
  localparam int EXT_W = WORD_W + TAP_LONG;

  // state bit 0 is the oldest payload bit
  logic [TAP_LONG-1:0] state_q;
  logic                synced_q;
  logic [  WORD_W-1:0] serial;
  logic [   EXT_W-1:0] extended;
  logic [  WORD_W-1:0] serial_plain;

  // ==========================================================================
  // Wire-order descramble
  // ==========================================================================

  assign serial   = scrambled;
  assign extended = {serial, state_q};

  always_comb begin
    for (int j = 0; j < WORD_W; j++) begin
      serial_plain[j] = extended[TAP_LONG+j] ^ extended[TAP_LONG+j-TAP_SHORT] ^ extended[j];
    end
  end

  assign plain  = serial_plain;
  assign synced = synced_q;

  // ==========================================================================
  // History
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= '0;
      synced_q <= 1'b0;
    end else if (clear) begin
      state_q  <= '0;
      synced_q <= 1'b0;
    end else if (step) begin
      state_q  <= serial[WORD_W-1-:TAP_LONG];
      synced_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verible-verilog-format: off
`ifndef SYNTHESIS
  a_step_known :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !$isunknown(scrambled));

  a_synced_after_step :
  assert property (@(posedge clk) disable iff (!rst_n) step && !clear |=> synced);
`endif
  // verible-verilog-format: on

endmodule
