# Range reduction with exponent 123 moved to the small path

[options]
mode prove
depth 7

[engines]
smtbmc yices

[script]
read_slang -I gold gold/um_pkg.sv gold/um_pe_csa_tree.sv gold/um_pe_hexp.sv gate/um_pe_hexp.sv equiv/hexp_miter.sv --top hexp_miter
prep -top hexp_miter

[files]
gold
gate
equiv
