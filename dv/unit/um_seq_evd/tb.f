-f dv/unit/um_seq/seq_bench.f
rtl/um_evd_pkg.sv
rtl/um_evd_copy.sv
rtl/um_evd_defl.sv
rtl/um_dec_port.sv
rtl/um_evd.sv
dv/unit/um_seq_evd/um_seq_evd_tb.sv
