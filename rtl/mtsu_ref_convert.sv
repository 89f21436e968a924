// ============================================================================
// mtsu_ref_convert.sv : PPS offset modulo the reference period
// ============================================================================

module mtsu_ref_convert
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            start,
    input logic [TB_W-1:0] capture,
    input tod_t            tod,
    input logic [NS_W-1:0] period,

    output logic              done,
    output logic [SOFS_W-1:0] offset,
    output logic              busy
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // The age E(m) - C is below 2^32 ns, because a pulse is converted within
  // its guard time and a little more. Adding 5 x 10^9 ns keeps ToD(C)
  // positive and, as the period divides 10^9, leaves it unchanged modulo
  // the period. Only nanoseconds and fraction are needed for the same reason.
  localparam int X_W = 50;
  localparam int XI_W = X_W - TB_FRAC_W;
  localparam int SEG_W = 24;
  localparam int TOP_W = X_W - 2 * SEG_W;
  localparam int LO_W = 16;
  localparam int PSH_W = NS_W + 1;
  localparam int DHI_W = PSH_W - LO_W + 1;
  localparam int BIT_W = $clog2(XI_W);
  localparam int R_W = NS_W + TB_FRAC_W;
  localparam int LHI_W = XI_W - SEG_W;
  localparam int RHI_W = R_W - SEG_W;
  localparam logic [XI_W-1:0] LIFT_NS = XI_W'(64'd5_000_000_000);

  // one-hot, so each step enables its registers from one bit
  typedef enum logic [10:0] {
    CV_IDLE   = 11'b00000000001,
    CV_PREP   = 11'b00000000010,
    CV_AGE    = 11'b00000000100,
    CV_X_LO   = 11'b00000001000,
    CV_X_HI   = 11'b00000010000,
    CV_LOAD   = 11'b00000100000,
    CV_DIV_LO = 11'b00001000000,
    CV_DIV_HI = 11'b00010000000,
    CV_SEL_LO = 11'b00100000000,
    CV_SEL_HI = 11'b01000000000,
    CV_OUT    = 11'b10000000000
  } cv_state_e;

  // ==========================================================================
  // Time of day at the pulse
  // ==========================================================================

  // x = ToD(m) + lift - (E(m) - C), nanoseconds and fraction, one 24-bit
  // segment per cycle. The lift has no fraction.
  cv_state_e              state_q;
  logic      [   X_W-1:0] tb_q;
  logic      [  NS_W-1:0] ns_q;
  logic      [FRAC_W-1:0] frac_q;
  logic      [   X_W-1:0] capture_q;
  logic      [  NS_W-1:0] period_q;
  logic      [   SEG_W:0] age_lo_q;
  logic      [   SEG_W:0] age_mid_q;
  logic      [   X_W-1:0] age_q;
  logic      [   SEG_W:0] lift_lo_q;
  logic      [   X_W-1:0] lifted_q;
  logic      [   SEG_W:0] x_lo_q;
  logic      [   SEG_W:0] x_mid_q;
  logic      [   X_W-1:0] x_q;

  // ==========================================================================
  // Remainder
  // ==========================================================================

  // restoring division, one quotient bit every two cycles
  logic      [  XI_W-1:0] shift_q;
  logic      [  NS_W-1:0] part_q;
  logic      [    LO_W:0] div_lo_q;
  logic      [ BIT_W-1:0] bit_q;
  logic      [ PSH_W-1:0] part_sh;
  logic      [ DHI_W-1:0] div_hi;

  assign part_sh = {part_q, shift_q[XI_W-1]};
  assign div_hi  = {1'b0, part_sh[PSH_W-1:LO_W]} - DHI_W'(period_q[NS_W-1:LO_W])
                   - DHI_W'(div_lo_q[LO_W]);

  // ==========================================================================
  // Nearest multiple
  // ==========================================================================

  // With r the remainder and P the period, O = r - P when 2r > P, else r.
  // A tie keeps r.
  logic [   R_W-1:0] rem;
  logic [   R_W-1:0] p_frac;
  logic [   SEG_W:0] less_lo_q;
  logic              twice_borrow_q;
  logic [   RHI_W:0] less_hi;
  logic [ RHI_W+1:0] twice_hi;
  logic [   RHI_W:0] less_hi_q;
  logic              above_q;
  logic [SOFS_W-1:0] offset_q;
  logic              done_q;

  assign rem = {part_q, x_q[TB_FRAC_W-1:0]};
  assign p_frac = {period_q, TB_FRAC_W'(0)};
  assign less_hi  = {1'b0, rem[R_W-1:SEG_W]} - {1'b0, p_frac[R_W-1:SEG_W]}
                    - (RHI_W + 1)'(less_lo_q[SEG_W]);
  assign twice_hi = {2'b00, p_frac[R_W-1:SEG_W]} - {1'b0, rem[R_W-1:SEG_W-1]}
                    - (RHI_W + 2)'(twice_borrow_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= CV_IDLE;
      tb_q           <= '0;
      ns_q           <= '0;
      frac_q         <= '0;
      capture_q      <= '0;
      period_q       <= '0;
      age_lo_q       <= '0;
      age_mid_q      <= '0;
      age_q          <= '0;
      lift_lo_q      <= '0;
      lifted_q       <= '0;
      x_lo_q         <= '0;
      x_mid_q        <= '0;
      x_q            <= '0;
      div_lo_q       <= '0;
      less_lo_q      <= '0;
      twice_borrow_q <= 1'b0;
      less_hi_q      <= '0;
      above_q        <= 1'b0;
      offset_q       <= '0;
      done_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;

      if (start) begin
        tb_q      <= tod.tb[X_W-1:0];
        ns_q      <= tod.ns;
        frac_q    <= tod.frac;
        capture_q <= capture[X_W-1:0];
        period_q  <= period;
        state_q   <= CV_PREP;
      end else begin
        unique case (state_q)
          CV_IDLE: ;

          // age and lift, low segments
          CV_PREP: begin
            age_lo_q  <= {1'b0, tb_q[SEG_W-1:0]} - {1'b0, capture_q[SEG_W-1:0]};
            age_mid_q <= {1'b0, tb_q[2*SEG_W-1:SEG_W]} - {1'b0, capture_q[2*SEG_W-1:SEG_W]};
            lift_lo_q <= {1'b0, SEG_W'(ns_q)} + {1'b0, LIFT_NS[SEG_W-1:0]};
            state_q   <= CV_AGE;
          end

          // The two borrows into the top segment never coincide, because a
          // negative middle difference leaves nonzero low bits.
          CV_AGE: begin
            age_q[SEG_W-1:0] <= age_lo_q[SEG_W-1:0];
            age_q[2*SEG_W-1:SEG_W] <= age_mid_q[SEG_W-1:0] - SEG_W'(age_lo_q[SEG_W]);
            age_q[X_W-1:2*SEG_W] <= tb_q[X_W-1:2*SEG_W] - capture_q[X_W-1:2*SEG_W]
                                    - TOP_W'(age_mid_q[SEG_W])
                                    - TOP_W'((age_mid_q[SEG_W-1:0] == '0) && age_lo_q[SEG_W]);
            lifted_q <= {
              LHI_W'(ns_q[NS_W-1:SEG_W]) + LIFT_NS[XI_W-1:SEG_W] + LHI_W'(lift_lo_q[SEG_W]),
              lift_lo_q[SEG_W-1:0],
              frac_q
            };
            state_q <= CV_X_LO;
          end

          CV_X_LO: begin
            x_lo_q  <= {1'b0, lifted_q[SEG_W-1:0]} - {1'b0, age_q[SEG_W-1:0]};
            x_mid_q <= {1'b0, lifted_q[2*SEG_W-1:SEG_W]} - {1'b0, age_q[2*SEG_W-1:SEG_W]};
            state_q <= CV_X_HI;
          end

          CV_X_HI: begin
            x_q[SEG_W-1:0] <= x_lo_q[SEG_W-1:0];
            x_q[2*SEG_W-1:SEG_W] <= x_mid_q[SEG_W-1:0] - SEG_W'(x_lo_q[SEG_W]);
            x_q[X_W-1:2*SEG_W] <= lifted_q[X_W-1:2*SEG_W] - age_q[X_W-1:2*SEG_W]
                                  - TOP_W'(x_mid_q[SEG_W])
                                  - TOP_W'((x_mid_q[SEG_W-1:0] == '0) && x_lo_q[SEG_W]);
            state_q <= CV_LOAD;
          end

          CV_LOAD: state_q <= CV_DIV_LO;

          CV_DIV_LO: begin
            div_lo_q <= {1'b0, part_sh[LO_W-1:0]} - {1'b0, period_q[LO_W-1:0]};
            state_q  <= CV_DIV_HI;
          end

          CV_DIV_HI: begin
            if (bit_q == '0) begin
              state_q <= CV_SEL_LO;
            end else begin
              state_q <= CV_DIV_LO;
            end
          end

          CV_SEL_LO: begin
            less_lo_q  <= {1'b0, rem[SEG_W-1:0]} - {1'b0, p_frac[SEG_W-1:0]};
            twice_borrow_q <= p_frac[SEG_W-1:0] < {rem[SEG_W-2:0], 1'b0};
            state_q    <= CV_SEL_HI;
          end

          // P - 2r below zero: negative offset. The subtract runs this way
          // round so that no zero test follows the carry chain.
          CV_SEL_HI: begin
            less_hi_q <= less_hi;
            above_q   <= twice_hi[RHI_W+1];
            state_q   <= CV_OUT;
          end

          CV_OUT: begin
            if (above_q) begin
              offset_q <= {
                {(SOFS_W - R_W - 1) {less_hi_q[RHI_W]}}, less_hi_q, less_lo_q[SEG_W-1:0]
              };
            end else begin
              offset_q <= SOFS_W'(rem);
            end
            done_q  <= 1'b1;
            state_q <= CV_IDLE;
          end

          default: state_q <= CV_IDLE;
        endcase
      end
    end
  end

  // division registers, loaded once the dividend is complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
      part_q  <= '0;
      bit_q   <= '0;
    end else if ((state_q & CV_LOAD) != '0) begin
      shift_q <= x_q[X_W-1:TB_FRAC_W];
      part_q  <= '0;
      bit_q   <= BIT_W'(XI_W - 1);
    end else if ((state_q & CV_DIV_HI) != '0) begin
      shift_q <= shift_q << 1;
      part_q  <= div_hi[DHI_W-1] ? part_sh[NS_W-1:0] : {div_hi[NS_W-LO_W-1:0], div_lo_q[LO_W-1:0]};
      bit_q   <= bit_q - 1'b1;
    end
  end

  assign done   = done_q;
  assign offset = offset_q;
  assign busy   = (state_q != CV_IDLE);

  // Seconds are whole periods, and the age needs only its low bits.
  logic unused_bits;
  assign unused_bits = ^{tod.sec, tod.epoch, tod.tb[TB_W-1:X_W], capture[TB_W-1:X_W]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(state_q));

  a_period_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> period != '0);

  a_remainder_range :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CV_SEL_LO |-> part_q < period_q);

  // ToD(C) is never negative after the lift
  a_lift_enough :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CV_DIV_LO |-> !x_q[X_W-1]);
`endif

endmodule
