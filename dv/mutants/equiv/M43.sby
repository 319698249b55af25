# Context memory with a scalar bank read when the step is valid or names it
#
# The issue task shows that the issue stage sets the read of every scalar
# bank that an operand of the step names. The ctx task runs both versions
# of um_ctx on such steps and compares their PE inputs. Its memories are
# read models that give both copies the same word, which the connect lines
# below tie together once the black boxes of the words are removed.

[tasks]
issue
ctx

[options]
mode prove
issue: depth 3
ctx: depth 4

[engines]
issue: smtbmc yices
ctx: smtbmc bitwuzla

[script]
issue: read_slang -D SYNTHESIS -I gold gold/um_pkg.sv gold/um_step_pkg.sv gold/um_step_desc_pkg.sv gold/um_seq_gmd_pkg.sv gold/um_seq_evd_pkg.sv gold/um_seq_gen_pkg.sv gold/um_seq_place.sv gold/um_seq_issue.sv equiv/issue_scalar_check.sv --top issue_scalar_check
issue: prep -flatten -top issue_scalar_check
ctx: read_slang --empty-blackboxes -D SYNTHESIS -I gold gold/um_pkg.sv gold/um_step_pkg.sv equiv/ctx_read_model.sv gold/um_ctx_fwd.sv gold/um_ctx.sv gate/um_ctx.sv equiv/ctx_pe_miter.sv --top ctx_pe_miter
ctx: delete t:*proof_word*
ctx: connect -set u_gate.g_scalar[0].u_bank.word u_gold.g_scalar[0].u_bank.word
ctx: connect -set u_gate.g_scalar[1].u_bank.word u_gold.g_scalar[1].u_bank.word
ctx: connect -set u_gate.g_scalar[2].u_bank.word u_gold.g_scalar[2].u_bank.word
ctx: connect -set u_gate.g_scalar[3].u_bank.word u_gold.g_scalar[3].u_bank.word
ctx: connect -set u_gate.g_scalar[4].u_bank.word u_gold.g_scalar[4].u_bank.word
ctx: connect -set u_gate.g_scalar[5].u_bank.word u_gold.g_scalar[5].u_bank.word
ctx: connect -set u_gate.g_scalar[6].u_bank.word u_gold.g_scalar[6].u_bank.word
ctx: connect -set u_gate.g_scalar[7].u_bank.word u_gold.g_scalar[7].u_bank.word
ctx: connect -set u_gate.g_dir[0].u_bank.word u_gold.g_dir[0].u_bank.word
ctx: connect -set u_gate.g_dir[1].u_bank.word u_gold.g_dir[1].u_bank.word
ctx: connect -set u_gate.g_dir[2].u_bank.word u_gold.g_dir[2].u_bank.word
ctx: connect -set u_gate.g_dir[3].u_bank.word u_gold.g_dir[3].u_bank.word
ctx: connect -set u_gate.g_mem[0].u_mem.word u_gold.g_mem[0].u_mem.word
ctx: connect -set u_gate.g_mem[1].u_mem.word u_gold.g_mem[1].u_mem.word
ctx: connect -set u_gate.g_mem[2].u_mem.word u_gold.g_mem[2].u_mem.word
ctx: setundef -undriven -anyseq
ctx: prep -flatten -top ctx_pe_miter
ctx: opt

[files]
gold
gate
equiv
