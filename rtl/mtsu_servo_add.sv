// ============================================================================
// mtsu_servo_add.sv : three-input adder with registered segment carries
// ============================================================================

module mtsu_servo_add #(
    parameter int WIDTH = 66,
    parameter int SEG_W = 22
) (
    input logic clk,
    input logic rst_n,

    input logic             load,
    input logic [WIDTH-1:0] a,
    input logic [WIDTH-1:0] b,
    input logic [WIDTH-1:0] c,
    input logic             cin_low,
    input logic             cin_high,

    output logic [WIDTH-1:0] sum
);

  localparam int SEGS = WIDTH / SEG_W;

  // the sum is valid from the third cycle after load until the next load
  localparam int LATENCY = SEGS;

  // ==========================================================================
  // Carry-save operands
  // ==========================================================================

  logic [WIDTH-1:0] save_sum_q;
  logic [WIDTH-1:0] save_carry_q;
  logic             carry_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_sum_q   <= '0;
      save_carry_q <= '0;
      carry_in_q   <= 1'b0;
    end else if (load) begin
      save_sum_q <= a ^ b ^ c;
      save_carry_q <= {
        (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
                       (b[WIDTH-2:0] & c[WIDTH-2:0]),
        cin_low
      };
      carry_in_q <= cin_high;
    end
  end

  // ==========================================================================
  // Segments
  // ==========================================================================

  logic [SEGS-1:0] seg_carry_q;

  for (genvar s = 0; s < SEGS; s++) begin : g_seg
    logic             carry;
    logic [SEG_W-1:0] part;

    if (s == 0) begin : g_first
      assign carry = carry_in_q;
    end else begin : g_next
      assign carry = seg_carry_q[s-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seg_carry_q[s] <= 1'b0;
        part           <= '0;
      end else begin
        {seg_carry_q[s], part} <= {1'b0, save_sum_q[s*SEG_W+:SEG_W]} +
            {1'b0, save_carry_q[s*SEG_W+:SEG_W]} + (SEG_W + 1)'(carry);
      end
    end

    assign sum[s*SEG_W+:SEG_W] = part;
  end

  logic unused_carry;
  assign unused_carry = seg_carry_q[SEGS-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % SEG_W == 0);
    assert (LATENCY >= 1);
  end
`endif

endmodule
