// ============================================================================
// tb_hooks.svh : hierarchical references into the design
// ============================================================================

// The paths below name RAM wrapper instances (mtsu_ram_1r1w) inside the
// design. The parity tests report a failure while the hooks are not connected.

`ifndef TB_HOOKS_SVH
`define TB_HOOKS_SVH

// The synthesized netlist keeps none of the names below, so a gate-level
// build leaves the parity hooks out and points the time-of-day and servo
// names at idle signals of its netlist shell.
`ifdef MTSU_GATE_LEVEL
`define MTSU_DUT              mtsu_gls_top
`else
`define MTSU_DUT              mtsu_top
`define MTSU_TB_HOOKS
`endif

// deskew bank of physical lane l of port 0, and its depth in words
`define MTSU_DESKEW_RAM(l)    tb_top.u_dut.g_port[0].u_port.u_deskew.g_bank[l].u_ram
`define MTSU_DESKEW_RAM_DEPTH (5 * (DESKEW + 8))

// frame buffer of port 0, and its depth in words
`define MTSU_FRAME_RAM        tb_top.u_dut.g_port[0].u_port.u_frame_out.u_frame_ram
`define MTSU_FRAME_RAM_DEPTH  512

// published time-of-day bus, and the servo instance whose ports are watched
`ifdef MTSU_GATE_LEVEL
`define MTSU_TOD_BUS          tb_top.u_dut.tod_idle
`define MTSU_SERVO            tb_top.u_dut.u_servo_idle
`else
`define MTSU_TOD_BUS          tb_top.u_dut.tod
`define MTSU_SERVO            tb_top.u_dut.u_servo
`endif

`ifdef MTSU_TB_HOOKS
`define MTSU_FLIP_DESKEW(l, addr, bit_idx) begin `MTSU_DESKEW_RAM(l).flip_bit(addr, bit_idx); end
`define MTSU_FLIP_FRAME(addr, bit_idx)     begin `MTSU_FRAME_RAM.flip_bit(addr, bit_idx); end
`define MTSU_HOOKS_CONNECTED               1
`else
`define MTSU_FLIP_DESKEW(l, addr, bit_idx) begin end
`define MTSU_FLIP_FRAME(addr, bit_idx)     begin end
`define MTSU_HOOKS_CONNECTED               0
`endif

`endif
