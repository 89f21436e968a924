rtl/mtsu_pkg.sv
rtl/mtsu_sync.sv
rtl/mtsu_rst_sync.sv
rtl/mtsu_clk_gate.sv
rtl/mtsu_ram_1r1w.sv
rtl/mtsu_cdc_fifo.sv
rtl/mtsu_fifo.sv
rtl/mtsu_lane_rx.sv
rtl/mtsu_marker_lock.sv
rtl/mtsu_marker_round.sv
rtl/mtsu_deskew.sv
rtl/mtsu_pcs_decode.sv
rtl/mtsu_lane_tracker.sv
rtl/mtsu_stamp.sv
rtl/mtsu_frame_out.sv
rtl/mtsu_tod.sv
rtl/mtsu_regs.sv
rtl/mtsu_port.sv
rtl/mtsu_top.sv
