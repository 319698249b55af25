rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_step_desc_pkg.sv
rtl/um_seq_gmd_pkg.sv
rtl/um_seq_evd_pkg.sv
rtl/um_seq_gen_pkg.sv
rtl/um_regs_pkg.sv
rtl/um_st_pkg.sv
rtl/um_gmd_pkg.sv
rtl/um_evd_pkg.sv
rtl/um_fifo.sv
rtl/um_ram_1r1w.sv
rtl/um_ram_1r1w_mask.sv
rtl/um_regs_axil.sv
rtl/um_regs_ring.sv
rtl/um_regs.sv
rtl/um_jobq_check.sv
rtl/um_jobq_dispq.sv
rtl/um_jobq_slot_addr.sv
rtl/um_jobq_fetch.sv
rtl/um_jobq_rec.sv
rtl/um_jobq_table.sv
rtl/um_jobq.sv
rtl/um_alloc.sv
rtl/um_ld_rd.sv
rtl/um_ld_cvt.sv
rtl/um_ld_beat.sv
rtl/um_ld_herm_cmp.sv
rtl/um_ld_herm.sv
rtl/um_ld_stage.sv
rtl/um_ld_ctl.sv
rtl/um_ld.sv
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
rtl/um_seq_pivot.sv
rtl/um_gmd_fix.sv
rtl/um_gmd_track.sv
rtl/um_dec_port.sv
rtl/um_gmd.sv
rtl/um_evd_copy.sv
rtl/um_evd_defl.sv
rtl/um_evd.sv
rtl/um_ctx_mem.sv
rtl/um_ctx_fwd.sv
rtl/um_ctx.sv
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
rtl/um_pe_basis.sv
rtl/um_pev.sv
rtl/um_peb.sv
rtl/um_pe_lock_check.sv
rtl/um_st_resv.sv
rtl/um_st_buf.sv
rtl/um_st_cvt.sv
rtl/um_st_gen.sv
rtl/um_st_axi.sv
rtl/um_st.sv
rtl/um_mdp.sv
