+incdir+dv/unit/um_evd
rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_evd_pkg.sv
rtl/um_ram_1r1w.sv
rtl/um_evd_copy.sv
rtl/um_evd_defl.sv
rtl/um_dec_port.sv
rtl/um_evd.sv
dv/unit/um_evd/um_dec_tb_pkg.sv
dv/unit/um_evd/um_evd_tb.sv
