// ============================================================================
// mtsu_servo_hold.sv : holdover timer on the time base
// ============================================================================

module mtsu_servo_hold
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TB_W-1:0] tb,
    input logic            restart,
    input logic [    31:0] holdover,

    output logic expired
);

  // elapsed time base in three segments: fraction, middle and top
  localparam int MID_W = 24;
  localparam int TOP_W = TB_W - TB_FRAC_W - MID_W;
  localparam int TOP_LOW = TB_FRAC_W + MID_W;
  localparam int NS_TOP_W = 32 - MID_W;

  // input register and four stages to the flag
  localparam int STAGES = 5;
  localparam int MASK_W = $clog2(STAGES + 1);

  // ==========================================================================
  // Start of the interval
  // ==========================================================================

  logic [  TB_W-1:0] tb_q;
  logic [  TB_W-1:0] start_q;
  logic [MASK_W-1:0] mask_q;

  // The time base is registered on entry, and a restart takes the value
  // visible at the port in its own cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q    <= '0;
      start_q <= '0;
      mask_q  <= '0;
    end else begin
      tb_q <= tb;
      if (restart) begin
        start_q <= tb;
        mask_q  <= MASK_W'(STAGES);
      end else if (mask_q != '0) begin
        mask_q <= mask_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Elapsed time, one segment per cycle
  // ==========================================================================

  logic             borrow_frac_q;
  logic [TOP_W-1:0] tb_top_q;
  logic [TOP_W-1:0] start_top_q;
  logic [MID_W-1:0] tb_mid_q;
  logic [MID_W-1:0] start_mid_q;
  logic             borrow_mid_q;
  logic [MID_W-1:0] mid_q;
  logic [TOP_W-1:0] tb_top_d_q;
  logic [TOP_W-1:0] start_top_d_q;
  logic [TOP_W-1:0] top_q;
  logic [MID_W-1:0] mid_d_q;
  logic             expired_q;

  logic [MID_W-1:0] mid_diff;
  logic             mid_borrow;

  assign {mid_borrow, mid_diff} = {1'b0, tb_mid_q} - {1'b0, start_mid_q} - (MID_W + 1)'(borrow_frac_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      borrow_frac_q <= 1'b0;
      tb_mid_q      <= '0;
      start_mid_q   <= '0;
      tb_top_q      <= '0;
      start_top_q   <= '0;
      borrow_mid_q  <= 1'b0;
      mid_q         <= '0;
      tb_top_d_q    <= '0;
      start_top_d_q <= '0;
      top_q         <= '0;
      mid_d_q       <= '0;
      expired_q     <= 1'b0;
    end else begin
      // fraction borrow
      borrow_frac_q <= tb_q[TB_FRAC_W-1:0] < start_q[TB_FRAC_W-1:0];
      tb_mid_q <= tb_q[TB_FRAC_W+:MID_W];
      start_mid_q <= start_q[TB_FRAC_W+:MID_W];
      tb_top_q <= tb_q[TB_W-1:TOP_LOW];
      start_top_q <= start_q[TB_W-1:TOP_LOW];

      // middle nanoseconds
      borrow_mid_q <= mid_borrow;
      mid_q <= mid_diff;
      tb_top_d_q <= tb_top_q;
      start_top_d_q <= start_top_q;

      // top nanoseconds
      top_q <= tb_top_d_q - start_top_d_q - TOP_W'(borrow_mid_q);
      mid_d_q <= mid_q;

      // whole nanoseconds elapsed against the timeout
      expired_q <= (top_q[TOP_W-1:NS_TOP_W] != '0) || ({top_q[NS_TOP_W-1:0], mid_d_q} >= holdover);
    end
  end

  assign expired = expired_q && (mask_q == '0);

endmodule
