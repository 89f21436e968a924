rtl/mtsu_pkg.sv
rtl/mtsu_tod_pps.sv
rtl/mtsu_tod.sv
dv/unit/tb_tod.sv
