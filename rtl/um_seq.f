rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_step_desc_pkg.sv
rtl/um_seq_gmd_pkg.sv
rtl/um_seq_evd_pkg.sv
rtl/um_seq_gen_pkg.sv
rtl/um_seq_flow_pkg.sv
rtl/um_seq_pack.sv
rtl/um_seq_place.sv
rtl/um_seq_issue.sv
rtl/um_seq_write.sv
rtl/um_seq_ctx.sv
rtl/um_seq_select.sv
rtl/um_seq_decide.sv
rtl/um_seq_release.sv
rtl/um_seq.sv
