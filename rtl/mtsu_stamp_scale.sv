// ============================================================================
// mtsu_stamp_scale.sv : pipelined age from a nominal span and rate
// ============================================================================

module mtsu_stamp_scale
  import mtsu_pkg::*;
#(
  parameter int AGE_W = 35
) (
  input logic clk,

  input logic        [AGE_WIN_W+15:0] in_span,
  input logic        [     RHO_W-1:0] in_rho,
  input logic        [     OFS_W-1:0] in_base,
  input logic signed [     OFS_W-1:0] in_latency,
  input logic signed [     OFS_W-1:0] in_asym,

  output logic [AGE_W-1:0] out_age
);

  localparam int SPAN_W = AGE_WIN_W + 16;
  localparam int SPAN_SEG = 11;
  localparam int SPAN_SEGS = (SPAN_W + SPAN_SEG - 1) / SPAN_SEG;
  localparam int RHO_SEG = 3;
  localparam int RHO_SEGS = (RHO_W + RHO_SEG - 1) / RHO_SEG;
  localparam int PP_N = SPAN_SEGS * RHO_SEGS;
  localparam int PP_W = SPAN_SEG + RHO_SEG;
  localparam int FULL_W = RHO_FRAC_W + AGE_W;
  localparam int OPERANDS = PP_N + 3;

  typedef logic [FULL_W-1:0] full_t;

  function automatic full_t csa_sum(input full_t x, input full_t y, input full_t z);
    return x ^ y ^ z;
  endfunction

  function automatic full_t csa_carry(input full_t x, input full_t y, input full_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // ==========================================================================
  // Stage 1: operand copies
  // ==========================================================================

  // One copy of each operand per segment of the other, as in the mapping
  // multiply, so that no register bit drives eleven products.
  (* keep *)
  logic [RHO_SEGS-1:0][SPAN_SEGS*SPAN_SEG-1:0] span_q;
  (* keep *)
  logic [SPAN_SEGS-1:0][RHO_SEGS*RHO_SEG-1:0] rho_q;
  logic [OFS_W-1:0] base_q[2];
  logic signed [OFS_W-1:0] latency_q[2];
  logic signed [OFS_W-1:0] asym_q[2];

  always_ff @(posedge clk) begin
    for (int r = 0; r < RHO_SEGS; r++) begin
      span_q[r] <= (SPAN_SEGS * SPAN_SEG)'(in_span);
    end
    for (int s = 0; s < SPAN_SEGS; s++) begin
      rho_q[s] <= (RHO_SEGS * RHO_SEG)'(in_rho);
    end
    base_q[0]    <= in_base;
    latency_q[0] <= in_latency;
    asym_q[0]    <= in_asym;
    base_q[1]    <= base_q[0];
    latency_q[1] <= latency_q[0];
    asym_q[1]    <= asym_q[0];
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================

  logic [SPAN_SEGS-1:0][RHO_SEGS-1:0][PP_W-1:0] pp_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SPAN_SEGS; s++) begin
      for (int r = 0; r < RHO_SEGS; r++) begin
        pp_q[s][r] <= PP_W'(span_q[r][s*SPAN_SEG+:SPAN_SEG]) * PP_W'(rho_q[s][r*RHO_SEG+:RHO_SEG]);
      end
    end
  end

  // ==========================================================================
  // Stages 3 and 4: carry-save reduction with the whole-unit terms
  // ==========================================================================

  full_t operand  [OPERANDS];
  full_t level1   [24];
  full_t level2   [16];
  full_t level3   [11];
  full_t level4   [8];
  full_t level5   [6];
  full_t level6   [4];
  full_t level7   [3];
  full_t level8   [2];
  full_t red8_q   [8];
  full_t red_sum_q;
  full_t red_carry_q;

  // thirty-six to twenty-four to sixteen to eleven to eight
  always_comb begin
    for (int s = 0; s < SPAN_SEGS; s++) begin
      for (int r = 0; r < RHO_SEGS; r++) begin
        operand[s*RHO_SEGS+r] = full_t'(pp_q[s][r]) << (s * SPAN_SEG + r * RHO_SEG);
      end
    end
    operand[PP_N]   = full_t'(base_q[1]) << RHO_FRAC_W;
    operand[PP_N+1] = full_t'(AGE_W'(latency_q[1])) << RHO_FRAC_W;
    operand[PP_N+2] = full_t'(AGE_W'(asym_q[1])) << RHO_FRAC_W;

    for (int g = 0; g < 12; g++) begin
      level1[2*g]   = csa_sum(operand[3*g], operand[3*g+1], operand[3*g+2]);
      level1[2*g+1] = csa_carry(operand[3*g], operand[3*g+1], operand[3*g+2]);
    end

    for (int g = 0; g < 8; g++) begin
      level2[2*g]   = csa_sum(level1[3*g], level1[3*g+1], level1[3*g+2]);
      level2[2*g+1] = csa_carry(level1[3*g], level1[3*g+1], level1[3*g+2]);
    end

    for (int g = 0; g < 5; g++) begin
      level3[2*g]   = csa_sum(level2[3*g], level2[3*g+1], level2[3*g+2]);
      level3[2*g+1] = csa_carry(level2[3*g], level2[3*g+1], level2[3*g+2]);
    end
    level3[10] = level2[15];

    for (int g = 0; g < 3; g++) begin
      level4[2*g]   = csa_sum(level3[3*g], level3[3*g+1], level3[3*g+2]);
      level4[2*g+1] = csa_carry(level3[3*g], level3[3*g+1], level3[3*g+2]);
    end
    level4[6] = level3[9];
    level4[7] = level3[10];
  end

  always_ff @(posedge clk) begin
    red8_q <= level4;
  end

  // eight to six to four to three to two
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      level5[2*g]   = csa_sum(red8_q[3*g], red8_q[3*g+1], red8_q[3*g+2]);
      level5[2*g+1] = csa_carry(red8_q[3*g], red8_q[3*g+1], red8_q[3*g+2]);
    end
    level5[4] = red8_q[6];
    level5[5] = red8_q[7];

    for (int g = 0; g < 2; g++) begin
      level6[2*g]   = csa_sum(level5[3*g], level5[3*g+1], level5[3*g+2]);
      level6[2*g+1] = csa_carry(level5[3*g], level5[3*g+1], level5[3*g+2]);
    end

    level7[0] = csa_sum(level6[0], level6[1], level6[2]);
    level7[1] = csa_carry(level6[0], level6[1], level6[2]);
    level7[2] = level6[3];
    level8[0] = csa_sum(level7[0], level7[1], level7[2]);
    level8[1] = csa_carry(level7[0], level7[1], level7[2]);
  end

  always_ff @(posedge clk) begin
    red_sum_q   <= level8[0];
    red_carry_q <= level8[1];
  end

  // ==========================================================================
  // Stages 5 and 6: final add
  // ==========================================================================

  full_t total;

  // 16-bit segments, because the 24-bit ones missed the slow corner by up
  // to 29 ps in the default build
  mtsu_stamp_add #(
    .WIDTH(FULL_W),
    .SEG_W(16)
  ) u_add (
    .clk(clk),
    .a  (red_sum_q),
    .b  (red_carry_q),
    .cin(1'b0),
    .sum(total)
  );

  // the product is truncated to whole tb units
  assign out_age = total[RHO_FRAC_W+:AGE_W];

  logic unused_total;
  assign unused_total = ^total[RHO_FRAC_W-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (OPERANDS == 36)
    else $fatal(1, "reduction tree sized for 36 operands");
    assert (AGE_W > OFS_W + 2)
    else $fatal(1, "age too narrow for the base and both registers");
  end

  a_age_known :
  assert property (@(posedge clk) !$isunknown(
      {in_span, in_rho, in_base, in_latency, in_asym}
  ) |-> ##6 !$isunknown(
      out_age
  ));
`endif

endmodule
