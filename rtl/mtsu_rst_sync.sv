// ============================================================================
// mtsu_rst_sync.sv : asynchronous-assert, synchronous-release reset
// ============================================================================

module mtsu_rst_sync #(
  parameter int STAGES = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic rst_n_sync
);

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = stage_q[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_release_sync: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(rst_n_sync) |-> $past(stage_q[STAGES-2]));
`endif

endmodule
