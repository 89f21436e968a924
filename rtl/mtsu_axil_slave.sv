// ============================================================================
// mtsu_axil_slave.sv : AXI4-Lite slave with pipelined register access
// ============================================================================

module mtsu_axil_slave
  import mtsu_pkg::*;
#(
    parameter  type axil_req_t = mtsu_pkg::axil_req_t,
    parameter  type axil_rsp_t = mtsu_pkg::axil_rsp_t,
    localparam int  DATA_W     = 32,
    localparam int  STRB_W     = DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    input  axil_req_t axil_req,
    output axil_rsp_t axil_rsp,

    output logic                   wr_valid,
    output logic [AXIL_ADDR_W-1:0] wr_addr,
    output logic [     DATA_W-1:0] wr_data,
    output logic [     STRB_W-1:0] wr_strb,
    input  logic                   wr_err,

    output logic                   rd_valid,
    output logic [AXIL_ADDR_W-1:0] rd_addr,
    input  logic                   rd_rsp_valid,
    input  logic [     DATA_W-1:0] rd_rsp_data,
    input  logic                   rd_rsp_err
);

  localparam int WR_DEPTH = 2;
  localparam int RD_DEPTH = 5;

  // the read response register sits ahead of its buffer
  localparam int R_BUF_DEPTH = RD_DEPTH - 1;
  localparam int R_CNT_W = $clog2(R_BUF_DEPTH + 1);
  localparam int RESP_W = 2;
  localparam int RD_CNT_W = $clog2(RD_DEPTH + 1);
  localparam int WR_CNT_W = $clog2(WR_DEPTH + 1);

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Write address and data buffers
  // ==========================================================================

  logic                   aw_in_ready;
  logic                   aw_out_valid;
  logic [AXIL_ADDR_W-1:0] aw_out_addr;
  logic                   w_in_ready;
  logic                   w_out_valid;
  logic [     DATA_W-1:0] w_out_data;
  logic [     STRB_W-1:0] w_out_strb;
  logic [   WR_CNT_W-1:0] aw_count;
  logic [   WR_CNT_W-1:0] w_count;
  logic                   aw_room_q;
  logic                   w_room_q;
  logic                   aw_push;
  logic                   w_push;

  assign aw_push = axil_req.awvalid && axil_rsp.awready;
  assign w_push  = axil_req.wvalid && axil_rsp.wready;

  mtsu_fifo #(
      .WIDTH(AXIL_ADDR_W),
      .DEPTH(WR_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (axil_req.awaddr),
      .out_valid(aw_out_valid),
      .out_ready(wr_valid),
      .out_data (aw_out_addr),
      .count    (aw_count)
  );

  mtsu_fifo #(
      .WIDTH(DATA_W + STRB_W),
      .DEPTH(WR_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  ({axil_req.wstrb, axil_req.wdata}),
      .out_valid(w_out_valid),
      .out_ready(wr_valid),
      .out_data ({w_out_strb, w_out_data}),
      .count    (w_count)
  );

  // Buffer room is registered from the level after this cycle's transfers,
  // so each ready output is one flop and the reset gate. The buffers are
  // empty in reset, so the flops are set then and the ports accept in the
  // first cycle after the release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_room_q <= 1'b1;
      w_room_q  <= 1'b1;
    end else begin
      aw_room_q <= (aw_count + WR_CNT_W'(aw_push) - WR_CNT_W'(wr_valid)) != WR_CNT_W'(WR_DEPTH);
      w_room_q  <= (w_count + WR_CNT_W'(w_push) - WR_CNT_W'(wr_valid)) != WR_CNT_W'(WR_DEPTH);
    end
  end

  // ==========================================================================
  // Register write and response
  // ==========================================================================

  // BVALID and BRESP come from b_valid_q and b_resp_q. A response that
  // finds them stalled waits in one skid register.
  logic              b_valid_q;
  logic [RESP_W-1:0] b_resp_q;
  logic              b_skid_valid_q;
  logic [RESP_W-1:0] b_skid_resp_q;
  logic              b_load;
  logic [RESP_W-1:0] b_new_resp;

  assign wr_valid   = aw_out_valid && w_out_valid && !b_skid_valid_q;
  assign wr_addr    = aw_out_addr;
  assign wr_data    = w_out_data;
  assign wr_strb    = w_out_strb;
  assign b_new_resp = wr_err ? RESP_SLVERR : RESP_OKAY;
  assign b_load     = !b_valid_q || axil_req.bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q      <= 1'b0;
      b_resp_q       <= RESP_OKAY;
      b_skid_valid_q <= 1'b0;
      b_skid_resp_q  <= RESP_OKAY;
    end else if (b_load) begin
      b_valid_q      <= b_skid_valid_q || wr_valid;
      b_resp_q       <= b_skid_valid_q ? b_skid_resp_q : b_new_resp;
      b_skid_valid_q <= 1'b0;
    end else if (wr_valid) begin
      b_skid_valid_q <= 1'b1;
      b_skid_resp_q  <= b_new_resp;
    end
  end

  // ==========================================================================
  // Read request and response
  // ==========================================================================

  // Reads are admitted only while the response register and buffer have
  // room for every read in flight, so the register pipeline never stalls.
  logic                r_valid_q;
  logic [  RESP_W-1:0] r_resp_q;
  logic [  DATA_W-1:0] r_data_q;
  logic                r_load;
  logic                r_push;
  logic                r_buf_ready;
  logic                r_buf_valid;
  logic [  RESP_W-1:0] r_buf_resp;
  logic [  DATA_W-1:0] r_buf_data;
  logic [  RESP_W-1:0] r_new_resp;
  logic [ R_CNT_W-1:0] r_count;
  logic [RD_CNT_W-1:0] r_held;
  logic [RD_CNT_W-1:0] inflight_q;
  logic [RD_CNT_W-1:0] r_open_next;
  logic                ar_room_q;
  logic                r_taken;

  assign r_held = RD_CNT_W'(r_count) + RD_CNT_W'(r_valid_q);
  assign rd_valid = axil_req.arvalid && axil_rsp.arready;
  assign rd_addr = axil_req.araddr;
  assign r_taken = r_valid_q && axil_req.rready;

  // Reads held or in flight after this cycle. A response moving from the
  // register side into the buffer leaves the sum unchanged.
  assign r_open_next = r_held + inflight_q + RD_CNT_W'(rd_valid) - RD_CNT_W'(r_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      ar_room_q  <= 1'b1;
    end else begin
      inflight_q <= inflight_q + RD_CNT_W'(rd_valid) - RD_CNT_W'(rd_rsp_valid);
      ar_room_q  <= r_open_next < RD_CNT_W'(RD_DEPTH);
    end
  end

  assign r_new_resp = rd_rsp_err ? RESP_SLVERR : RESP_OKAY;
  assign r_load     = !r_valid_q || axil_req.rready;
  assign r_push     = rd_rsp_valid && !(r_load && !r_buf_valid);

  mtsu_fifo #(
      .WIDTH(RESP_W + DATA_W),
      .DEPTH(R_BUF_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (r_push),
      .in_ready (r_buf_ready),
      .in_data  ({r_new_resp, rd_rsp_data}),
      .out_valid(r_buf_valid),
      .out_ready(r_load),
      .out_data ({r_buf_resp, r_buf_data}),
      .count    (r_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
      r_data_q  <= '0;
    end else if (r_load) begin
      r_valid_q <= r_buf_valid || rd_rsp_valid;
      r_resp_q  <= r_buf_valid ? r_buf_resp : r_new_resp;
      r_data_q  <= r_buf_valid ? r_buf_data : rd_rsp_data;
    end
  end

  // the buffers' own ready outputs are replaced by the room flops, and
  // AWPROT and ARPROT are not checked
  logic unused_slave;
  assign unused_slave = ^{aw_in_ready, w_in_ready, axil_req.awprot, axil_req.arprot};

  // ==========================================================================
  // Responses
  // ==========================================================================

  always_comb begin
    axil_rsp         = '0;
    axil_rsp.awready = rst_n && aw_room_q;
    axil_rsp.wready  = rst_n && w_room_q;
    axil_rsp.bvalid  = b_valid_q;
    axil_rsp.bresp   = b_resp_q;
    axil_rsp.arready = rst_n && ar_room_q;
    axil_rsp.rvalid  = r_valid_q;
    axil_rsp.rresp   = r_resp_q;
    axil_rsp.rdata   = r_data_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [WR_CNT_W:0] aw_open_q;
  logic [WR_CNT_W:0] w_open_q;
  logic [RD_CNT_W:0] ar_open_q;
  logic              aw_fire;
  logic              w_fire;
  logic              b_fire;
  logic              ar_fire;
  logic              r_fire;

  assign aw_fire = axil_req.awvalid && axil_rsp.awready;
  assign w_fire  = axil_req.wvalid && axil_rsp.wready;
  assign b_fire  = axil_rsp.bvalid && axil_req.bready;
  assign ar_fire = axil_req.arvalid && axil_rsp.arready;
  assign r_fire  = axil_rsp.rvalid && axil_req.rready;

  // requests without a response yet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + (WR_CNT_W + 1)'(aw_fire) - (WR_CNT_W + 1)'(b_fire);
      w_open_q  <= w_open_q + (WR_CNT_W + 1)'(w_fire) - (WR_CNT_W + 1)'(b_fire);
      ar_open_q <= ar_open_q + (RD_CNT_W + 1)'(ar_fire) - (RD_CNT_W + 1)'(r_fire);
    end
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !axil_rsp.awready && !axil_rsp.wready && !axil_rsp.arready);
  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !axil_rsp.bvalid && !axil_rsp.rvalid);

  // the room flops track the buffer levels
  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_room_q == aw_in_ready);
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_room_q == w_in_ready);
  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_room_q == (r_held + inflight_q < RD_CNT_W'(RD_DEPTH)));

  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_req.awvalid && !axil_rsp.awready |=> axil_req.awvalid && $stable(
      axil_req.awaddr
  ));
  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_req.wvalid && !axil_rsp.wready
    |=> axil_req.wvalid && $stable(
      axil_req.wdata
  ) && $stable(
      axil_req.wstrb
  ));
  a_arvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_req.arvalid && !axil_rsp.arready |=> axil_req.arvalid && $stable(
      axil_req.araddr
  ));
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.bvalid && !axil_req.bready |=> axil_rsp.bvalid && $stable(
      axil_rsp.bresp
  ));
  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.rvalid && !axil_req.rready
    |=> axil_rsp.rvalid && $stable(
      axil_rsp.rdata
  ) && $stable(
      axil_rsp.rresp
  ));

  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.bvalid |-> aw_open_q != '0 && w_open_q != '0);
  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) axil_rsp.rvalid |-> ar_open_q != '0);
  a_rd_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> inflight_q != '0);
  a_r_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_push |-> r_buf_ready);
  a_b_skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) b_skid_valid_q |-> b_valid_q);
  a_r_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(r_held) + int'(inflight_q) <= RD_DEPTH);
  a_r_buffer_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) !r_buf_valid || r_valid_q);
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(ar_open_q) <= RD_DEPTH && int'(aw_open_q) <= 2 * WR_DEPTH + 1
    && int'(w_open_q) <= 2 * WR_DEPTH + 1);
`endif

endmodule
