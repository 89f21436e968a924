+incdir+dv/tb
dv/tb/mtsu_tb_pkg.sv
dv/tb/mtsu_tb_pma.sv
dv/tb/mtsu_tb_axis_sink.sv
dv/tb/mtsu_tb_axil.sv
dv/tb/tb_top.sv
