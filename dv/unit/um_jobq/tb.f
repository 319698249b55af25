+incdir+dv/unit/um_jobq
rtl/um_pkg.sv
rtl/um_fifo.sv
rtl/um_ram_1r1w.sv
rtl/um_jobq_check.sv
rtl/um_jobq_dispq.sv
rtl/um_jobq_slot_addr.sv
rtl/um_jobq_fetch.sv
rtl/um_jobq_table.sv
rtl/um_jobq_rec.sv
rtl/um_jobq.sv
formal/um_jobq_props.sv
dv/unit/um_jobq/um_jobq_tb.sv
