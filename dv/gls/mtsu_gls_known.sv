// ============================================================================
// mtsu_gls_known.sv : control outputs known from reset
// ============================================================================

`timescale 1ns / 1fs

module mtsu_gls_known
  import mtsu_pkg::*;
  import mtsu_tb_pkg::*;
#(
  parameter int PORTS = 2
) (
  input logic                   clk,
  input logic                   rst_n,
  input axis_req_t [PORTS-1:0]  rx_axis_req,
  input axil_rsp_t              axil_rsp,
  input logic                   pps_out,
  input logic                   irq
);

  localparam int MAX_REPORTS = 10;
  localparam int CONTROL_W   = 2 * PORTS + 7;

  // TVALID and TLAST per port, then the register port, interrupt and PPS
  function automatic logic [CONTROL_W-1:0] control();
    logic [CONTROL_W-1:0] bits;

    for (int p = 0; p < PORTS; p++) begin
      bits[2 * p]     = rx_axis_req[p].tvalid;
      bits[2 * p + 1] = rx_axis_req[p].tlast;
    end
    bits[2 * PORTS]     = axil_rsp.awready;
    bits[2 * PORTS + 1] = axil_rsp.wready;
    bits[2 * PORTS + 2] = axil_rsp.bvalid;
    bits[2 * PORTS + 3] = axil_rsp.arready;
    bits[2 * PORTS + 4] = axil_rsp.rvalid;
    bits[2 * PORTS + 5] = irq;
    bits[2 * PORTS + 6] = pps_out;
    return bits;
  endfunction

  function automatic string control_name(input int k);
    string names[7] = '{"AWREADY", "WREADY", "BVALID", "ARREADY", "RVALID", "irq", "pps_out"};

    if (k < 2 * PORTS) begin
      return $sformatf("port %0d %s", k / 2, (k % 2 == 0) ? "TVALID" : "TLAST");
    end
    return names[k - 2 * PORTS];
  endfunction

  // ==========================================================================
  // Edges in reset
  // ==========================================================================

  int  rises_in_reset    = 0;
  bit  edge_in_reset     = 1'b0;
  bit  armed             = 1'b0;
  bit  released          = 1'b0;
  real armed_ns          = -1.0;
  real first_known_ns    = -1.0;
  int  data_x_at_release = -1;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      edge_in_reset = 1'b1;
      if (rises_in_reset < 2) begin
        rises_in_reset++;
      end
      if (rises_in_reset == 2 && !armed) begin
        armed = 1'b1;
        armed_ns = $realtime;
      end
    end else begin
      rises_in_reset = 0;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  longint unsigned samples         = 0;
  int              unknown_samples = 0;

  // Outputs are read mid-cycle, where every zero-delay path has settled.
  always @(negedge clk) begin
    logic [CONTROL_W-1:0] bits;

    bits = control();
    if (first_known_ns < 0.0 && !$isunknown(bits)) begin
      first_known_ns = $realtime;
    end
    if (armed) begin
      samples++;
      if ($isunknown(bits)) begin
        unknown_samples++;
        if (unknown_samples <= MAX_REPORTS) begin
          for (int k = 0; k < CONTROL_W; k++) begin
            if ($isunknown(bits[k])) begin
              tb_error($sformatf("%s is %b after the second rising edge in reset",
                                 control_name(k), bits[k]));
            end
          end
        end else begin
          error_count++;
        end
      end
    end
  end

  // Payload without reset shows whether the flops started unknown.
  always @(posedge rst_n) begin
    if (edge_in_reset && !armed) begin
      tb_error("core reset released before its second rising clock edge");
    end
    if (armed && !released) begin
      released = 1'b1;
      data_x_at_release = 0;
      for (int p = 0; p < PORTS; p++) begin
        for (int b = 0; b < AXIS_DATA_W; b++) begin
          if ($isunknown(rx_axis_req[p].tdata[b])) begin
            data_x_at_release++;
          end
        end
      end
      $display("%0t control outputs known from %.3f ns, checked from %.3f ns (second rising edge in reset), %0d TDATA bits unknown at release",
               $realtime, first_known_ns, armed_ns, data_x_at_release);
    end
  end

  final begin
    $display("control outputs: %0d cycles checked from the second rising edge in reset, %0d with an unknown bit",
             samples, unknown_samples);
  end

endmodule
