[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D FORMAL um_pkg.sv um_alloc.sv um_alloc_props.sv --top um_alloc
prep -top um_alloc

[files]
rtl/um_pkg.sv
rtl/um_assert.svh
rtl/um_alloc.sv
formal/um_alloc_props.sv
