rtl/um_pkg.sv
rtl/um_step_pkg.sv
rtl/um_ram_1r1w.sv
rtl/um_ram_1r1w_mask.sv
rtl/um_ctx_mem.sv
rtl/um_ctx_fwd.sv
rtl/um_ctx.sv
