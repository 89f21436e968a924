rtl/mtsu_pkg.sv
rtl/mtsu_frame_fcs.sv
dv/unit/tb_frame_fcs.sv
