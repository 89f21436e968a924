// ============================================================================
// mtsu_ref_window.sv : pipelined check of |value - center| <= width
// ============================================================================

module mtsu_ref_window
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            start,
    input logic [TB_W-1:0] value,
    input logic [TB_W-1:0] center,
    input logic [    31:0] half_width,

    output logic done,
    output logic hit
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // U = value - center + W, with W the half width in time-base units, lies
  // in [0, 2W] exactly when the value is inside. Segments of 24 bits are
  // carried one stage apart.
  localparam int SEG_W = 24;
  localparam int TOP_W = TB_W - 2 * SEG_W;
  localparam int HALF_W = 16;
  localparam int STAGES = 7;

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  logic [STAGES-1:0] stage_q;
  logic [  TB_W-1:0] value_q;
  logic [  TB_W-1:0] center_q;
  logic [      31:0] width_q;
  logic [   SEG_W:0] diff_lo_q;
  logic [   SEG_W:0] diff_mid_q;
  logic [ TOP_W-1:0] diff_hi_q;
  logic [   SEG_W:0] sum_lo_q;
  logic [   SEG_W:0] sum_mid_q;
  logic [ TOP_W-1:0] sum_hi_q;
  logic [  TB_W-1:0] sum;
  logic              high_zero_q;
  logic              lt_hi_q;
  logic              eq_hi_q;
  logic              lt_lo_q;
  logic              eq_lo_q;
  logic              low_zero_q;
  logic              hit_q;

  assign sum = {sum_hi_q, sum_mid_q[SEG_W-1:0], sum_lo_q[SEG_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q     <= '0;
      value_q     <= '0;
      center_q    <= '0;
      width_q     <= '0;
      diff_lo_q   <= '0;
      diff_mid_q  <= '0;
      diff_hi_q   <= '0;
      sum_lo_q    <= '0;
      sum_mid_q   <= '0;
      sum_hi_q    <= '0;
      high_zero_q <= 1'b0;
      lt_hi_q     <= 1'b0;
      eq_hi_q     <= 1'b0;
      lt_lo_q     <= 1'b0;
      eq_lo_q     <= 1'b0;
      low_zero_q  <= 1'b0;
      hit_q       <= 1'b0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], start};
      if (start) begin
        value_q  <= value;
        center_q <= center;
        width_q  <= half_width;
      end

      // difference, low segment first
      diff_lo_q <= {1'b0, value_q[SEG_W-1:0]} - {1'b0, center_q[SEG_W-1:0]};
      diff_mid_q <= {1'b0, value_q[2*SEG_W-1:SEG_W]} - {1'b0, center_q[2*SEG_W-1:SEG_W]}
                    - (SEG_W + 1)'(diff_lo_q[SEG_W]);
      diff_hi_q <= value_q[TB_W-1:2*SEG_W] - center_q[TB_W-1:2*SEG_W] - TOP_W'(diff_mid_q[SEG_W]);

      // plus the half width, whose low 16 bits are zero
      sum_lo_q <= {1'b0, diff_lo_q[SEG_W-1:0]} + {1'b0, width_q[7:0], 16'h0000};
      sum_mid_q <= {1'b0, diff_mid_q[SEG_W-1:0]} + {1'b0, width_q[31:8]}
                   + (SEG_W + 1)'(sum_lo_q[SEG_W]);
      sum_hi_q <= diff_hi_q + TOP_W'(sum_mid_q[SEG_W]);

      // U <= 2W, the 32-bit compare in two halves
      high_zero_q <= (sum[TB_W-1:2*HALF_W+17] == '0);
      lt_hi_q <= sum[2*HALF_W+16:HALF_W+17] < width_q[31:HALF_W];
      eq_hi_q <= sum[2*HALF_W+16:HALF_W+17] == width_q[31:HALF_W];
      lt_lo_q <= sum[HALF_W+16:17] < width_q[HALF_W-1:0];
      eq_lo_q <= sum[HALF_W+16:17] == width_q[HALF_W-1:0];
      low_zero_q <= (sum[16:0] == '0);
      hit_q <= high_zero_q && (lt_hi_q || (eq_hi_q && (lt_lo_q || (eq_lo_q && low_zero_q))));
    end
  end

  assign done = stage_q[STAGES-1];
  assign hit  = hit_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // the inputs are held in registers that a new start would overwrite
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> stage_q[STAGES-2:0] == '0);
`endif

endmodule
