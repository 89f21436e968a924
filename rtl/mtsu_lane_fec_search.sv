// ============================================================================
// mtsu_lane_fec_search.sv : FEC lane marker search at every bit
// ============================================================================

module mtsu_lane_fec_search
  import mtsu_pkg::*;
(
  input logic clk,
  // verilator lint_off SYNCASYNCNET
  // also read by disable iff in the assertions
  input logic rst_n,
  // verilator lint_on SYNCASYNCNET

  input logic                               enable,
  input logic [FEC_LANES-1:0][MARKER_W-1:0] marker,

  input logic               word_valid,
  input logic [  SER_W-1:0] word,
  input logic [CYCLE_W-1:0] word_cycle,

  output logic                out_valid,
  output logic [   SER_W-1:0] out_word,
  output logic [ CYCLE_W-1:0] out_cycle,
  output logic                found,
  output logic [BITOFS_W-1:0] found_pos
);

  localparam int PREFIX_W = 16;
  localparam int M2_W = MARKER_W - PREFIX_W;
  localparam int COMP_LSB = 32;
  localparam int SPAN_W = COMP_LSB + MARKER_W;
  localparam int HI_W = SPAN_W - 1;
  localparam int ENTRY_W = $clog2(FEC_LANES);
  localparam int SPAN_STEPS = $clog2(SER_W);

  // bit k of every position
  typedef logic [BITOFS_W-1:0][SER_W-1:0] position_masks_t;

  function automatic position_masks_t position_masks();
    position_masks_t masks;
    for (int k = 0; k < BITOFS_W; k++) begin
      for (int p = 0; p < SER_W; p++) begin
        masks[k][p] = p[k];
      end
    end
    return masks;
  endfunction

  localparam position_masks_t POSITION_MASKS = position_masks();

  // ==========================================================================
  // Previous word
  // ==========================================================================

  logic [  SER_W-1:0] prev_q;
  logic               prev_valid_q;
  logic [CYCLE_W-1:0] prev_cycle_q;

  always_ff @(posedge clk) begin
    prev_q <= word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_cycle_q <= '0;
    end else begin
      prev_valid_q <= word_valid;
      prev_cycle_q <= word_cycle;
    end
  end

  // ==========================================================================
  // Stage 1: prefix compare
  // ==========================================================================

  // Bit p of window[i +: SER_W] is bit p + i of the window, so each marker
  // bit is compared at all 64 positions in one vector operation. The lowest
  // matching entry is kept for the confirm stage, as two bit planes.
  logic [  2*SER_W-1:0]            window;
  logic [FEC_LANES-1:0][SER_W-1:0] entry_hit;
  logic [FEC_LANES-1:0][SER_W-1:0] entry_first;
  logic [    SER_W-1:0]            prefix_hit;
  logic [  ENTRY_W-1:0][SER_W-1:0] prefix_entry;

  assign window = {word, prev_q};

  always_comb begin
    for (int e = 0; e < FEC_LANES; e++) begin
      entry_hit[e] = '1;
      for (int i = 0; i < PREFIX_W; i++) begin
        entry_hit[e] &= window[i+:SER_W] ^ {SER_W{!marker[e][i]}};
      end
    end
  end

  always_comb begin
    prefix_hit   = '0;
    prefix_entry = '0;
    for (int e = 0; e < FEC_LANES; e++) begin
      entry_first[e] = entry_hit[e] & ~prefix_hit;
      prefix_hit |= entry_hit[e];
      for (int k = 0; k < ENTRY_W; k++) begin
        if (e[k]) begin
          prefix_entry[k] |= entry_first[e];
        end
      end
    end
  end

  logic                          s1_valid_q;
  logic                          s1_lo_valid_q;
  logic [  SER_W-1:0]            s1_lo_q;
  logic [   HI_W-1:0]            s1_hi_q;
  logic [CYCLE_W-1:0]            s1_cycle_q;
  logic [  SER_W-1:0]            s1_hit_q;
  logic [ENTRY_W-1:0][SER_W-1:0] s1_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q    <= 1'b0;
      s1_lo_valid_q <= 1'b0;
      s1_cycle_q    <= '0;
      s1_hit_q      <= '0;
    end else begin
      s1_valid_q    <= enable && word_valid && prev_valid_q;
      s1_lo_valid_q <= prev_valid_q;
      s1_cycle_q    <= prev_cycle_q;
      s1_hit_q      <= prefix_hit;
    end
  end

  always_ff @(posedge clk) begin
    s1_lo_q    <= prev_q;
    s1_hi_q    <= word[HI_W-1:0];
    s1_entry_q <= prefix_entry;
  end

  // ==========================================================================
  // Stage 2: confirm and lowest position
  // ==========================================================================

  // The prefix already matched, so M4 to M6 are checked against the
  // complement of the received M0 to M2 rather than the table.
  logic [SER_W+HI_W-1:0]            s1_window;
  logic [     SER_W-1:0]            inverse_ok;
  logic [ FEC_LANES-1:0][SER_W-1:0] m2_hit;
  logic [     SER_W-1:0]            m2_ok;
  logic [     SER_W-1:0]            confirm;

  assign s1_window = {s1_hi_q, s1_lo_q};

  always_comb begin
    inverse_ok = '1;
    for (int i = 0; i < MARKER_W; i++) begin
      inverse_ok &= s1_window[COMP_LSB+i+:SER_W] ^ s1_window[i+:SER_W];
    end
  end

  always_comb begin
    m2_ok = '0;
    for (int e = 0; e < FEC_LANES; e++) begin
      logic [SER_W-1:0] chosen;
      m2_hit[e] = '1;
      for (int i = 0; i < M2_W; i++) begin
        m2_hit[e] &= s1_window[PREFIX_W+i+:SER_W] ^ {SER_W{!marker[e][PREFIX_W+i]}};
      end
      chosen = '1;
      for (int k = 0; k < ENTRY_W; k++) begin
        chosen &= e[k] ? s1_entry_q[k] : ~s1_entry_q[k];
      end
      m2_ok |= chosen & m2_hit[e];
    end
  end

  assign confirm = s1_hit_q & m2_ok & inverse_ok;

  // lowest confirmed position, from a prefix OR and a one-hot encode
  logic [   SER_W-1:0] seen;
  logic [   SER_W-1:0] lowest;
  logic                any_confirm;
  logic [BITOFS_W-1:0] first_pos;

  always_comb begin
    seen = confirm;
    for (int s = 0; s < SPAN_STEPS; s++) begin
      seen |= seen << (1 << s);
    end
    lowest      = confirm & ~(seen << 1);
    any_confirm = seen[SER_W-1];
    for (int k = 0; k < BITOFS_W; k++) begin
      first_pos[k] = |(lowest & POSITION_MASKS[k]);
    end
  end

  logic                found_q;
  logic [BITOFS_W-1:0] found_pos_q;
  logic                out_valid_q;
  logic [ CYCLE_W-1:0] out_cycle_q;
  logic [   SER_W-1:0] out_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q     <= 1'b0;
      found_pos_q <= '0;
      out_valid_q <= 1'b0;
      out_cycle_q <= '0;
    end else begin
      found_q     <= s1_valid_q && any_confirm;
      found_pos_q <= first_pos;
      out_valid_q <= s1_lo_valid_q;
      out_cycle_q <= s1_cycle_q;
    end
  end

  always_ff @(posedge clk) begin
    out_word_q <= s1_lo_q;
  end

  assign found     = found_q;
  assign found_pos = found_pos_q;
  assign out_valid = out_valid_q;
  assign out_cycle = out_cycle_q;
  assign out_word  = out_word_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_found_valid: assert property (@(posedge clk) disable iff (!rst_n)
    found |-> out_valid);
  a_found_enabled: assert property (@(posedge clk) disable iff (!rst_n)
    found |-> $past(enable, 2));
  a_cycle_step: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && $past(out_valid) |-> out_cycle == $past(out_cycle) + 1'b1);
  a_found_known: assert property (@(posedge clk) disable iff (!rst_n)
    found |-> !$isunknown(found_pos));
  // every offered word entered the search two edges before
  a_offer_has_word: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> $past(prev_valid_q, 2));
  // verilog_format: on
`endif

endmodule
