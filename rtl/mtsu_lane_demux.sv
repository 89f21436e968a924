// ============================================================================
// mtsu_lane_demux.sv : five-way bit demultiplexer over lane words
// ============================================================================

module mtsu_lane_demux
  import mtsu_pkg::*;
(
  input logic clk,
  // verilator lint_off SYNCASYNCNET
  // also read by disable iff in the assertions
  input logic rst_n,
  // verilator lint_on SYNCASYNCNET

  input logic               word_valid,
  input logic [  SER_W-1:0] word,
  input logic [CYCLE_W-1:0] word_cycle,

  output logic [ SLOT_W-1:0] slot,
  output logic               slot_valid,
  output logic [  SER_W-1:0] slot_word,
  output logic [CYCLE_W-1:0] prev_first,
  output logic [CYCLE_W-1:0] prev2_first
);

  localparam int WINDOW_W = SLOTS * SER_W;
  localparam logic [SLOT_W-1:0] LAST_PHASE = SLOT_W'(SLOTS - 1);

  // ==========================================================================
  // Window phase
  // ==========================================================================

  logic [SLOT_W-1:0] phase_q;
  logic              last_word;

  assign last_word = (phase_q == LAST_PHASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (last_word) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // ==========================================================================
  // Window collection
  // ==========================================================================

  logic [   SLOTS-2:0][SER_W-1:0] collect_q;
  logic                           collect_valid_q;
  logic [ CYCLE_W-1:0]            collect_first_q;
  logic [WINDOW_W-1:0]            window;

  always_ff @(posedge clk) begin
    collect_q <= {word, collect_q[SLOTS-2:1]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid_q <= 1'b0;
      collect_first_q <= '0;
    end else if (phase_q == '0) begin
      collect_valid_q <= word_valid;
      collect_first_q <= word_cycle;
    end else begin
      collect_valid_q <= collect_valid_q & word_valid;
    end
  end

  assign window = {word, collect_q};

  // ==========================================================================
  // Bit demultiplexer
  // ==========================================================================

  // window bit 5k+s is bit k of slot s
  logic [SLOTS-1:0][SER_W-1:0] demux;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar k = 0; k < SER_W; k++) begin : g_bit
      assign demux[s][k] = window[SLOTS*k+s];
    end
  end

  // ==========================================================================
  // Slot buffer and window history
  // ==========================================================================

  logic [  SLOTS-1:0][SER_W-1:0] slot_q;
  logic                          buf_valid_q;
  logic [CYCLE_W-1:0]            buf_first_q;
  logic [CYCLE_W-1:0]            prev_first_q;
  logic [CYCLE_W-1:0]            prev2_first_q;

  always_ff @(posedge clk) begin
    if (last_word) begin
      slot_q <= demux;
    end else begin
      slot_q <= {slot_q[SLOTS-1], slot_q[SLOTS-1:1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q   <= 1'b0;
      buf_first_q   <= '0;
      prev_first_q  <= '0;
      prev2_first_q <= '0;
    end else if (last_word) begin
      buf_valid_q   <= collect_valid_q & word_valid;
      buf_first_q   <= collect_first_q;
      prev_first_q  <= buf_first_q;
      prev2_first_q <= prev_first_q;
    end
  end

  assign slot        = phase_q;
  assign slot_valid  = buf_valid_q;
  assign slot_word   = slot_q[0];
  assign prev_first  = prev_first_q;
  assign prev2_first = prev2_first_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_phase_range: assert property (@(posedge clk) disable iff (!rst_n)
    phase_q <= LAST_PHASE);
  a_window_first: assert property (@(posedge clk) disable iff (!rst_n)
    last_word && $past(last_word, SLOTS) |=> buf_first_q == $past(word_cycle, SLOTS));
  a_valid_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(slot_valid));
  // verilog_format: on
`endif

endmodule
