// ============================================================================
// mtsu_fec_dec_order.sv : block order checker of the decoder harness
// ============================================================================

module mtsu_fec_dec_order
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // blocks at the point of observation
    input logic      valid,
    input fec_word_t word,

    // the followed codeword
    input tag_t                t_tag,
    input logic [  LANE_W-1:0] t_phys,
    input logic [CDEPTH_W-1:0] t_depth,
    input logic                t_am,
    input logic                t_whole,
    input logic                t_killed,

    output logic done,
    output logic seen
);

  localparam int MARKER_FIRST = AM_XC;

  // Bit 0 of the tag marks the followed codeword. Bit 1 of every other
  // codeword tells whether its row 0 came after the followed one's.
  logic followed;
  logic newer;
  logic older;
  logic last;

  assign followed = word.tag[0] == t_tag[0];
  assign newer    = !followed && word.tag[1] == t_tag[1];
  assign older    = !followed && word.tag[1] != t_tag[1];
  assign last     = int'(word.idx) == CW_XC - 1;

  // blocks of the followed codeword seen so far, and the slot due next
  logic                done_q;
  logic                seen_q;
  logic [XC_IDX_W-1:0] count_q;
  logic [XC_IDX_W-1:0] next;

  assign next = (t_am ? XC_IDX_W'(MARKER_FIRST) : '0) + count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      seen_q  <= 1'b0;
      count_q <= '0;
    end else begin
      if (valid && followed) begin
        seen_q  <= 1'b1;
        count_q <= count_q + 1'b1;
        if (last) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done = done_q;
  assign seen = seen_q;

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic followed_ok;
  logic newer_ok;
  logic older_ok;
  logic track_ok;

  // The followed codeword passes whole, once, in slot order, with its own
  // tag, lane and depth, and only after the buffer has committed it.
  assign followed_ok = !valid || !followed
                    || (t_whole && !t_killed && !done_q && word.idx == next
                    && word.tag == t_tag && word.phys == t_phys && word.depth == t_depth
                    && word.am == (t_am && int'(word.idx) == MARKER_FIRST));

  // codewords after it pass after it, and those before it ahead of it
  assign newer_ok = !valid || !newer || done_q || t_killed;
  assign older_ok = !valid || !older || !seen_q;

  assign track_ok = (!seen_q || t_whole) && (!done_q || seen_q) && (int'(next) < CW_XC || done_q);

`ifdef FORMAL
  f_followed :
  assert property (@(posedge clk) !rst_n || followed_ok);
  f_newer :
  assert property (@(posedge clk) !rst_n || newer_ok);
  f_older :
  assert property (@(posedge clk) !rst_n || older_ok);
  f_track :
  assert property (@(posedge clk) !rst_n || track_ok);
`else
  a_followed :
  assert property (@(posedge clk) disable iff (!rst_n) valid && followed |->
    t_whole && !t_killed && !done_q && word.idx == next
    && word.tag == t_tag && word.phys == t_phys && word.depth == t_depth
    && word.am == (t_am && int'(word.idx) == MARKER_FIRST));
  a_newer :
  assert property (@(posedge clk) disable iff (!rst_n) valid && newer |-> done_q || t_killed);
  a_older :
  assert property (@(posedge clk) disable iff (!rst_n) valid && older |-> !seen_q);
  a_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok);
`endif

endmodule
