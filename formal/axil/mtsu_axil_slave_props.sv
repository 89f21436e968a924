// ============================================================================
// mtsu_axil_slave_props.sv : proof harness for mtsu_axil_slave
// ============================================================================

module mtsu_axil_slave_props
  import mtsu_pkg::*;
#(
    parameter int  CYCLES   = 4000,
    parameter int  SEQ_W    = 3,
    parameter int  RSP_GAP  = 2,
    parameter int  WAIT_MAX = 3,
    localparam int WAIT_W   = 4
) (
`ifdef FORMAL
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        wvalid,
    input logic        bready,
    input logic        arvalid,
    input logic        rready,
    input logic        rsp_in,
    input logic [31:0] rsp_data_in
`endif
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // stimulus of the simulation run
`ifndef FORMAL
  logic             clk;
  logic             rst_n;
  logic             awvalid;
  logic             wvalid;
  logic             bready;
  logic             arvalid;
  logic             rready;
  logic             rsp_in;
  logic [     31:0] rsp_data_in;
  logic [SEQ_W-1:0] mark_in;
`endif

  // ==========================================================================
  // Marked transfers
  // ==========================================================================

  // Every transfer is numbered per channel modulo 2^SEQ_W, and those whose
  // number equals mark_q carry a one in bit 0. Fewer than 2^SEQ_W transfers
  // are ever open, so one marked transfer is open at most. The proof leaves
  // mark_q unreset, which makes it a free constant.
  logic [SEQ_W-1:0] mark_q;
  logic [SEQ_W-1:0] aw_seq_q;
  logic [SEQ_W-1:0] w_seq_q;
  logic [SEQ_W-1:0] wr_seq_q;
  logic [SEQ_W-1:0] b_seq_q;
  logic [SEQ_W-1:0] ar_seq_q;
  logic [SEQ_W-1:0] rd_seq_q;
  logic [SEQ_W-1:0] rsp_seq_q;
  logic [SEQ_W-1:0] r_seq_q;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    mark_q <= mark_q;
  end
`else
  assign mark_q = mark_in;
`endif

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  axil_req_t                   req;
  axil_rsp_t                   rsp;
  logic                        wr_valid;
  logic      [AXIL_ADDR_W-1:0] wr_addr;
  logic      [           31:0] wr_data;
  logic      [            3:0] wr_strb;
  logic                        wr_err;
  logic                        rd_valid;
  logic      [AXIL_ADDR_W-1:0] rd_addr;
  logic                        rd_rsp_valid;
  logic      [           31:0] rd_rsp_data;

  always_comb begin
    req         = '0;
    req.awvalid = awvalid;
    req.awaddr  = AXIL_ADDR_W'(aw_seq_q == mark_q);
    req.wvalid  = wvalid;
    req.wdata   = 32'(w_seq_q == mark_q);
    req.wstrb   = 4'hf;
    req.bready  = bready;
    req.arvalid = arvalid;
    req.araddr  = AXIL_ADDR_W'(ar_seq_q == mark_q);
    req.rready  = rready;
  end

  // The register side answers reads in order and fails the marked write.
  assign wr_err       = wr_addr[0];
  assign rd_rsp_valid = rsp_in;
  assign rd_rsp_data  = {rsp_data_in[31:1], rsp_seq_q == mark_q};

  mtsu_axil_slave u_slave (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil_req    (req),
      .axil_rsp    (rsp),
      .wr_valid    (wr_valid),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .wr_strb     (wr_strb),
      .wr_err      (wr_err),
      .rd_valid    (rd_valid),
      .rd_addr     (rd_addr),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data (rd_rsp_data),
      .rd_rsp_err  (1'b0)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && rsp.awready;
  assign w_fire  = wvalid && rsp.wready;
  assign b_fire  = rsp.bvalid && bready;
  assign ar_fire = arvalid && rsp.arready;
  assign r_fire  = rsp.rvalid && rready;

  logic [SEQ_W-1:0] aw_open;
  logic [SEQ_W-1:0] w_open;
  logic [SEQ_W-1:0] ar_open;
  logic [SEQ_W-1:0] rd_open;
  logic             b_owed;
  logic             r_owed;

  assign aw_open = aw_seq_q - b_seq_q;
  assign w_open  = w_seq_q - b_seq_q;
  assign ar_open = ar_seq_q - r_seq_q;
  assign rd_open = rd_seq_q - rsp_seq_q;
  assign b_owed  = (aw_open != '0) && (w_open != '0);
  assign r_owed  = (ar_open != '0);

  // A write half may wait for its other half, so it counts as stalled only
  // while the master is no further ahead on its own channel.
  logic aw_stall;
  logic w_stall;
  logic ar_stall;

  assign aw_stall = awvalid && !rsp.awready && bready && (aw_open <= w_open);
  assign w_stall  = wvalid && !rsp.wready && bready && (w_open <= aw_open);
  assign ar_stall = arvalid && !rsp.arready && rready;

  // held valids, held responses and waits, cleared by reset
  logic              aw_held_q;
  logic              w_held_q;
  logic              ar_held_q;
  logic              b_held_q;
  logic              r_held_q;
  logic [       1:0] bresp_q;
  logic [       1:0] rresp_q;
  logic [      31:0] rdata_q;
  logic [WAIT_W-1:0] rsp_wait_q;
  logic [WAIT_W-1:0] b_wait_q;
  logic [WAIT_W-1:0] r_wait_q;
  logic [WAIT_W-1:0] aw_wait_q;
  logic [WAIT_W-1:0] w_wait_q;
  logic [WAIT_W-1:0] ar_wait_q;

  function automatic logic [WAIT_W-1:0] wait_next(input logic [WAIT_W-1:0] count,
                                                  input logic waiting);
    if (!waiting) begin
      return '0;
    end
    return (count == '1) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seq_q   <= '0;
      w_seq_q    <= '0;
      wr_seq_q   <= '0;
      b_seq_q    <= '0;
      ar_seq_q   <= '0;
      rd_seq_q   <= '0;
      rsp_seq_q  <= '0;
      r_seq_q    <= '0;
      aw_held_q  <= 1'b0;
      w_held_q   <= 1'b0;
      ar_held_q  <= 1'b0;
      b_held_q   <= 1'b0;
      r_held_q   <= 1'b0;
      bresp_q    <= '0;
      rresp_q    <= '0;
      rdata_q    <= '0;
      rsp_wait_q <= '0;
      b_wait_q   <= '0;
      r_wait_q   <= '0;
      aw_wait_q  <= '0;
      w_wait_q   <= '0;
      ar_wait_q  <= '0;
    end else begin
      aw_seq_q   <= aw_seq_q + SEQ_W'(aw_fire);
      w_seq_q    <= w_seq_q + SEQ_W'(w_fire);
      wr_seq_q   <= wr_seq_q + SEQ_W'(wr_valid);
      b_seq_q    <= b_seq_q + SEQ_W'(b_fire);
      ar_seq_q   <= ar_seq_q + SEQ_W'(ar_fire);
      rd_seq_q   <= rd_seq_q + SEQ_W'(rd_valid);
      rsp_seq_q  <= rsp_seq_q + SEQ_W'(rd_rsp_valid);
      r_seq_q    <= r_seq_q + SEQ_W'(r_fire);
      aw_held_q  <= awvalid && !rsp.awready;
      w_held_q   <= wvalid && !rsp.wready;
      ar_held_q  <= arvalid && !rsp.arready;
      b_held_q   <= rsp.bvalid && !bready;
      r_held_q   <= rsp.rvalid && !rready;
      bresp_q    <= rsp.bresp;
      rresp_q    <= rsp.rresp;
      rdata_q    <= rsp.rdata;
      rsp_wait_q <= wait_next(rsp_wait_q, (rd_open != '0) && !rd_rsp_valid);
      b_wait_q   <= wait_next(b_wait_q, b_owed && bready && !b_fire);
      r_wait_q   <= wait_next(r_wait_q, r_owed && rready && !r_fire);
      aw_wait_q  <= wait_next(aw_wait_q, aw_stall);
      w_wait_q   <= wait_next(w_wait_q, w_stall);
      ar_wait_q  <= wait_next(ar_wait_q, ar_stall);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // master and register side
  f_reset_first :
  assume property (@(posedge clk) !init_q || !rst_n);
  f_aw_hold :
  assume property (@(posedge clk) !rst_n || !aw_held_q || awvalid);
  f_w_hold :
  assume property (@(posedge clk) !rst_n || !w_held_q || wvalid);
  f_ar_hold :
  assume property (@(posedge clk) !rst_n || !ar_held_q || arvalid);
  f_rsp_owed :
  assume property (@(posedge clk) !rst_n || !rd_rsp_valid || (rd_open != '0));
  f_rsp_gap :
  assume property (@(posedge clk) !rst_n || (rsp_wait_q < RSP_GAP));

  // reset
  f_reset_ready :
  assert property (@(posedge clk) rst_n || (!rsp.awready && !rsp.wready && !rsp.arready));
  f_reset_quiet :
  assert property (@(posedge clk) rst_n || (!rsp.bvalid && !rsp.rvalid));

  // one response per request, in order
  f_write_pair :
  assert property (@(posedge clk) !rst_n || !wr_valid || (wr_addr[0] == wr_data[0]));
  f_write_order :
  assert property (@(posedge clk) !rst_n || !wr_valid || (wr_addr[0] == (wr_seq_q == mark_q)));
  f_b_owed :
  assert property (@(posedge clk) !rst_n || !rsp.bvalid || b_owed);
  f_b_order :
  assert property (@(posedge clk)
    !rst_n || !b_fire || ((rsp.bresp == RESP_SLVERR) == (b_seq_q == mark_q)));
  f_read_order :
  assert property (@(posedge clk) !rst_n || !rd_valid || (rd_addr[0] == (rd_seq_q == mark_q)));
  f_r_owed :
  assert property (@(posedge clk) !rst_n || !rsp.rvalid || r_owed);
  f_r_order :
  assert property (@(posedge clk) !rst_n || !r_fire || (rsp.rdata[0] == (r_seq_q == mark_q)));
  f_open_bound :
  assert property (@(posedge clk) !rst_n || ((aw_open <= 5) && (w_open <= 5) && (ar_open <= 5)));

  // responses held under backpressure
  f_b_stable :
  assert property (@(posedge clk) !rst_n || !b_held_q || (rsp.bvalid && (rsp.bresp == bresp_q)));
  f_r_stable :
  assert property (@(posedge clk)
    !rst_n || !r_held_q || (rsp.rvalid && (rsp.rresp == rresp_q) && (rsp.rdata == rdata_q)));

  // progress while the master is ready
  f_b_progress :
  assert property (@(posedge clk) !rst_n || (b_wait_q < WAIT_MAX));
  f_r_progress :
  assert property (@(posedge clk) !rst_n || (r_wait_q < WAIT_MAX));
  f_aw_progress :
  assert property (@(posedge clk) !rst_n || (aw_wait_q < WAIT_MAX));
  f_w_progress :
  assert property (@(posedge clk) !rst_n || (w_wait_q < WAIT_MAX));
  f_ar_progress :
  assert property (@(posedge clk) !rst_n || (ar_wait_q < WAIT_MAX));
`else
  // reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !rsp.awready && !rsp.wready && !rsp.arready);
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rsp.bvalid && !rsp.rvalid);

  // one response per request, in order
  a_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_addr[0] == wr_data[0]);
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> wr_addr[0] == (wr_seq_q == mark_q));
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.bvalid |-> b_owed);
  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> (rsp.bresp == RESP_SLVERR) == (b_seq_q == mark_q));
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid |-> rd_addr[0] == (rd_seq_q == mark_q));
  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.rvalid |-> r_owed);
  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> rsp.rdata[0] == (r_seq_q == mark_q));
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 5 && w_open <= 5 && ar_open <= 5);

  // responses held under backpressure
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp.bvalid && !bready |=> rsp.bvalid && $stable(
      rsp.bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp.rvalid && !rready |=> rsp.rvalid && $stable(
      rsp.rresp
  ) && $stable(
      rsp.rdata
  ));

  // progress while the master is ready
  a_b_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    not ((b_owed && bready && !b_fire) [* WAIT_MAX]));
  a_r_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    not ((r_owed && rready && !r_fire) [* WAIT_MAX]));
  a_aw_progress :
  assert property (@(posedge clk) disable iff (!rst_n) not (aw_stall [* WAIT_MAX]));
  a_w_progress :
  assert property (@(posedge clk) disable iff (!rst_n) not (w_stall [* WAIT_MAX]));
  a_ar_progress :
  assert property (@(posedge clk) disable iff (!rst_n) not (ar_stall [* WAIT_MAX]));

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  int writes = 0;
  int reads = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (rst_n && b_fire && (b_seq_q == mark_q)) begin
      writes++;
    end
    if (rst_n && r_fire && (r_seq_q == mark_q)) begin
      reads++;
    end
  end

  // The register side answers every read after one or two cycles.
  always @(negedge clk) begin
    rsp_in = (rd_open != '0) && ((rsp_wait_q == RSP_GAP - 1) || ($urandom_range(1) == 0));
  end

  initial begin
    mark_in = SEQ_W'($urandom);
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n       = ($urandom_range(999) != 0);
      awvalid     = (aw_held_q && rst_n) || ($urandom_range(99) < 40);
      wvalid      = (w_held_q && rst_n) || ($urandom_range(99) < 40);
      arvalid     = (ar_held_q && rst_n) || ($urandom_range(99) < 40);
      bready      = ($urandom_range(99) < 60);
      rready      = ($urandom_range(99) < 60);
      rsp_data_in = $urandom;
    end
    @(negedge clk);
    if ((writes == 0) || (reads == 0)) begin
      $error("no marked write or read completed");
    end
    $display("mtsu_axil_slave_props: %0d marked writes, %0d marked reads", writes, reads);
    $finish;
  end
`endif

endmodule
