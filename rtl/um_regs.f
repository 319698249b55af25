rtl/um_pkg.sv
rtl/um_regs_pkg.sv
rtl/um_regs_axil.sv
rtl/um_regs_ring.sv
rtl/um_regs.sv
