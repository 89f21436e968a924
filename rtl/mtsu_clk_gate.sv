// ============================================================================
// mtsu_clk_gate.sv : latch-based clock gate, simulation model
// ============================================================================

module mtsu_clk_gate (
  input  logic clk,
  input  logic en,
  input  logic test_en,
  output logic gclk
);

  // Replaced by the library's integrated clock gate in synthesis.
  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign gclk = clk & en_latched;

endmodule
