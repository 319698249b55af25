rtl/um_pkg.sv
rtl/um_alloc.sv
formal/um_alloc_props.sv
dv/unit/um_alloc/um_alloc_tb.sv
