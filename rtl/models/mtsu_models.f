rtl/models/mtsu_regfile_model.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
