# Context memory with the scalars argument of pick_operand two entries wider
#
# pick_operand forms only vpe_in_d and bpe_in_d, so each version is cut down
# to the logic that forms them (operand_cut.ys), and the two cuts make a
# combinational miter. The macro models are read as black boxes, so that
# their outputs become free inputs of both cuts. Optimization merges the
# logic that both sides share before the solver runs.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --empty-blackboxes -D SYNTHESIS -I gold gold/um_pkg.sv gold/um_step_pkg.sv gold/lint/fakeregfile_64x64.sv gold/lint/fakeregfile_32x46.sv gold/um_ram_1r1w.sv gold/um_ram_1r1w_mask.sv gold/um_ctx_mem.sv gold/um_ctx_fwd.sv gold/um_ctx.sv --top um_ctx
rename -top cut
script equiv/operand_cut.ys
rename cut gold
design -stash gold

read_slang --empty-blackboxes -D SYNTHESIS -I gate gate/um_pkg.sv gate/um_step_pkg.sv gate/lint/fakeregfile_64x64.sv gate/lint/fakeregfile_32x46.sv gate/um_ram_1r1w.sv gate/um_ram_1r1w_mask.sv gate/um_ctx_mem.sv gate/um_ctx_fwd.sv gate/um_ctx.sv --top um_ctx_mutant
rename -top cut
script equiv/operand_cut.ys
rename cut gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
flatten
opt

[files]
gold
gate
equiv
