rtl/um_pkg.sv
rtl/um_pe_lzc.sv
rtl/um_pe_align.sv
rtl/um_pe_angle.sv
rtl/um_pe_rot_stage.sv
rtl/um_pe_csa_tree.sv
rtl/um_pe_gain.sv
rtl/um_pe_hexp.sv
rtl/um_pe_norm.sv
rtl/um_pe_post.sv
rtl/um_pe_value_pkg.sv
rtl/um_pe_start.sv
rtl/um_pe_chain.sv
rtl/um_pe_value.sv
rtl/um_pev.sv
