+incdir+dv/unit
rtl/mtsu_pkg.sv
rtl/models/mtsu_regfile_model.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
rtl/mtsu_ram_tile.sv
rtl/mtsu_ram_1r1w.sv
rtl/mtsu_fifo.sv
rtl/mtsu_fec_regroup.sv
rtl/mtsu_fec_syndrome.sv
rtl/mtsu_fec_keyeq.sv
rtl/mtsu_fec_inverse.sv
rtl/mtsu_fec_search.sv
rtl/mtsu_fec_cut.sv
rtl/mtsu_fec_buffer.sv
rtl/mtsu_fec_dec.sv
dv/unit/tb_fec_dec.sv
