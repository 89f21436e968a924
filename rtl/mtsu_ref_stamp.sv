// ============================================================================
// mtsu_ref_stamp.sv : captured PPS instant on the time base
// ============================================================================

module mtsu_ref_stamp
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic [  TB_W-1:0] tb_rise,
    input logic [  TB_W-1:0] tb_fall_early,
    input logic [  TB_W-1:0] tb_fall_late,
    input logic              fall_seen,
    input logic [RATE_W-1:0] rate_rise,
    input logic [RATE_W-1:0] rate_fall_early,
    input logic [RATE_W-1:0] rate_fall_late,

    // table fraction, valid in the cycle after start
    input logic [CALF_W-1:0] frac,

    output logic            capture_valid,
    output logic [TB_W-1:0] capture
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // The product f x R is accumulated in carry-save form, one multiplier bit
  // per cycle, least significant first, so each cycle is a full-adder row.
  localparam int ACC_W = RATE_W + 2;
  localparam int SEG_W = 24;
  localparam int MID_W = 48 - SEG_W;
  localparam int TOP_W = TB_W - 48;
  localparam int PROD_W = ACC_W - SEG_W;
  localparam int BIT_W = $clog2(CALF_W);

  // f x R has 56 fraction bits and the time base 16, so the product is
  // rounded at bit 40. After the 16 shifts that is bit 24 of the accumulator.
  localparam logic [SEG_W+1:0] ROUND_HALF = (SEG_W + 2)'(1) << (SEG_W - 1);

  typedef enum logic [7:0] {
    ST_IDLE    = 8'b00000001,
    ST_LOOKUP  = 8'b00000010,
    ST_MUL     = 8'b00000100,
    ST_SUM_LO  = 8'b00001000,
    ST_SUM_HI  = 8'b00010000,
    ST_SUB_LO  = 8'b00100000,
    ST_SUB_MID = 8'b01000000,
    ST_SUB_HI  = 8'b10000000
  } st_state_e;

  // ==========================================================================
  // Path selection and multiply
  // ==========================================================================

  st_state_e              st_q;
  logic      [  TB_W-1:0] tb_rise_q;
  logic      [  TB_W-1:0] tb_fall_early_q;
  logic      [  TB_W-1:0] tb_fall_late_q;
  logic                   fall_seen_q;
  logic      [RATE_W-1:0] rate_rise_q;
  logic      [RATE_W-1:0] rate_fall_early_q;
  logic      [RATE_W-1:0] rate_fall_late_q;
  logic      [RATE_W-1:0] rate_q;
  logic      [CALF_W-1:0] mbits_q;
  logic      [ BIT_W-1:0] bit_q;
  logic      [ ACC_W-1:0] sum_q;
  logic      [ ACC_W-1:0] carry_q;
  logic      [  TB_W-1:0] edge_tb_q;
  logic      [       1:0] round_q;
  logic      [PROD_W-1:0] prod_q;
  logic      [   SEG_W:0] sub_lo_q;
  logic      [   MID_W:0] sub_mid_q;
  logic      [  TB_W-1:0] capture_q;
  logic                   capture_valid_q;
  logic      [ ACC_W-1:0] addend;
  logic      [ ACC_W-1:0] csa_sum;
  logic      [ ACC_W-1:0] csa_carry;
  logic                   use_fall;
  logic      [ SEG_W+1:0] round_sum;

  // The falling-path sample is far from the transition when f < 1/4 or
  // f >= 3/4. Its early copy holds E(n) for f >= 3/4 and the late copy for
  // f < 1/4.
  assign use_fall  = fall_seen_q && (frac[CALF_W-1] == frac[CALF_W-2]);

  // the low segment with the rounding half carries up to two
  assign round_sum = {2'b00, sum_q[SEG_W-1:0]} + {2'b00, carry_q[SEG_W-1:0]} + ROUND_HALF;

  assign addend    = mbits_q[0] ? ACC_W'(rate_q) : '0;
  assign csa_sum   = sum_q ^ carry_q ^ addend;
  assign csa_carry = (sum_q & carry_q) | (sum_q & addend) | (carry_q & addend);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q              <= ST_IDLE;
      tb_rise_q         <= '0;
      tb_fall_early_q   <= '0;
      tb_fall_late_q    <= '0;
      fall_seen_q       <= 1'b0;
      rate_rise_q       <= '0;
      rate_fall_early_q <= '0;
      rate_fall_late_q  <= '0;
      rate_q            <= '0;
      mbits_q           <= '0;
      bit_q             <= '0;
      sum_q             <= '0;
      carry_q           <= '0;
      edge_tb_q         <= '0;
      round_q           <= '0;
      prod_q            <= '0;
      sub_lo_q          <= '0;
      sub_mid_q         <= '0;
      capture_q         <= '0;
      capture_valid_q   <= 1'b0;
    end else if (start) begin
      st_q              <= ST_LOOKUP;
      tb_rise_q         <= tb_rise;
      tb_fall_early_q   <= tb_fall_early;
      tb_fall_late_q    <= tb_fall_late;
      fall_seen_q       <= fall_seen;
      rate_rise_q       <= rate_rise;
      rate_fall_early_q <= rate_fall_early;
      rate_fall_late_q  <= rate_fall_late;
      capture_valid_q   <= 1'b0;
    end else begin
      unique case (st_q)
        ST_IDLE: ;

        ST_LOOKUP: begin
          if (use_fall && frac[CALF_W-1]) begin
            edge_tb_q <= tb_fall_early_q;
            rate_q    <= rate_fall_early_q;
          end else if (use_fall) begin
            edge_tb_q <= tb_fall_late_q;
            rate_q    <= rate_fall_late_q;
          end else begin
            edge_tb_q <= tb_rise_q;
            rate_q    <= rate_rise_q;
          end
          mbits_q <= frac;
          sum_q   <= '0;
          carry_q <= '0;
          bit_q   <= BIT_W'(CALF_W - 1);
          st_q    <= ST_MUL;
        end

        // (s + c + a) / 2 = (s' >> 1) + c' exactly, since 2c' is even
        ST_MUL: begin
          sum_q   <= csa_sum >> 1;
          carry_q <= csa_carry;
          mbits_q <= mbits_q >> 1;
          bit_q   <= bit_q - 1'b1;
          if (bit_q == '0) begin
            st_q <= ST_SUM_LO;
          end
        end

        ST_SUM_LO: begin
          round_q <= round_sum[SEG_W+1:SEG_W];
          st_q    <= ST_SUM_HI;
        end

        ST_SUM_HI: begin
          prod_q <= sum_q[ACC_W-1:SEG_W] + carry_q[ACC_W-1:SEG_W] + PROD_W'(round_q);
          st_q   <= ST_SUB_LO;
        end

        // C = E(n) - f x R, the borrow carried upward a segment per cycle
        ST_SUB_LO: begin
          sub_lo_q <= {1'b0, edge_tb_q[SEG_W-1:0]} - {1'b0, SEG_W'(prod_q)};
          st_q     <= ST_SUB_MID;
        end

        ST_SUB_MID: begin
          sub_mid_q <= {1'b0, edge_tb_q[47:SEG_W]} - (MID_W + 1)'(sub_lo_q[SEG_W]);
          st_q      <= ST_SUB_HI;
        end

        ST_SUB_HI: begin
          capture_q <= {
            edge_tb_q[TB_W-1:48] - TOP_W'(sub_mid_q[MID_W]),
            sub_mid_q[MID_W-1:0],
            sub_lo_q[SEG_W-1:0]
          };
          capture_valid_q <= 1'b1;
          st_q <= ST_IDLE;
        end

        default: st_q <= ST_IDLE;
      endcase
    end
  end

  assign capture_valid = capture_valid_q;

  // bits below the rounding point
  logic unused_round;
  assign unused_round = ^round_sum[SEG_W-1:0];
  assign capture      = capture_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(st_q));

  // the product stays below two core periods in time-base units
  a_product_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_q == ST_SUB_LO |-> prod_q < PROD_W'(1 << 18));

  a_valid_idle :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid_q |-> st_q == ST_IDLE);
`endif

endmodule
