+incdir+dv/unit
rtl/mtsu_pkg.sv
rtl/mtsu_sync.sv
rtl/mtsu_rst_sync.sv
rtl/mtsu_cdc_fifo.sv
rtl/mtsu_lane_demux.sv
rtl/mtsu_lane_gearbox.sv
rtl/mtsu_lane_fec_search.sv
rtl/mtsu_lane_fec_gearbox.sv
rtl/mtsu_lane_rx.sv
dv/unit/tb_lane_rx.sv
