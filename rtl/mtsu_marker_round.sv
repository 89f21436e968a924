// ============================================================================
// mtsu_marker_round.sv : deskew window after a marker round opens
// ============================================================================

module mtsu_marker_round
  import mtsu_pkg::*;
#(
  parameter cfg_t CFG = CFG_DEFAULT
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [LANES-1:0] marker_seen,
  output logic             round_open
);

  // eight core cycles cover one block per PCS lane (7.36 cycles)
  localparam int CORE_PER_BLOCK = 8;
  localparam int OPEN_CYCLES = (CFG.deskew_depth + FAULT_MARGIN) * CORE_PER_BLOCK;
  localparam int TIMER_W = $clog2(OPEN_CYCLES + 1);

  logic [TIMER_W-1:0] timer_q;
  logic               open_q;
  logic               first_seen;

  assign first_seen = !open_q && (|marker_seen);

  // ==========================================================================
  // Window timer
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      timer_q <= '0;
    end else if (first_seen) begin
      open_q  <= 1'b1;
      timer_q <= TIMER_W'(OPEN_CYCLES - 1);
    end else if (timer_q != '0) begin
      timer_q <= timer_q - 1'b1;
    end else begin
      open_q <= 1'b0;
    end
  end

  assign round_open = open_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verible-verilog-format: off
`ifndef SYNTHESIS
  a_opens :
  assert property (@(posedge clk) disable iff (!rst_n) first_seen |=> round_open);

  a_width :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
    round_open
  ) |-> round_open [* OPEN_CYCLES] ##1 !round_open);

  a_timer_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(timer_q) < OPEN_CYCLES);
`endif
  // verible-verilog-format: on

endmodule
