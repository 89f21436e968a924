// ============================================================================
// mtsu_ref_deadline.sv : time base against a base plus an amount
// ============================================================================

module mtsu_ref_deadline
  import mtsu_pkg::*;
#(
    parameter int AMOUNT_W = 33,
    // constant added to the amount, in ns
    parameter int EXTRA    = 0
) (
    input logic clk,
    input logic rst_n,

    // base changed, so the compare is masked until the new deadline is in
    input logic load,

    input logic [TB_W-TB_FRAC_W-1:0] base,
    input logic [      AMOUNT_W-1:0] amount,
    input logic [TB_W-TB_FRAC_W-1:0] now,

    output logic passed
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // Whole nanoseconds modulo 2^48, so passed means now - deadline is in
  // [0, 2^47). passed follows now by two cycles.
  localparam int NS_INT_W = TB_W - TB_FRAC_W;
  localparam int SEG_W = NS_INT_W / 2;
  localparam int SETTLE = 5;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  // ==========================================================================
  // Deadline
  // ==========================================================================

  logic [   SEG_W+1:0] dl_lo_q;
  logic [   SEG_W-1:0] base_hi_q;
  logic [   SEG_W-1:0] amount_hi_q;
  logic [   SEG_W-1:0] dl_hi_q;
  logic [   SEG_W-1:0] dl_lo2_q;
  logic [AMOUNT_W-1:0] amount_q;
  logic [SETTLE_W-1:0] settle_q;
  logic [     SEG_W:0] cmp_lo_q;
  logic [   SEG_W-1:0] now_hi_q;
  logic                passed_q;
  logic [   SEG_W-1:0] cmp_hi;

  assign cmp_hi = now_hi_q - dl_hi_q - SEG_W'(cmp_lo_q[SEG_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_lo_q     <= '0;
      base_hi_q   <= '0;
      amount_hi_q <= '0;
      dl_hi_q     <= '0;
      dl_lo2_q    <= '0;
      amount_q    <= '0;
      settle_q    <= SETTLE_W'(SETTLE);
      cmp_lo_q    <= '0;
      now_hi_q    <= '0;
      passed_q    <= 1'b0;
    end else begin
      amount_q    <= amount;
      dl_lo_q     <= {2'b00, base[SEG_W-1:0]} + {2'b00, amount[SEG_W-1:0]} + (SEG_W + 2)'(EXTRA);
      base_hi_q   <= base[NS_INT_W-1:SEG_W];
      amount_hi_q <= SEG_W'(amount[AMOUNT_W-1:SEG_W]);
      dl_hi_q     <= base_hi_q + amount_hi_q + SEG_W'(dl_lo_q[SEG_W+1:SEG_W]);
      dl_lo2_q    <= dl_lo_q[SEG_W-1:0];

      // a changed amount settles like a new base
      if (load || amount != amount_q) begin
        settle_q <= SETTLE_W'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      cmp_lo_q <= {1'b0, now[SEG_W-1:0]} - {1'b0, dl_lo2_q};
      now_hi_q <= now[NS_INT_W-1:SEG_W];
      passed_q <= !cmp_hi[SEG_W-1];
    end
  end

  assign passed = passed_q && (settle_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (EXTRA >= 0 && EXTRA < (1 << SEG_W))
    else $fatal(1, "deadline constant out of range");
  end

  a_settle_range :
  assert property (@(posedge clk) disable iff (!rst_n) settle_q <= SETTLE_W'(SETTLE));
`endif

endmodule
