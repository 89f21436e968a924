rtl/mtsu_pkg.sv
rtl/mtsu_ram_1r1w.sv
rtl/mtsu_deskew_ring.sv
rtl/mtsu_deskew_align.sv
rtl/mtsu_deskew_reader.sv
rtl/mtsu_deskew.sv
dv/unit/tb_deskew.sv
