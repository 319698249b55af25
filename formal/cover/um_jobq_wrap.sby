[tasks]
wrap

[options]
mode cover
depth 44

[engines]
smtbmc yices

[script]
! sed -e 's/JOB_ENTRIES = 128;/JOB_ENTRIES = 4;/' -e 's/JOB_ID_W = 7;/JOB_ID_W = 2;/' -e 's/REC_BURST_MAX = 8;/REC_BURST_MAX = 4;/' um_pkg.sv > um_pkg_proof.sv
! grep -q 'JOB_ENTRIES = 4;' um_pkg_proof.sv && grep -q 'JOB_ID_W = 2;' um_pkg_proof.sv && grep -q 'REC_BURST_MAX = 4;' um_pkg_proof.sv
read_slang --no-implicit-memories -D FORMAL -D JOBQ_WRAP_COVER -D JOBQ_DISPATCH_DEPTH=4 um_pkg_proof.sv um_fifo.sv um_ram_1r1w.sv um_jobq_check.sv um_jobq_dispq.sv um_jobq_slot_addr.sv um_jobq_fetch.sv um_jobq_rec.sv um_jobq_table.sv um_jobq.sv um_jobq_props.sv um_jobq_formal.sv --top um_jobq_formal
prep -top um_jobq_formal
chformal -remove -assert
chformal -remove -cover c:* c:*cover_cq_wrap %d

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
formal/um_jobq_props.sv
formal/um_jobq_formal.sv
