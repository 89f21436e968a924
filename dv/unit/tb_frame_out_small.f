+define+TB_SMALL
rtl/mtsu_pkg.sv
rtl/mtsu_ram_1r1w.sv
rtl/mtsu_fifo.sv
rtl/mtsu_frame_writer.sv
rtl/mtsu_frame_commit.sv
rtl/mtsu_frame_reader.sv
rtl/mtsu_frame_out.sv
dv/unit/tb_frame_out.sv
