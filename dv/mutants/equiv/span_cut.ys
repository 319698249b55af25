# Keep the plan and span registers of um_gmd and their fan-in up to other registers
prep -top um_gmd
flatten
memory_map
opt_clean
select -set flops w:plan_q w:quad_q1 %u w:span_q2 %u %ci1 c:* %i
select -set keep @flops %ci1:+[D] %ci*:-$dff,$adff,$sdff,$dffe,$adffe,$sdffe,$sdffce,$aldff @flops %u w:plan_q %u w:quad_q1 %u w:span_q2 %u
delete um_gmd/* @keep %d

# Read the registers left outside as free inputs
setundef -undriven -expose
expose w:plan_q w:quad_q1 w:span_q2
opt_clean
