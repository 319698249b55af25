[tasks]
prove
full
cover

[options]
prove: mode prove
prove: depth 2
full: mode prove
full: depth 2
cover: mode cover
cover: depth 60
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
! sed -e 's/NUM_CTX = 32;/NUM_CTX = 4;/' -e 's/CTX_W = 5;/CTX_W = 2;/' um_pkg.sv > um_pkg_proof.sv
! grep -q 'NUM_CTX = 4;' um_pkg_proof.sv && grep -q 'CTX_W = 2;' um_pkg_proof.sv
~full: read_slang --no-implicit-memories -D FORMAL um_pkg_proof.sv um_step_pkg.sv um_step_desc_pkg.sv um_seq_gmd_pkg.sv um_seq_evd_pkg.sv um_seq_gen_pkg.sv um_seq_flow_pkg.sv um_seq_pack.sv um_seq_place.sv um_seq_issue.sv um_seq_write.sv um_seq_ctx.sv um_seq_select.sv um_seq_decide.sv um_seq_release.sv um_seq.sv um_seq_reread_props.sv --top um_seq --blackboxed-module um_seq_pack --blackboxed-module um_seq_issue --blackboxed-module um_seq_write
full: read_slang --no-implicit-memories -D FORMAL um_pkg.sv um_step_pkg.sv um_step_desc_pkg.sv um_seq_gmd_pkg.sv um_seq_evd_pkg.sv um_seq_gen_pkg.sv um_seq_flow_pkg.sv um_seq_pack.sv um_seq_place.sv um_seq_issue.sv um_seq_write.sv um_seq_ctx.sv um_seq_select.sv um_seq_decide.sv um_seq_release.sv um_seq.sv um_seq_reread_props.sv --top um_seq --blackboxed-module um_seq_pack --blackboxed-module um_seq_issue --blackboxed-module um_seq_write
hierarchy -top um_seq
cutpoint -blackbox
proc
cutpoint um_seq/w:u_ctx.gen_q um_seq/w:u_ctx.map_q um_seq/w:u_ctx.pending_q um_seq/w:u_ctx.spending_q um_seq/w:u_ctx.dpending_q
hierarchy -top um_seq
flatten
opt_clean

[files]
rtl/um_pkg.sv
rtl/um_assert.svh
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
formal/um_seq_reread_props.sv
