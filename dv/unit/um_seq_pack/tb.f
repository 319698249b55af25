rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_step_desc_pkg.sv
rtl/um_seq_gmd_pkg.sv
rtl/um_seq_evd_pkg.sv
rtl/um_seq_gen_pkg.sv
rtl/um_seq_pack.sv
dv/unit/um_seq_pack/um_seq_pack_tb.sv
