// ============================================================================
// mtsu_tb_axil.sv : register port master
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_axil
  import mtsu_pkg::*;
  import mtsu_tb_pkg::*;
(
  input  logic      clk,
  output axil_req_t req,
  input  axil_rsp_t rsp
);

  localparam int TIMEOUT = 20000;

  bit  busy;
  real last_ar_ns;
  real last_aw_ns;

  initial begin
    req  = '0;
    busy = 1'b0;
  end

  task automatic acquire();
    while (busy) begin
      @(posedge clk);
    end
    busy = 1'b1;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int n = 0;

    acquire();
    @(posedge clk);
    req.awaddr  <= addr;
    req.awprot  <= '0;
    req.awvalid <= 1'b1;
    req.wdata   <= data;
    req.wstrb   <= 4'hf;
    req.wvalid  <= 1'b1;
    req.bready  <= 1'b1;
    while (!(aw_done && w_done)) begin
      bit aw_now;
      bit w_now;
      @(negedge clk);
      aw_now = req.awvalid && rsp.awready === 1'b1;
      w_now = req.wvalid && rsp.wready === 1'b1;
      if (aw_now) begin
        last_aw_ns = $realtime - CORE_PERIOD_NS / 2.0;
      end
      @(posedge clk);
      if (aw_now) begin
        aw_done = 1;
        req.awvalid <= 1'b0;
      end
      if (w_now) begin
        w_done = 1;
        req.wvalid <= 1'b0;
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register write to %h timed out", addr);
      end
    end
    forever begin
      @(negedge clk);
      if (rsp.bvalid === 1'b1) begin
        break;
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register write response for %h timed out", addr);
      end
    end
    resp = rsp.bresp;
    @(posedge clk);
    req.bready <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int n = 0;

    acquire();
    @(posedge clk);
    req.araddr  <= addr;
    req.arprot  <= '0;
    req.arvalid <= 1'b1;
    req.rready  <= 1'b1;
    // The handshake is observed mid-cycle, where both signals are settled,
    // and the cycle's opening edge is the one whose time is captured.
    forever begin
      @(negedge clk);
      if (rsp.arready === 1'b1) begin
        break;
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register read of %h timed out", addr);
      end
    end
    last_ar_ns = $realtime - CORE_PERIOD_NS / 2.0;
    @(posedge clk);
    req.arvalid <= 1'b0;
    forever begin
      @(negedge clk);
      if (rsp.rvalid === 1'b1) begin
        break;
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register read data of %h timed out", addr);
      end
    end
    data = rsp.rdata;
    resp = rsp.rresp;
    @(posedge clk);
    req.rready <= 1'b0;
    busy = 1'b0;
  endtask

endmodule
