# Issue stage with the quarter select widened by two bits past its top

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -Wno-error=range-oob -D SYNTHESIS -I gold gold/um_pkg.sv gold/um_step_pkg.sv gold/um_step_desc_pkg.sv gold/um_seq_gmd_pkg.sv gold/um_seq_evd_pkg.sv gold/um_seq_gen_pkg.sv gold/um_seq_place.sv gold/um_seq_issue.sv gate/um_seq_issue.sv equiv/issue_miter.sv --top issue_miter
prep -flatten -top issue_miter
opt -full

[files]
gold
gate
equiv
