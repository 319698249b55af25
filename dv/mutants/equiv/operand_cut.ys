# Keep the logic that forms the PE inputs of um_ctx, up to the registers
# The module is named cut while this runs.
prep -top cut
flatten
opt_clean
select -set keep w:vpe_in_d w:bpe_in_d %u %ci*:-$dff,$adff,$sdff,$dffe,$adffe,$sdffe,$sdffce,$aldff,fakeregfile_64x64,fakeregfile_32x46
delete cut/* @keep %d

# Read the registers and macro outputs left outside as free inputs
setundef -undriven -expose
expose w:vpe_in_d w:bpe_in_d
opt_clean
