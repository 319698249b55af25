# Normalizer with the widened fraction select, at both widths in use

[gold]
read_slang -I gold gold/um_pkg.sv gold/um_pe_lzc.sv gold/um_pe_norm.sv equiv/norm_pair.sv --top norm_pair
prep -top norm_pair

# The mutant selects two bits past the top of rounded. The language reads
# them as X, and slang refuses that unless the error is lowered to a warning.
[gate]
read_slang -Wno-error=range-oob -I gate gate/um_pkg.sv gate/um_pe_lzc.sv gate/um_pe_norm.sv equiv/norm_pair.sv --top norm_pair
prep -top norm_pair

# Prove the module as one partition to keep the run short
[partition *]
merge *

[strategy sat]
use sat
depth 5
