+incdir+dv/unit/um_jobq
-f dv/macros/macros.f
rtl/um_pkg.sv
rtl/um_st_pkg.sv
rtl/um_fifo.sv
rtl/um_ram_1r1w_mask.sv
rtl/um_st_resv.sv
rtl/um_st_buf.sv
rtl/um_st_cvt.sv
rtl/um_st_gen.sv
rtl/um_st_axi.sv
rtl/um_st.sv
dv/unit/um_st/um_st_tb.sv
