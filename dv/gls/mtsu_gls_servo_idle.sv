// ============================================================================
// mtsu_gls_servo_idle.sv : idle servo ports for netlist runs
// ============================================================================

`timescale 1ns / 1fs

module mtsu_gls_servo_idle
  import mtsu_pkg::*;
();

  // The servo checks of the testbench read these names. Reset stays low, so
  // the checks keep to their reset branch and compare nothing.
  logic                     rst_n         = 1'b0;
  servo_cfg_t               cfg           = '0;
  logic        [RATE_W-1:0] nominal       = '0;
  logic        [      31:0] rate_limit    = '0;
  tod_t                     tod           = '0;
  logic                     pps_smp_valid = 1'b0;
  ref_sample_t              pps_smp       = '0;
  logic                     pps_smp_ready = 1'b0;
  logic                     mbx_smp_valid = 1'b0;
  ref_sample_t              mbx_smp       = '0;
  logic                     mbx_smp_ready = 1'b0;
  logic                     sw_step       = 1'b0;
  logic                     step_req      = 1'b0;
  step_t                    step          = '0;
  logic                     step_ack      = 1'b0;
  logic        [RATE_W-1:0] rate          = '0;
  servo_stat_t              stat          = '0;
  servo_evt_t               evt           = '0;

endmodule
