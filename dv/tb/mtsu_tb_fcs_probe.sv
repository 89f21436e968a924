// ============================================================================
// mtsu_tb_fcs_probe.sv : cover counts at the frame check ports
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_fcs_probe
  import mtsu_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic beat_valid,
  input logic end_valid,
  input logic done_valid,
  input logic done_fail
);

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (done_valid === 1'b1 && done_fail === 1'b0) begin
        fcs_unit_pass++;
      end
      if (done_valid === 1'b1 && done_fail === 1'b1) begin
        fcs_unit_fail++;
      end
      if (end_valid === 1'b1 && beat_valid === 1'b0) begin
        fcs_unit_empty_end++;
      end
    end
  end

endmodule
