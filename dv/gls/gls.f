+define+MTSU_GATE_LEVEL
rtl/mtsu_pkg.sv
-f dv/tb/tb_top.f
dv/gls/mtsu_gls_servo_idle.sv
dv/gls/mtsu_gls_known.sv
dv/gls/mtsu_gls_top.sv
