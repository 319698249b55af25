+incdir+dv/unit/um_seq
-f dv/macros/macros.f
rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_step_desc_pkg.sv
rtl/um_seq_gmd_pkg.sv
rtl/um_seq_evd_pkg.sv
rtl/um_seq_gen_pkg.sv
rtl/um_ram_1r1w.sv
rtl/um_ram_1r1w_mask.sv
rtl/um_ctx_mem.sv
rtl/um_ctx_fwd.sv
rtl/um_ctx.sv
rtl/um_seq_pack.sv
rtl/um_seq_place.sv
rtl/um_seq_issue.sv
rtl/um_seq_write.sv
rtl/um_seq_flow_pkg.sv
rtl/um_seq_ctx.sv
rtl/um_seq_select.sv
rtl/um_seq_decide.sv
rtl/um_seq_release.sv
rtl/um_seq.sv
rtl/um_pe_align.sv
rtl/um_pe_angle.sv
rtl/um_pe_basis.sv
rtl/um_pe_csa_tree.sv
rtl/um_pe_gain.sv
rtl/um_pe_hexp.sv
rtl/um_pe_lzc.sv
rtl/um_pe_norm.sv
rtl/um_pe_post.sv
rtl/um_pe_rot_stage.sv
rtl/um_pe_value_pkg.sv
rtl/um_pe_start.sv
rtl/um_pe_chain.sv
rtl/um_pe_value.sv
rtl/um_peb.sv
rtl/um_pe_lock_check.sv
rtl/um_pev.sv
dv/unit/um_seq/um_seq_tb_pkg.sv
dv/unit/um_seq/um_ctx_pe_bench.sv
