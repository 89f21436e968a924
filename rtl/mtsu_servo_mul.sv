// ============================================================================
// mtsu_servo_mul.sv : radix-4 carry-save sequential multiplier
// ============================================================================

module mtsu_servo_mul #(
    parameter int MCAND_W  = 48,
    parameter int MPLIER_W = 32,

    // The upper part stays below 2 x mcand, and below 5 x mcand before the
    // shift, so three bits above the multiplicand hold it.
    localparam int HIGH_W = MCAND_W + 3
) (
    input logic clk,
    input logic rst_n,

    input logic                start,
    input logic [ MCAND_W-1:0] mcand,
    input logic [MPLIER_W-1:0] mplier,

    output logic                busy,
    output logic                done,
    output logic [  HIGH_W-1:0] high_sum,
    output logic [  HIGH_W-1:0] high_carry,
    output logic [MPLIER_W-1:0] low
);

  localparam int STEPS = MPLIER_W / 2;
  localparam int STEP_W = $clog2(STEPS + 1);

  // ==========================================================================
  // Iteration
  // ==========================================================================

  logic [ MCAND_W-1:0] mcand_q;
  logic [MPLIER_W-1:0] mplier_q;
  logic [  STEP_W-1:0] left_q;
  logic [  HIGH_W-1:0] sum_q;
  logic [  HIGH_W-1:0] carry_q;
  logic [MPLIER_W-1:0] low_q;
  logic                done_q;

  logic [  HIGH_W-1:0] row_one;
  logic [  HIGH_W-1:0] row_two;
  logic [  HIGH_W-1:0] sum_one;
  logic [  HIGH_W-1:0] carry_one;
  logic [  HIGH_W-1:0] sum_two;
  logic [  HIGH_W-1:0] carry_two;

  assign row_one = mplier_q[0] ? HIGH_W'(mcand_q) : '0;
  assign row_two = mplier_q[1] ? HIGH_W'({mcand_q, 1'b0}) : '0;

  // Both carry vectors are shifted left, so the two bits that retire need no
  // carry from below and none into the bits above.
  assign sum_one = sum_q ^ carry_q ^ row_one;
  assign carry_one = {
    (sum_q[HIGH_W-2:0] & carry_q[HIGH_W-2:0]) | (sum_q[HIGH_W-2:0] & row_one[HIGH_W-2:0]) |
        (carry_q[HIGH_W-2:0] & row_one[HIGH_W-2:0]),
    1'b0
  };
  assign sum_two = sum_one ^ carry_one ^ row_two;
  assign carry_two = {
    (sum_one[HIGH_W-2:0] & carry_one[HIGH_W-2:0]) | (sum_one[HIGH_W-2:0] & row_two[HIGH_W-2:0]) |
        (carry_one[HIGH_W-2:0] & row_two[HIGH_W-2:0]),
    1'b0
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcand_q  <= '0;
      mplier_q <= '0;
      left_q   <= '0;
      sum_q    <= '0;
      carry_q  <= '0;
      low_q    <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start) begin
        mcand_q  <= mcand;
        mplier_q <= mplier;
        left_q   <= STEP_W'(STEPS);
        sum_q    <= '0;
        carry_q  <= '0;
      end else if (left_q != '0) begin
        mplier_q <= mplier_q >> 2;
        left_q   <= left_q - 1'b1;
        sum_q    <= sum_two >> 2;
        carry_q  <= carry_two >> 2;
        low_q    <= {sum_two[1:0], low_q[MPLIER_W-1:2]};
        done_q   <= left_q == STEP_W'(1);
      end
    end
  end

  assign busy = left_q != '0;
  assign done = done_q;
  assign high_sum = sum_q;
  assign high_carry = carry_q;
  assign low = low_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_retire_exact :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> carry_two[1:0] == 2'b00);
`endif

endmodule
