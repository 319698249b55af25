rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_seq_pivot.sv
