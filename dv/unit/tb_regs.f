rtl/mtsu_pkg.sv
rtl/mtsu_fifo.sv
rtl/mtsu_axil_slave.sv
rtl/mtsu_regs_global.sv
rtl/mtsu_count_bank.sv
rtl/mtsu_regs_ref.sv
rtl/mtsu_regs_port.sv
rtl/mtsu_regs.sv
dv/unit/tb_regs.sv
