// ============================================================================
// mtsu_top.sv : Melfi-TSU receive timestamping subsystem
// ============================================================================

module mtsu_top
  import mtsu_pkg::*;
#(
  parameter cfg_t CFG        = CFG_DEFAULT,
  parameter type  axil_req_t = mtsu_pkg::axil_req_t,
  parameter type  axil_rsp_t = mtsu_pkg::axil_rsp_t,
  parameter type  axis_req_t = mtsu_pkg::axis_req_t,
  parameter type  axis_rsp_t = mtsu_pkg::axis_rsp_t
) (
  input  logic                                       clk,
  input  logic                                       rst_n,

  input  logic [CFG.ports-1:0][LANES-1:0]            lane_clk,
  input  logic [CFG.ports-1:0][LANES-1:0]            lane_rst_n,
  input  logic [CFG.ports-1:0][LANES-1:0]            lane_valid,
  input  logic [CFG.ports-1:0][LANES-1:0][SER_W-1:0] lane_data,

  output axis_req_t [CFG.ports-1:0]                  rx_axis_req,
  input  axis_rsp_t [CFG.ports-1:0]                  rx_axis_rsp,

  input  axil_req_t                                  axil_req,
  output axil_rsp_t                                  axil_rsp,

  input  logic                                       pps_in,
  input  logic [7:0]                                 pps_code_in,
  output logic                                       pps_out,
  output logic [7:0]                                 pps_code_out,

  output logic                                       irq
);

  // ==========================================================================
  // Core reset
  // ==========================================================================

  logic rst_core_n;

  mtsu_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_sync (rst_core_n)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  lane_cfg_t                     lane_cfg;
  marker_cfg_t                   marker_cfg;
  trk_cfg_t                      trk_cfg;
  tod_cfg_t                      tod_cfg;
  port_cfg_t [CFG.ports-1:0]     port_cfg;
  port_stat_t [CFG.ports-1:0]    port_stat;
  port_evt_t [CFG.ports-1:0]     port_evt;
  logic                          step_valid;
  step_t                         step;
  tod_t                          tod;
  logic [RATE_W-1:0]             rate;

  mtsu_regs #(
    .CFG        (CFG),
    .axil_req_t (axil_req_t),
    .axil_rsp_t (axil_rsp_t)
  ) u_regs (
    .clk        (clk),
    .rst_n      (rst_core_n),
    .axil_req   (axil_req),
    .axil_rsp   (axil_rsp),
    .lane_cfg   (lane_cfg),
    .marker_cfg (marker_cfg),
    .trk_cfg    (trk_cfg),
    .tod_cfg    (tod_cfg),
    .port_cfg   (port_cfg),
    .step_valid (step_valid),
    .step       (step),
    .tod        (tod),
    .rate       (rate),
    .port_stat  (port_stat),
    .port_evt   (port_evt),
    .irq        (irq)
  );

  // ==========================================================================
  // Time of day
  // ==========================================================================

  logic [CFG.ports-1:0] zstep_req;

  mtsu_tod u_tod (
    .clk        (clk),
    .rst_n      (rst_core_n),
    .tod_cfg    (tod_cfg),
    .step_valid (step_valid),
    .step       (step),
    .zstep_req  (|zstep_req),
    .tod        (tod),
    .rate       (rate),
    .pps_out    (pps_out),
    .pps_code   (pps_code_out)
  );

  // ==========================================================================
  // Ports
  // ==========================================================================

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    mtsu_port #(
      .CFG        (CFG),
      .axis_req_t (axis_req_t),
      .axis_rsp_t (axis_rsp_t)
    ) u_port (
      .clk        (clk),
      .rst_n      (rst_core_n),
      .lane_clk   (lane_clk[p]),
      .lane_rst_n (lane_rst_n[p]),
      .lane_valid (lane_valid[p]),
      .lane_data  (lane_data[p]),
      .lane_cfg   (lane_cfg),
      .marker_cfg (marker_cfg),
      .trk_cfg    (trk_cfg),
      .port_cfg   (port_cfg[p]),
      .tod        (tod),
      .rate       (rate),
      .zstep_req  (zstep_req[p]),
      .axis_req   (rx_axis_req[p]),
      .axis_rsp   (rx_axis_rsp[p]),
      .stat       (port_stat[p]),
      .evt        (port_evt[p])
    );
  end

  // ==========================================================================
  // Reference inputs
  // ==========================================================================

  // reference capture is not built yet, so the PPS input and its code are unused
  logic unused_ref;
  assign unused_ref = ^{pps_in, pps_code_in};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CFG.ports >= 1 && CFG.ports <= MAX_PORTS)
      else $fatal(1, "port count out of range");
    assert (CFG.deskew_depth >= 16 && CFG.deskew_depth <= 128)
      else $fatal(1, "deskew depth out of range");
    assert (CFG.frame_words >= 256 && CFG.frame_words <= 1024)
      else $fatal(1, "frame buffer size out of range");
    assert (CFG.desc_depth >= 64 && CFG.desc_depth <= 256)
      else $fatal(1, "descriptor queue depth out of range");
  end

  a_axil_idle_in_reset: assert property (@(posedge clk)
    !rst_core_n ##1 !rst_core_n |-> !axil_rsp.awready && !axil_rsp.wready && !axil_rsp.arready);
`endif

endmodule
