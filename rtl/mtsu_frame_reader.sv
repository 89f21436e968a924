// ============================================================================
// mtsu_frame_reader.sv : committed frames to AXI4-Stream
// ============================================================================

module mtsu_frame_reader
  import mtsu_pkg::*;
#(
    parameter  cfg_t CFG         = CFG_DEFAULT,
    parameter  type  desc_t      = logic,
    parameter  type  axis_req_t  = mtsu_pkg::axis_req_t,
    parameter  type  axis_rsp_t  = mtsu_pkg::axis_rsp_t,
    localparam int   BUF_ADDR_W  = $clog2(CFG.frame_words),
    localparam int   DESC_ADDR_W = $clog2(CFG.desc_depth),
    localparam int   RAM_W       = AXIS_DATA_W + AXIS_DATA_W / 32
) (
    input logic clk,
    input logic rst_n,

    input  logic  [  DESC_ADDR_W:0] commit_ptr,
    output logic                    desc_re,
    output logic  [DESC_ADDR_W-1:0] desc_raddr,
    input  desc_t                   desc_rdata,
    output logic                    desc_release,

    output logic                  buf_re,
    output logic [BUF_ADDR_W-1:0] buf_raddr,
    input  logic [     RAM_W-1:0] buf_rdata,
    output logic                  buf_release,

    output axis_req_t axis_req,
    input  axis_rsp_t axis_rsp,

    output logic perr
);

  // Both FIFOs are sized for a full-rate loop of one RAM read latency plus one
  // registered credit, so neither throttles a one-beat-per-cycle stream.
  localparam int DFIFO_DEPTH = 4;
  localparam int OFIFO_DEPTH = 4;
  localparam int DCNT_W = $clog2(DFIFO_DEPTH + 1);
  localparam int OCNT_W = $clog2(OFIFO_DEPTH + 1);
  localparam int PAR_W = AXIS_DATA_W / 32;
  localparam int BEAT_IDX_W = LEN_W - 5;

  typedef struct packed {
    logic [AXIS_DATA_W-1:0] tdata;
    logic [AXIS_KEEP_W-1:0] tkeep;
    logic                   tlast;
    tuser_t                 tuser;
  } beat_t;

  function automatic logic [BUF_ADDR_W-1:0] next_addr(input logic [BUF_ADDR_W-1:0] a);
    return (int'(a) == CFG.frame_words - 1) ? '0 : a + 1'b1;
  endfunction

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  logic  [DESC_ADDR_W-1:0] rd_idx_q;
  logic                    rd_lap_q;
  logic                    desc_inflight_q;
  logic                    dfifo_valid;
  desc_t                   dfifo_head;
  logic                    dfifo_pop;
  logic  [     DCNT_W-1:0] dfifo_count;
  logic                    dfifo_ready;

  assign desc_re      = ({rd_lap_q, rd_idx_q} != commit_ptr)
                     && ((int'(dfifo_count) + int'(desc_inflight_q)) < DFIFO_DEPTH);
  assign desc_raddr = rd_idx_q;
  assign desc_release = desc_re;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_idx_q        <= '0;
      rd_lap_q        <= 1'b0;
      desc_inflight_q <= 1'b0;
    end else begin
      desc_inflight_q <= desc_re;
      if (desc_re) begin
        if (int'(rd_idx_q) == CFG.desc_depth - 1) begin
          rd_idx_q <= '0;
          rd_lap_q <= !rd_lap_q;
        end else begin
          rd_idx_q <= rd_idx_q + 1'b1;
        end
      end
    end
  end

  mtsu_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DFIFO_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (desc_inflight_q),
      .in_ready (dfifo_ready),
      .in_data  (desc_rdata),
      .out_valid(dfifo_valid),
      .out_ready(dfifo_pop),
      .out_data (dfifo_head),
      .count    (dfifo_count)
  );

  // ==========================================================================
  // Beat reads
  // ==========================================================================

  logic [BEAT_IDX_W-1:0] beat_q;
  logic [BUF_ADDR_W-1:0] addr_q;
  logic                  beat_inflight_q;
  logic [    OCNT_W-1:0] ofifo_count;
  logic                  issue;
  logic                  issue_first;
  logic                  issue_last;

  assign issue       = dfifo_valid && ((int'(ofifo_count) + int'(beat_inflight_q)) < OFIFO_DEPTH);
  assign issue_first = (beat_q == '0);
  assign issue_last  = (beat_q == dfifo_head.last_beat);
  assign buf_re      = issue;
  assign buf_raddr   = issue_first ? dfifo_head.addr : addr_q;
  assign buf_release = issue;
  assign dfifo_pop   = issue && issue_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q          <= '0;
      addr_q          <= '0;
      beat_inflight_q <= 1'b0;
    end else begin
      beat_inflight_q <= issue;
      if (issue) begin
        beat_q <= issue_last ? '0 : beat_q + 1'b1;
        addr_q <= next_addr(buf_raddr);
      end
    end
  end

  // ==========================================================================
  // Beat metadata
  // ==========================================================================

  logic                     meta_first_q;
  logic                     meta_last_q;
  logic   [AXIS_KEEP_W-1:0] meta_keep_q;
  tuser_t                   meta_user_q;
  tuser_t                   head_user;
  logic                     poison_q;
  logic   [AXIS_KEEP_W-1:0] last_keep;

  always_comb begin
    last_keep = '1;
    if (dfifo_head.len[4:0] != 5'd0) begin
      last_keep = (AXIS_KEEP_W'(1) << dfifo_head.len[4:0]) - 1'b1;
    end
  end

  always_comb begin
    head_user        = '0;
    head_user.sec    = dfifo_head.sec;
    head_user.ns     = dfifo_head.ns;
    head_user.frac   = dfifo_head.frac;
    head_user.epoch  = dfifo_head.epoch;
    head_user.status = dfifo_head.status;
    head_user.err    = dfifo_head.err;
    head_user.trunc  = dfifo_head.trunc;
    head_user.fcs    = dfifo_head.fcs;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_first_q <= 1'b0;
      meta_last_q  <= 1'b0;
      meta_keep_q  <= '0;
      meta_user_q  <= '0;
    end else if (issue) begin
      meta_first_q <= issue_first;
      meta_last_q  <= issue_last;
      meta_keep_q  <= issue_last ? last_keep : '1;
      meta_user_q  <= head_user;
    end
  end

  // ==========================================================================
  // Parity check
  // ==========================================================================

  logic  [PAR_W-1:0] lane_perr;
  logic              perr_now;
  beat_t             beat;

  always_comb begin
    for (int p = 0; p < PAR_W; p++) begin
      lane_perr[p] = ^{buf_rdata[AXIS_DATA_W+p], buf_rdata[32*p+:32]};
    end
  end

  assign perr_now = |lane_perr;

  logic unused_rsvd;
  assign unused_rsvd = ^meta_user_q.rsvd;

  always_comb begin
    beat       = '0;
    beat.tdata = buf_rdata[AXIS_DATA_W-1:0];
    beat.tkeep = meta_keep_q;
    beat.tlast = meta_last_q;
    if (meta_first_q) begin
      beat.tuser.sec    = meta_user_q.sec;
      beat.tuser.ns     = meta_user_q.ns;
      beat.tuser.frac   = meta_user_q.frac;
      beat.tuser.epoch  = meta_user_q.epoch;
      beat.tuser.status = meta_user_q.status;
    end
    if (meta_last_q) begin
      beat.tuser.err   = meta_user_q.err || poison_q || perr_now;
      beat.tuser.trunc = meta_user_q.trunc;
      beat.tuser.fcs   = meta_user_q.fcs;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= 1'b0;
      perr     <= 1'b0;
    end else begin
      perr <= beat_inflight_q && perr_now;
      if (beat_inflight_q) begin
        poison_q <= !meta_last_q && (poison_q || perr_now);
      end
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  logic  ofifo_ready;
  logic  out_valid;
  beat_t out_beat;

  // The FIFO head is a register, so every stream output leaves a flop.
  mtsu_fifo_reg #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OFIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_inflight_q),
      .in_ready (ofifo_ready),
      .in_data  (beat),
      .out_valid(out_valid),
      .out_ready(axis_rsp.tready),
      .out_data (out_beat),
      .count    (ofifo_count)
  );

  // The head register has no reset, so TLAST is gated by TVALID to be
  // known from reset on.
  always_comb begin
    axis_req        = '0;
    axis_req.tvalid = out_valid;
    axis_req.tdata  = out_beat.tdata;
    axis_req.tkeep  = out_beat.tkeep;
    axis_req.tlast  = out_valid && out_beat.tlast;
    axis_req.tuser  = out_beat.tuser;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_desc_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_inflight_q |-> dfifo_ready);
  a_out_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_inflight_q |-> ofifo_ready);
  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(rd_idx_q) < CFG.desc_depth
    && (dfifo_valid ? int'(beat_q) <= int'(dfifo_head.last_beat) : beat_q == '0));
  a_first_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !$isunknown(
      {dfifo_head.addr, dfifo_head.last_beat}
  ));
`endif

`ifdef FORMAL
  f_read_range :
  assert property (@(posedge clk)
    !rst_n || (int'(rd_idx_q) < CFG.desc_depth
    && (dfifo_valid ? int'(beat_q) <= int'(dfifo_head.last_beat) : beat_q == '0)));
`endif

endmodule
