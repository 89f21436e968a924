+incdir+dv/unit
rtl/mtsu_pkg.sv
rtl/models/mtsu_regfile_model.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
rtl/mtsu_ram_tile.sv
rtl/mtsu_ram_1r1w.sv
rtl/mtsu_deskew_ring.sv
rtl/mtsu_deskew_align.sv
rtl/mtsu_deskew_reader.sv
rtl/mtsu_deskew_rows.sv
rtl/mtsu_deskew.sv
dv/unit/tb_deskew_fec.sv
