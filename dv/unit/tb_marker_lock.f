+incdir+dv/unit
rtl/mtsu_pkg.sv
rtl/mtsu_marker_lock.sv
rtl/mtsu_marker_round.sv
dv/unit/tb_marker_lock.sv
