# Hermitian difference test with over_o reset to one, compared as um_ld_herm samples it

[options]
mode prove
depth 8

[engines]
smtbmc

[script]
read_slang -I gold gold/um_pkg.sv gold/um_ld_herm_cmp.sv gate/um_ld_herm_cmp.sv equiv/herm_cmp_miter.sv --top herm_cmp_miter
prep -top herm_cmp_miter

[files]
gold
gate
equiv
