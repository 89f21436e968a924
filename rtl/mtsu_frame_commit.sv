// ============================================================================
// mtsu_frame_commit.sv : pairs end records with stamps
// ============================================================================

module mtsu_frame_commit
  import mtsu_pkg::*;
#(
    parameter  cfg_t CFG         = CFG_DEFAULT,
    parameter  type  end_rec_t   = logic,
    parameter  type  desc_t      = logic,
    localparam int   DESC_ADDR_W = $clog2(CFG.desc_depth)
) (
    input logic clk,
    input logic rst_n,

    input logic   stamp_valid,
    input stamp_t stamp,

    input  logic     [  DESC_ADDR_W:0] end_ptr,
    input  logic     [      NUM_W-1:0] resolved,
    output logic                       end_re,
    output logic     [DESC_ADDR_W-1:0] end_raddr,
    input  end_rec_t                   end_rdata,

    output logic                    desc_we,
    output logic  [DESC_ADDR_W-1:0] desc_waddr,
    output desc_t                   desc_wdata,
    output logic  [  DESC_ADDR_W:0] commit_ptr,

    output logic frame,
    output logic frame_err,
    output logic trunc,
    output logic resync
);

  // Stamps wait here only for frames still being written, at most one start
  // per word, so sixteen entries leave a wide margin.
  localparam int STAMP_DEPTH = 16;
  localparam int STAMP_CNT_W = $clog2(STAMP_DEPTH + 1);

  // ==========================================================================
  // Stamp FIFO
  // ==========================================================================

  logic                     fifo_ready;
  logic                     head_valid;
  stamp_t                   head;
  logic                     head_pop;
  logic   [STAMP_CNT_W-1:0] fifo_count;

  mtsu_fifo #(
      .WIDTH($bits(stamp_t)),
      .DEPTH(STAMP_DEPTH)
  ) u_stamp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (stamp_valid),
      .in_ready (fifo_ready),
      .in_data  (stamp),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Pairing
  // ==========================================================================

  // The end record pointer and the resolved number are delayed one cycle
  // together, so a record read from the RAM is always one already written.
  logic        [  DESC_ADDR_W:0] end_ptr_q;
  logic        [      NUM_W-1:0] resolved_q;
  logic        [DESC_ADDR_W-1:0] cm_idx_q;
  logic                          cm_lap_q;
  logic                          pending;
  logic signed [      NUM_W-1:0] num_diff;
  logic signed [      NUM_W-1:0] resolved_diff;
  logic                          match;
  logic                          stale;
  logic                          ahead;
  logic                          advance;
  logic        [DESC_ADDR_W-1:0] cm_idx_next;
  logic                          cm_lap_next;

  assign pending       = ({cm_lap_q, cm_idx_q} != end_ptr_q);
  assign num_diff      = head.num - end_rdata.num;
  assign resolved_diff = head.num - resolved_q;

  assign match         = head_valid && pending && (num_diff == '0);
  assign ahead         = head_valid && pending && (num_diff > 0);
  assign stale         = head_valid && (pending ? (num_diff < 0) : (resolved_diff < 0));
  assign advance       = match || ahead;
  assign head_pop      = match || stale;

  always_comb begin
    cm_idx_next = cm_idx_q;
    cm_lap_next = cm_lap_q;
    if (advance) begin
      if (int'(cm_idx_q) == CFG.desc_depth - 1) begin
        cm_idx_next = '0;
        cm_lap_next = !cm_lap_q;
      end else begin
        cm_idx_next = cm_idx_q + 1'b1;
      end
    end
  end

  assign end_re     = 1'b1;
  assign end_raddr  = cm_idx_next;
  assign commit_ptr = {cm_lap_q, cm_idx_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_ptr_q  <= '0;
      resolved_q <= '0;
      cm_idx_q   <= '0;
      cm_lap_q   <= 1'b0;
      frame      <= 1'b0;
      frame_err  <= 1'b0;
      trunc      <= 1'b0;
      resync     <= 1'b0;
    end else begin
      end_ptr_q  <= end_ptr;
      resolved_q <= resolved;
      cm_idx_q   <= cm_idx_next;
      cm_lap_q   <= cm_lap_next;
      frame      <= advance;
      frame_err  <= advance && end_rdata.err;
      trunc      <= advance && end_rdata.trunc;
      resync     <= ahead;
    end
  end

  // ==========================================================================
  // Descriptor write
  // ==========================================================================

  always_comb begin
    desc_wdata           = '0;
    desc_wdata.addr      = end_rdata.addr;
    desc_wdata.len       = end_rdata.len;
    desc_wdata.last_beat = end_rdata.last_beat;
    desc_wdata.err       = end_rdata.err;
    desc_wdata.trunc     = end_rdata.trunc;
    desc_wdata.status    = STAT_INVALID;
    if (match) begin
      desc_wdata.sec    = head.sec;
      desc_wdata.ns     = head.ns;
      desc_wdata.frac   = head.frac;
      desc_wdata.epoch  = head.epoch;
      desc_wdata.status = head.status;
    end
  end

  assign desc_we    = advance;
  assign desc_waddr = cm_idx_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_stamp_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> fifo_ready);
  a_start_number_match :
  assert property (@(posedge clk) disable iff (!rst_n) !ahead);
  a_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (end_ptr_q[DESC_ADDR_W] == cm_lap_q) ? (end_ptr_q[DESC_ADDR_W-1:0] >= cm_idx_q)
                                         : (end_ptr_q[DESC_ADDR_W-1:0] <= cm_idx_q));
  a_stamp_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) <= STAMP_DEPTH);
`endif

endmodule
