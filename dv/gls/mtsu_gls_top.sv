// ============================================================================
// mtsu_gls_top.sv : synthesized netlist in place of mtsu_top
// ============================================================================

`timescale 1ns / 1fs

module mtsu_gls_top
  import mtsu_pkg::*;
#(
  parameter cfg_t CFG = CFG_DEFAULT
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic [CFG.ports-1:0][LANES-1:0]            lane_clk,
  input  logic [CFG.ports-1:0][LANES-1:0]            lane_rst_n,
  input  logic [CFG.ports-1:0][LANES-1:0]            lane_valid,
  input  logic [CFG.ports-1:0][LANES-1:0][SER_W-1:0] lane_data,
  output axis_req_t [CFG.ports-1:0]                  rx_axis_req,
  input  axis_rsp_t [CFG.ports-1:0]                  rx_axis_rsp,
  input  axil_req_t                                  axil_req,
  output axil_rsp_t                                  axil_rsp,
  input  logic                                      pps_in,
  input  logic [7:0]                                pps_code_in,
  output logic                                      pps_out,
  output logic [7:0]                                pps_code_out,
  output logic                                      irq
);

  // build of the netlist, as in the scalar-parameter wrapper
  localparam int NETLIST_PORTS       = 2;
  localparam int NETLIST_DEPTH       = 64;
  localparam int NETLIST_FRAME_WORDS = 512;
  localparam int NETLIST_DESC_DEPTH  = 256;

  initial begin
    if (CFG.ports != NETLIST_PORTS || CFG.deskew_depth != NETLIST_DEPTH ||
        CFG.frame_words != NETLIST_FRAME_WORDS || CFG.desc_depth != NETLIST_DESC_DEPTH) begin
      $fatal(1, "the netlist is built for %0d ports and deskew depth %0d, not %0d and %0d",
             NETLIST_PORTS, NETLIST_DEPTH, CFG.ports, CFG.deskew_depth);
    end
  end

  // ==========================================================================
  // Netlist
  // ==========================================================================

  mtsu_build u_netlist (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_clk     (lane_clk),
    .lane_rst_n   (lane_rst_n),
    .lane_valid   (lane_valid),
    .lane_data    (lane_data),
    .rx_axis_req  (rx_axis_req),
    .rx_axis_rsp  (rx_axis_rsp),
    .axil_req     (axil_req),
    .axil_rsp     (axil_rsp),
    .pps_in       (pps_in),
    .pps_code_in  (pps_code_in),
    .pps_out      (pps_out),
    .pps_code_out (pps_code_out),
    .irq          (irq)
  );

  // ==========================================================================
  // Names the testbench reads inside the design
  // ==========================================================================

  // The netlist keeps neither the published time-of-day bus nor the servo
  // ports. A zero time base keeps the time-of-day monitor idle.
  tod_t tod_idle = '0;

  mtsu_gls_servo_idle u_servo_idle ();

  // ==========================================================================
  // Control outputs from reset
  // ==========================================================================

  mtsu_gls_known #(
    .PORTS (CFG.ports)
  ) u_known (
    .clk         (clk),
    .rst_n       (rst_n),
    .rx_axis_req (rx_axis_req),
    .axil_rsp    (axil_rsp),
    .pps_out     (pps_out),
    .irq         (irq)
  );

endmodule
