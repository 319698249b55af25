+incdir+dv/unit/um_evd
rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_step_desc_pkg.sv
rtl/um_seq_gmd_pkg.sv
rtl/um_gmd_pkg.sv
rtl/um_ram_1r1w.sv
rtl/um_gmd_fix.sv
rtl/um_gmd_track.sv
rtl/um_dec_port.sv
rtl/um_gmd.sv
dv/unit/um_evd/um_dec_tb_pkg.sv
dv/unit/um_gmd/um_gmd_tb.sv
