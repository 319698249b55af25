[tasks]
fetch
check
table
queue0
queue1
handout
window
count
hint
order0
order1
tag0
tag1
fifo
sums
burst
assembly
records
collect
props
room
progress

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
! sed -e 's/JOB_ENTRIES = 128;/JOB_ENTRIES = 4;/' -e 's/JOB_ID_W = 7;/JOB_ID_W = 2;/' -e 's/REC_BURST_MAX = 8;/REC_BURST_MAX = 4;/' um_pkg.sv > um_pkg_proof.sv
! grep -q 'JOB_ENTRIES = 4;' um_pkg_proof.sv && grep -q 'JOB_ID_W = 2;' um_pkg_proof.sv && grep -q 'REC_BURST_MAX = 4;' um_pkg_proof.sv
~progress: read_slang --no-implicit-memories -D FORMAL -D JOBQ_SPLIT -D JOBQ_DISPATCH_DEPTH=4 um_pkg_proof.sv um_fifo.sv um_ram_1r1w.sv um_jobq_check.sv um_jobq_dispq.sv um_jobq_slot_addr.sv um_jobq_fetch.sv um_jobq_rec.sv um_jobq_table.sv um_jobq.sv um_jobq_props.sv um_jobq_formal.sv --top um_jobq_formal
progress: read_slang --no-implicit-memories -D FORMAL -D JOBQ_SPLIT -D JOBQ_PROGRESS -D JOBQ_PROGRESS_BOUND=36 -D JOBQ_DISPATCH_DEPTH=4 um_pkg_proof.sv um_fifo.sv um_ram_1r1w.sv um_jobq_check.sv um_jobq_dispq.sv um_jobq_slot_addr.sv um_jobq_fetch.sv um_jobq_rec.sv um_jobq_table.sv um_jobq.sv um_jobq_props.sv um_jobq_formal.sv --top um_jobq_formal
prep -top um_jobq_formal
~progress: chformal -remove c:*rec_progress*
progress: chformal -remove -assert c:* c:*holds_progress c:*rec_progress* %u %d
fetch: chformal -remove -assert c:* c:*holds_fetch %d
check: chformal -remove -assert c:* c:*holds_check %d
table: chformal -remove -assert c:* c:*holds_table %d
queue0: chformal -remove -assert c:* c:*holds_queue0 %d
queue1: chformal -remove -assert c:* c:*holds_queue1 %d
handout: chformal -remove -assert c:* c:*holds_handout %d
window: chformal -remove -assert c:* c:*holds_window %d
count: chformal -remove -assert c:* c:*holds_count %d
hint: chformal -remove -assert c:* c:*holds_hint %d
order0: chformal -remove -assert c:* c:*holds_order0 %d
order1: chformal -remove -assert c:* c:*holds_order1 %d
tag0: chformal -remove -assert c:* c:*holds_tag0 %d
tag1: chformal -remove -assert c:* c:*holds_tag1 %d
fifo: chformal -remove -assert c:* c:*holds_fifo %d
sums: chformal -remove -assert c:* c:*holds_sums %d
burst: chformal -remove -assert c:* c:*holds_burst %d
assembly: chformal -remove -assert c:* c:*holds_assembly %d
records: chformal -remove -assert c:* c:*holds_records %d
collect: chformal -remove -assert c:* c:*holds_collect %d
props: chformal -remove -assert c:* c:*holds_props %d
room: chformal -remove -assert c:* c:*holds_room %d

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
