+define+TB_MIN
rtl/mtsu_pkg.sv
rtl/models/mtsu_regfile_model.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
rtl/mtsu_ram_tile.sv
rtl/mtsu_ram_1r1w.sv
rtl/mtsu_fifo.sv
rtl/mtsu_fifo_reg.sv
rtl/mtsu_frame_fcs.sv
rtl/mtsu_frame_writer.sv
rtl/mtsu_frame_commit.sv
rtl/mtsu_frame_reader.sv
rtl/mtsu_frame_out.sv
dv/unit/tb_frame_out.sv
