# Context memory with the decide flag of the write-back reset to one

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I gold gold/um_pkg.sv gold/um_step_pkg.sv gold/lint/fakeregfile_64x64.sv gold/lint/fakeregfile_32x46.sv gold/um_ram_1r1w.sv gold/um_ram_1r1w_mask.sv gold/um_ctx_mem.sv gold/um_ctx_fwd.sv gold/um_ctx.sv gate/um_ctx.sv equiv/ctx_wb_miter.sv --top ctx_wb_miter
prep -top ctx_wb_miter

[files]
gold
gate
equiv
