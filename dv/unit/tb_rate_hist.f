rtl/mtsu_pkg.sv
rtl/mtsu_rate_hist.sv
dv/unit/tb_rate_hist.sv
