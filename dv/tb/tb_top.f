+incdir+dv/tb
rtl/models/mtsu_regfile_model.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
dv/tb/mtsu_tb_pkg.sv
dv/tb/mtsu_tb_pma.sv
dv/tb/mtsu_tb_axis_sink.sv
dv/tb/mtsu_tb_axil.sv
dv/tb/mtsu_tb_tod_mon.sv
dv/tb/mtsu_tb_pps.sv
dv/tb/mtsu_tb_fcs_probe.sv
dv/tb/mtsu_tb_cover.sv
dv/tb/tb_top.sv
