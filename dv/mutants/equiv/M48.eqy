# Issue stage with the quarter select widened by two bits past its top

[gold]
read_slang -D SYNTHESIS -I gold gold/um_pkg.sv gold/um_step_pkg.sv gold/um_seq_gmd_pkg.sv gold/um_seq_evd_pkg.sv gold/um_seq_gen_pkg.sv gold/um_seq_issue.sv --top um_seq_issue
prep -top um_seq_issue

# The mutant selects two bits past the top of the quarter field. The
# language reads them as X, and slang refuses that unless the error is
# lowered to a warning.
[gate]
read_slang -Wno-error=range-oob -D SYNTHESIS -I gate gate/um_pkg.sv gate/um_step_pkg.sv gate/um_seq_gmd_pkg.sv gate/um_seq_evd_pkg.sv gate/um_seq_gen_pkg.sv gate/um_seq_issue.sv --top um_seq_issue
prep -top um_seq_issue

# Prove the module as one partition to keep the run short
[partition *]
merge *

[strategy sat]
use sat
depth 5
