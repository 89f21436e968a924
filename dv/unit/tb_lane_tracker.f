rtl/mtsu_pkg.sv
rtl/mtsu_sync.sv
rtl/mtsu_lane_tracker.sv
dv/unit/tb_lane_tracker.sv
