// ============================================================================
// mtsu_fec_inverse.sv : pipelined GF(2^10) inverse
// ============================================================================

module mtsu_fec_inverse
  import mtsu_pkg::*;
#(
    localparam int LATENCY = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic             in_valid,
    input  logic [SYM_W-1:0] in_value,
    output logic             out_valid,
    output logic [SYM_W-1:0] out_value
);

  // The inverse is a^1022. With p(k) = a^(2^k - 1) the stages form
  // p(2) = p(1)^2 p(1), p(4) = p(2)^4 p(2), p(8) = p(4)^16 p(4),
  // p(9) = p(8)^2 a, and the result is p(9)^2. Squarings are linear XOR
  // networks in front of the one variable multiply of each stage. Zero maps
  // to zero.

  // n squarings, column q holding alpha^(q 2^n)
  function automatic gf_matrix_t square_rows(input int times);
    gf_matrix_t             rows;
    logic       [SYM_W-1:0] column;
    for (int q = 0; q < SYM_W; q++) begin
      column = gf_alpha_pow(unsigned'(q << times));
      for (int b = 0; b < SYM_W; b++) begin
        rows[b][q] = column[b];
      end
    end
    return rows;
  endfunction

  localparam gf_matrix_t SQUARE_1 = square_rows(1);
  localparam gf_matrix_t SQUARE_2 = square_rows(2);
  localparam gf_matrix_t SQUARE_4 = square_rows(4);

  // ==========================================================================
  // Stages
  // ==========================================================================

  logic [LATENCY-1:0]            valid_q;
  logic [LATENCY-1:0][SYM_W-1:0] base_q;
  logic [  SYM_W-1:0]            pow3_q;
  logic [  SYM_W-1:0]            pow15_q;
  logic [  SYM_W-1:0]            pow255_q;
  logic [  SYM_W-1:0]            pow1022_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    base_q[0] <= in_value;
    for (int s = 1; s < LATENCY; s++) begin
      base_q[s] <= base_q[s-1];
    end

    pow3_q    <= gf_mul(gf_apply(SQUARE_1, in_value), in_value);
    pow15_q   <= gf_mul(gf_apply(SQUARE_2, pow3_q), pow3_q);
    pow255_q  <= gf_mul(gf_apply(SQUARE_4, pow15_q), pow15_q);
    pow1022_q <= gf_apply(SQUARE_1, gf_mul(gf_apply(SQUARE_1, pow255_q), base_q[2]));
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_value = pow1022_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && base_q[LATENCY-1] != '0 |-> gf_mul(
      out_value, base_q[LATENCY-1]
  ) == SYM_W'(1));
  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && base_q[LATENCY-1] == '0 |-> out_value == '0);
`endif

endmodule
