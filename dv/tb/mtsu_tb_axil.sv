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

  // Address and data handshakes of one write. With back_to_back set, the
  // next write follows on the next edge, so both must be accepted together.
  task automatic await_write_accept(input logic [15:0] addr, input bit back_to_back,
                                    inout int n);
    bit aw_done = 0;
    bit w_done = 0;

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
      aw_done |= aw_now;
      w_done |= w_now;
      if (back_to_back && aw_now != w_now) begin
        $fatal(1, "write pair: address and data of the first write accepted apart");
      end

      // The valids stay high into the second write, because a
      // deassertion and a new assertion on one edge lost the second write's
      // valid in Verilator.
      if (!(aw_done && w_done && back_to_back)) begin
        if (aw_now) begin
          req.awvalid <= 1'b0;
        end
        if (w_now) begin
          req.wvalid <= 1'b0;
        end
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register write to %h timed out", addr);
      end
    end
  endtask

  task automatic await_write_response(input string what, output logic [1:0] resp, inout int n);
    forever begin
      @(negedge clk);
      if (rsp.bvalid === 1'b1) begin
        break;
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register write response %s timed out", what);
      end
    end
    resp = rsp.bresp;
    @(posedge clk);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    acquire();
    @(posedge clk);
    write_channel(addr, data, resp);
    busy = 1'b0;
  endtask

  task automatic write_channel(input logic [15:0] addr, input logic [31:0] data,
                               output logic [1:0] resp);
    int n = 0;

    req.awaddr  <= addr;
    req.awprot  <= '0;
    req.awvalid <= 1'b1;
    req.wdata   <= data;
    req.wstrb   <= 4'hf;
    req.wvalid  <= 1'b1;
    req.bready  <= 1'b1;
    await_write_accept(addr, 1'b0, n);
    await_write_response($sformatf("for %h", addr), resp, n);
    req.bready <= 1'b0;
  endtask

  // Two writes whose handshakes fall gap cycles apart (1 or more), so they
  // take effect gap edges apart. The second is presented before the first
  // has its response, which the write buffering of the slave allows.
  task automatic write_pair(input logic [15:0] addr_first, input logic [31:0] data_first,
                            input logic [15:0] addr_second, input logic [31:0] data_second,
                            input int gap, output logic [1:0] resp_first,
                            output logic [1:0] resp_second);
    logic [1:0] resp[2];
    int         n;
    int         wait_cycles;

    acquire();
    @(posedge clk);
    req.bready <= 1'b1;
    fork
      // requests
      begin
        for (int i = 0; i < 2; i++) begin
          n = 0;
          req.awaddr <= i == 0 ? addr_first : addr_second;
          req.awprot <= '0;
          req.wdata  <= i == 0 ? data_first : data_second;
          req.wstrb  <= 4'hf;
          if (i == 0 || gap > 1) begin
            req.awvalid <= 1'b1;
            req.wvalid  <= 1'b1;
          end
          await_write_accept(i == 0 ? addr_first : addr_second, i == 0 && gap == 1, n);
          if (i == 0) begin
            repeat (gap - 1) @(posedge clk);
          end
        end
      end

      // responses, in order
      begin
        wait_cycles = 0;
        for (int i = 0; i < 2; i++) begin
          await_write_response($sformatf("%0d of a pair", i), resp[i], wait_cycles);
        end
      end
    join
    resp_first = resp[0];
    resp_second = resp[1];
    req.bready <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic await_read_address(input logic [15:0] addr, inout int n);
    forever begin
      @(negedge clk);
      if (rsp.arready === 1'b1) begin
        break;
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register read of %h timed out", addr);
      end
    end
  endtask

  task automatic await_read_data(input string what, output logic [31:0] data,
                                 output logic [1:0] resp, inout int n);
    forever begin
      @(negedge clk);
      if (rsp.rvalid === 1'b1) begin
        break;
      end
      if (++n > TIMEOUT) begin
        $fatal(1, "register read data %s timed out", what);
      end
    end
    data = rsp.rdata;
    resp = rsp.rresp;
    @(posedge clk);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    acquire();
    @(posedge clk);
    read_channel(addr, data, resp);
    busy = 1'b0;
  endtask

  task automatic read_channel(input logic [15:0] addr, output logic [31:0] data,
                              output logic [1:0] resp);
    int n = 0;

    req.araddr  <= addr;
    req.arprot  <= '0;
    req.arvalid <= 1'b1;
    req.rready  <= 1'b1;
    // The handshake is observed mid-cycle, where both signals are settled,
    // and the cycle's opening edge is the one whose time is captured.
    await_read_address(addr, n);
    last_ar_ns = $realtime - CORE_PERIOD_NS / 2.0;
    @(posedge clk);
    req.arvalid <= 1'b0;
    await_read_data($sformatf("of %h", addr), data, resp, n);
    req.rready <= 1'b0;
  endtask

  // A write and a read presented offset cycles apart, the read later when
  // offset is positive. The channels run on their own, so the read can
  // sample its register in any cycle around the edge at which the write
  // takes effect.
  task automatic write_read(input logic [15:0] write_addr, input logic [31:0] write_data,
                            input logic [15:0] read_addr, input int offset,
                            output logic [1:0] write_resp, output logic [31:0] read_data,
                            output logic [1:0] read_resp);
    acquire();
    @(posedge clk);
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(posedge clk);
        write_channel(write_addr, write_data, write_resp);
      end
      begin
        repeat (offset > 0 ? offset : 0) @(posedge clk);
        read_channel(read_addr, read_data, read_resp);
      end
    join
    busy = 1'b0;
  endtask

  // Two reads whose address handshakes fall in consecutive cycles, the
  // second presented while the first waits for its data.
  task automatic read_pair(input logic [15:0] addr_first, input logic [15:0] addr_second,
                           output logic [31:0] data_first, output logic [31:0] data_second,
                           output logic [1:0] resp_first, output logic [1:0] resp_second);
    logic [31:0] data[2];
    logic [1:0]  resp[2];
    int          n;

    acquire();
    @(posedge clk);
    req.araddr  <= addr_first;
    req.arprot  <= '0;
    req.arvalid <= 1'b1;
    req.rready  <= 1'b1;
    fork
      // addresses
      begin
        n = 0;
        for (int i = 0; i < 2; i++) begin
          await_read_address(i == 0 ? addr_first : addr_second, n);
          if (i == 0) begin
            last_ar_ns = $realtime - CORE_PERIOD_NS / 2.0;
          end
          @(posedge clk);
          if (i == 0) begin
            req.araddr <= addr_second;
          end else begin
            req.arvalid <= 1'b0;
          end
        end
      end

      // data, in order
      begin
        int wait_cycles = 0;

        for (int i = 0; i < 2; i++) begin
          await_read_data($sformatf("%0d of a pair", i), data[i], resp[i], wait_cycles);
        end
      end
    join
    data_first = data[0];
    data_second = data[1];
    resp_first = resp[0];
    resp_second = resp[1];
    req.rready <= 1'b0;
    busy = 1'b0;
  endtask

endmodule
