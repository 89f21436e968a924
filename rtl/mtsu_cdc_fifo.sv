// ============================================================================
// mtsu_cdc_fifo.sv : dual-clock FIFO with Gray-coded pointers
// ============================================================================

module mtsu_cdc_fifo #(
  parameter int  WIDTH = 32,
  parameter int  DEPTH = 8,
  localparam int PTR_W = $clog2(DEPTH) + 1
) (
  input  logic             wclk,
  input  logic             wrst_n,
  input  logic             wvalid,
  input  logic [WIDTH-1:0] wdata,
  output logic             wfull,

  input  logic             rclk,
  input  logic             rrst_n,
  output logic             rvalid,
  input  logic             rready,
  output logic [WIDTH-1:0] rdata
);

  localparam int ADDR_W = PTR_W - 1;

  function automatic logic [PTR_W-1:0] ptr2gray(input logic [PTR_W-1:0] b);
    return b ^ (b >> 1);
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [PTR_W-1:0] wptr_q;
  logic [PTR_W-1:0] wgray_q;
  logic [PTR_W-1:0] rptr_q;
  logic [PTR_W-1:0] rgray_q;
  logic [PTR_W-1:0] rgray_w;
  logic [PTR_W-1:0] wgray_r;
  logic             push;
  logic             pop;

  // ==========================================================================
  // Write side
  // ==========================================================================

  mtsu_sync #(
    .WIDTH (PTR_W)
  ) u_sync_rgray (
    .clk   (wclk),
    .rst_n (wrst_n),
    .d     (rgray_q),
    .q     (rgray_w)
  );

  assign wfull = (wgray_q == {~rgray_w[PTR_W-1:PTR_W-2], rgray_w[PTR_W-3:0]});
  assign push  = wvalid && !wfull;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wptr_q  <= '0;
      wgray_q <= '0;
    end else if (push) begin
      wptr_q  <= wptr_q + 1'b1;
      wgray_q <= ptr2gray(wptr_q + 1'b1);
    end
  end

  always_ff @(posedge wclk) begin
    if (push) begin
      mem_q[wptr_q[ADDR_W-1:0]] <= wdata;
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================

  mtsu_sync #(
    .WIDTH (PTR_W)
  ) u_sync_wgray (
    .clk   (rclk),
    .rst_n (rrst_n),
    .d     (wgray_q),
    .q     (wgray_r)
  );

  assign rvalid = (rgray_q != wgray_r);
  assign pop    = rvalid && rready;
  assign rdata  = mem_q[rptr_q[ADDR_W-1:0]];

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rptr_q  <= '0;
      rgray_q <= '0;
    end else if (pop) begin
      rptr_q  <= rptr_q + 1'b1;
      rgray_q <= ptr2gray(rptr_q + 1'b1);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
      else $fatal(1, "CDC FIFO depth must be a power of two");
  end

  a_no_overflow: assert property (@(posedge wclk) disable iff (!wrst_n)
    wvalid |-> !wfull);
  a_gray_one_step: assert property (@(posedge wclk) disable iff (!wrst_n)
    $countones(wgray_q ^ $past(wgray_q)) <= 1);
`endif

endmodule
