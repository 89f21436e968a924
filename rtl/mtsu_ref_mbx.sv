// ============================================================================
// mtsu_ref_mbx.sv : host offset mailbox with sequence checks
// ============================================================================

module mtsu_ref_mbx
  import mtsu_pkg::*;
#(
    parameter type ref_sample_t = mtsu_pkg::ref_sample_t,
    parameter type mbx_req_t    = mtsu_pkg::mbx_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic                enable,
    input mbx_req_t            mbx,
    input logic     [TB_W-1:0] tb,

    output logic        smp_valid,
    output ref_sample_t smp,
    input  logic        smp_ready,

    output logic accept,
    output logic reject,
    output logic overwrite
);

  // ==========================================================================
  // Sequence check
  // ==========================================================================

  // The first commit after reset or after EN is set has no reference. Every
  // commit, accepted or not, becomes the reference for the next one. While
  // EN is clear a commit is ignored.
  logic             have_prev_q;
  logic [SEQ_W-1:0] prev_q;
  logic             take;
  logic             in_sequence;

  assign take        = mbx.commit && enable;
  assign in_sequence = !have_prev_q || (mbx.seq == prev_q + 1'b1);

  // ==========================================================================
  // Sample channel
  // ==========================================================================

  // A waiting sample is replaced by a newer accepted one, which counts as an
  // overwrite unless the servo takes the old one in the same cycle.
  logic        valid_q;
  ref_sample_t smp_q;
  logic        accept_q;
  logic        reject_q;
  logic        overwrite_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_prev_q <= 1'b0;
      prev_q      <= '0;
      valid_q     <= 1'b0;
      smp_q       <= '0;
      accept_q    <= 1'b0;
      reject_q    <= 1'b0;
      overwrite_q <= 1'b0;
    end else begin
      accept_q    <= 1'b0;
      reject_q    <= 1'b0;
      overwrite_q <= 1'b0;

      if (!enable) begin
        have_prev_q <= 1'b0;
      end

      if (take) begin
        have_prev_q <= 1'b1;
        prev_q      <= mbx.seq;
        accept_q    <= in_sequence;
        reject_q    <= !in_sequence;
      end

      if (take && in_sequence) begin
        valid_q      <= 1'b1;
        smp_q.offset <= mbx.offset;
        smp_q.tb     <= tb;
        overwrite_q  <= valid_q && !smp_ready;
      end else if (smp_ready) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign smp_valid = valid_q;
  assign smp       = smp_q;
  assign accept    = accept_q;
  assign reject    = reject_q;
  assign overwrite = overwrite_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a waiting sample stays until taken or replaced
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q && !smp_ready |=> valid_q);

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && !smp_ready && !(take && in_sequence) |=> $stable(
      smp_q
  ));

  a_overwrite_with_accept :
  assert property (@(posedge clk) disable iff (!rst_n) overwrite_q |-> accept_q);

  a_accept_or_reject :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_q && reject_q));
`endif

endmodule
