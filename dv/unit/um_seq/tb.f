-f dv/unit/um_seq/seq_bench.f
rtl/um_gmd_pkg.sv
rtl/um_seq_pivot.sv
rtl/um_gmd_fix.sv
rtl/um_gmd_track.sv
rtl/um_dec_port.sv
rtl/um_gmd.sv
formal/um_seq_reread_props.sv
dv/unit/um_seq/um_ctx_direct.sv
dv/unit/um_seq/um_seq_expand_direct.sv
dv/unit/um_seq/um_seq_tb.sv
