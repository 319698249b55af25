dv/macros/um_regfile_model.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
