rtl/um_pkg.sv
rtl/um_fifo.sv
rtl/um_ram_1r1w_mask.sv
rtl/um_alloc.sv
rtl/um_ld_rd.sv
rtl/um_ld_cvt.sv
rtl/um_ld_beat.sv
rtl/um_ld_herm_cmp.sv
rtl/um_ld_herm.sv
rtl/um_ld_stage.sv
rtl/um_ld_ctl.sv
rtl/um_ld.sv
