// ============================================================================
// mtsu_stamp_add.sv : two-stage segmented carry-select adder
// ============================================================================

module mtsu_stamp_add #(
  parameter int WIDTH = 64,
  parameter int SEG_W = 24
) (
  input  logic             clk,
  input  logic [WIDTH-1:0] a,
  input  logic [WIDTH-1:0] b,
  input  logic             cin,
  output logic [WIDTH-1:0] sum
);

  localparam int SEGS = (WIDTH + SEG_W - 1) / SEG_W;
  localparam int PAD_W = SEGS * SEG_W;

  logic [PAD_W-1:0]            a_pad;
  logic [PAD_W-1:0]            b_pad;
  logic [ SEGS-1:0][SEG_W-1:0] sum0_d;
  logic [ SEGS-1:0][SEG_W-1:0] sum1_d;
  logic [ SEGS-1:0]            carry0_d;
  logic [ SEGS-1:0]            carry1_d;
  logic [ SEGS-1:0][SEG_W-1:0] sum0_q;
  logic [ SEGS-1:0][SEG_W-1:0] sum1_q;
  logic [ SEGS-1:0]            carry0_q;
  logic [ SEGS-1:0]            carry1_q;
  logic [PAD_W-1:0]            sum_d;
  logic                        carry_out;

  assign a_pad = PAD_W'(a);
  assign b_pad = PAD_W'(b);

  // ==========================================================================
  // Segment sums for both carry-ins
  // ==========================================================================

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      {carry0_d[s], sum0_d[s]} = {1'b0, a_pad[s*SEG_W+:SEG_W]}
                               + {1'b0, b_pad[s*SEG_W+:SEG_W]}
                               + (SEG_W + 1)'((s == 0) && cin);
      {carry1_d[s], sum1_d[s]} = {1'b0, a_pad[s*SEG_W+:SEG_W]}
                               + {1'b0, b_pad[s*SEG_W+:SEG_W]}
                               + (SEG_W + 1)'(1);
    end
  end

  always_ff @(posedge clk) begin
    sum0_q   <= sum0_d;
    sum1_q   <= sum1_d;
    carry0_q <= carry0_d;
    carry1_q <= carry1_d;
  end

  // ==========================================================================
  // Carry select
  // ==========================================================================

  always_comb begin
    carry_out        = carry0_q[0];
    sum_d[SEG_W-1:0] = sum0_q[0];
    for (int s = 1; s < SEGS; s++) begin
      sum_d[s*SEG_W+:SEG_W] = carry_out ? sum1_q[s] : sum0_q[s];
      carry_out             = carry_out ? carry1_q[s] : carry0_q[s];
    end
  end

  always_ff @(posedge clk) begin
    sum <= sum_d[WIDTH-1:0];
  end

  // padding and the final carry are dropped
  logic unused_pad;
  assign unused_pad = ^{sum_d, carry_out, sum1_q[0], carry1_q[0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (SEG_W >= 1 && SEG_W <= 24)
    else $fatal(1, "adder segment too wide");
    assert (WIDTH >= 1)
    else $fatal(1, "adder width out of range");
  end

  a_sum_known :
  assert property (@(posedge clk) !$isunknown({a, b, cin}) |-> ##2 !$isunknown(sum));
`endif

endmodule
