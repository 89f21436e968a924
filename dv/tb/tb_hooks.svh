// ============================================================================
// tb_hooks.svh : hierarchical references into the design
// ============================================================================

// The paths below name RAM wrapper instances (mtsu_ram_1r1w) inside the
// design. The parity tests report a failure while the hooks are not connected.

`ifndef TB_HOOKS_SVH
`define TB_HOOKS_SVH

`define MTSU_TB_HOOKS

// deskew bank of physical lane l of port 0, and its depth in words
`define MTSU_DESKEW_RAM(l)    tb_top.u_dut.g_port[0].u_port.u_deskew.g_bank[l].u_ram
`define MTSU_DESKEW_RAM_DEPTH (5 * (DESKEW + 8))

// frame buffer of port 0, and its depth in words
`define MTSU_FRAME_RAM        tb_top.u_dut.g_port[0].u_port.u_frame_out.u_frame_ram
`define MTSU_FRAME_RAM_DEPTH  512

// published time-of-day bus, and the servo instance whose ports are watched
`define MTSU_TOD_BUS          tb_top.u_dut.tod
`define MTSU_SERVO            tb_top.u_dut.u_servo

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
