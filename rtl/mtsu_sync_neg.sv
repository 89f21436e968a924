// ============================================================================
// mtsu_sync_neg.sv : falling-edge synchronizer with rising-edge output
// ============================================================================

module mtsu_sync_neg #(
    parameter int               WIDTH     = 1,
    parameter int               STAGES    = 2,
    parameter logic [WIDTH-1:0] RESET_VAL = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // The stages sample on the falling edge, half a cycle away from the
  // rising-edge synchronizer. The last stage crosses to the rising edge in
  // half a cycle, which is a flop-to-flop path.
  logic [STAGES-1:0][WIDTH-1:0] stage_q;
  logic [ WIDTH-1:0]            retime_q;

  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VAL}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retime_q <= RESET_VAL;
    end else begin
      retime_q <= stage_q[STAGES-1];
    end
  end

  assign q = retime_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "synchronizer needs two stages");
  end
`endif

endmodule
