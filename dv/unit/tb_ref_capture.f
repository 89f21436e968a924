rtl/mtsu_pkg.sv
rtl/models/mtsu_regfile_model.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
rtl/mtsu_ram_tile.sv
rtl/mtsu_ram_1r1w.sv
rtl/mtsu_sync.sv
rtl/mtsu_sync_neg.sv
rtl/mtsu_ref_edge.sv
rtl/mtsu_ref_cal.sv
rtl/mtsu_ref_stamp.sv
rtl/mtsu_ref_deadline.sv
rtl/mtsu_ref_window.sv
rtl/mtsu_ref_valid.sv
rtl/mtsu_ref_convert.sv
rtl/mtsu_ref_mbx.sv
rtl/mtsu_ref_capture.sv
dv/unit/tb_ref_capture.sv
