# Span merge of the GMD decision unit with the low bound picked by <=
#
# The mutated function feeds only plan_q, quad_q1 and span_q2, so both
# versions are cut down to those registers and the logic between them and
# the registers they read. The rest of um_gmd is the same text in both, and proving the
# whole unit did not finish within the time limit.

[gold]
read_slang -D SYNTHESIS -I gold gold/um_pkg.sv gold/um_step_pkg.sv gold/um_step_desc_pkg.sv gold/um_seq_gmd_pkg.sv gold/um_gmd_pkg.sv gold/um_ram_1r1w.sv gold/um_gmd_fix.sv gold/um_gmd_track.sv gold/um_dec_port.sv gold/um_gmd.sv --top um_gmd
script equiv/span_cut.ys

[gate]
read_slang -D SYNTHESIS -I gate gate/um_pkg.sv gate/um_step_pkg.sv gate/um_step_desc_pkg.sv gate/um_seq_gmd_pkg.sv gate/um_gmd_pkg.sv gate/um_ram_1r1w.sv gate/um_gmd_fix.sv gate/um_gmd_track.sv gate/um_dec_port.sv gate/um_gmd.sv --top um_gmd
script equiv/span_cut.ys

# Prove the cut as one partition to keep the run short
[partition *]
merge *

[strategy sat]
use sat
depth 5
