[tasks]
prove
full
cover

[options]
prove: mode prove
prove: depth 1
full: mode prove
full: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
! sed -e 's/JOB_ENTRIES = 128;/JOB_ENTRIES = 4;/' -e 's/JOB_ID_W = 7;/JOB_ID_W = 2;/' -e 's/REC_BURST_MAX = 8;/REC_BURST_MAX = 4;/' um_pkg.sv > um_pkg_proof.sv
! grep -q 'JOB_ENTRIES = 4;' um_pkg_proof.sv && grep -q 'JOB_ID_W = 2;' um_pkg_proof.sv && grep -q 'REC_BURST_MAX = 4;' um_pkg_proof.sv
~full: read_slang --no-implicit-memories -D FORMAL -D JOBQ_DISPATCH_DEPTH=4 um_pkg_proof.sv um_fifo.sv um_ram_1r1w.sv um_jobq_check.sv um_jobq_dispq.sv um_jobq_slot_addr.sv um_jobq_fetch.sv um_jobq_rec.sv um_jobq_table.sv um_jobq.sv um_jobq_desc_formal.sv --top um_jobq_desc_formal
full: read_slang --no-implicit-memories -D FORMAL um_pkg.sv um_fifo.sv um_ram_1r1w.sv um_jobq_check.sv um_jobq_dispq.sv um_jobq_slot_addr.sv um_jobq_fetch.sv um_jobq_rec.sv um_jobq_table.sv um_jobq.sv um_jobq_desc_formal.sv --top um_jobq_desc_formal
prep -top um_jobq_desc_formal
~cover: chformal -remove -cover

[files]
rtl/um_pkg.sv
rtl/um_assert.svh
rtl/um_fifo.sv
rtl/um_ram_1r1w.sv
rtl/um_jobq_check.sv
rtl/um_jobq_dispq.sv
rtl/um_jobq_slot_addr.sv
rtl/um_jobq_fetch.sv
rtl/um_jobq_rec.sv
rtl/um_jobq_table.sv
rtl/um_jobq.sv
formal/um_jobq_desc_formal.sv
