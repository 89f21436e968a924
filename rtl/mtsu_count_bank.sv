// ============================================================================
// mtsu_count_bank.sv : 32-bit event counters in two halves
// ============================================================================

module mtsu_count_bank
  import mtsu_pkg::*;
#(
    parameter int COUNTERS = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [COUNTERS-1:0]            step,
    output logic [COUNTERS-1:0][CNT_W-1:0] count
);

  localparam int HALF_W = CNT_W / 2;
  localparam logic [HALF_W-1:0] LO_LAST = {{(HALF_W - 1) {1'b1}}, 1'b0};

  logic [COUNTERS-1:0][HALF_W-1:0] count_lo_q;
  logic [COUNTERS-1:0][HALF_W-1:0] count_hi_q;
  logic [COUNTERS-1:0]             carry_q;

  // The carry is registered one event early (carry_q is set while the low
  // half is all ones), so both halves step on the same edge and a read always
  // sees the exact count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_lo_q <= '0;
      count_hi_q <= '0;
      carry_q    <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (step[c]) begin
          count_lo_q[c] <= count_lo_q[c] + 1'b1;
          carry_q[c]    <= (count_lo_q[c] == LO_LAST);
          if (carry_q[c]) begin
            count_hi_q[c] <= count_hi_q[c] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      count[c] = {count_hi_q[c], count_lo_q[c]};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < COUNTERS; c++) begin : g_count_check
    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n) count[c] == $past(
        count[c]
    ) + CNT_W'($past(
        step[c]
    )));
    a_carry_armed :
    assert property (@(posedge clk) disable iff (!rst_n) carry_q[c] == (count_lo_q[c] == '1));
  end
`endif

endmodule
