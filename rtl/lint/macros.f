rtl/lint/fakeregfile_64x64.sv
rtl/lint/fakeregfile_32x46.sv
