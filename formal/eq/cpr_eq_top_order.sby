# Stream order, latency and progress at the ports of the 12-lane top, with register reads only
[tasks]
prove control
bmc data
cover data

[options]
prove: mode prove
bmc: mode bmc
# 20 cycles cover 4 of reset and release, the latency of 7, the 2 entries of the output buffer and 7 of
# gaps, stalls and further resets, which is enough to fill the pipeline and the buffer and to stall with a
# marked beat in any stage. Each step past 16 took about twice as long as the one before. Fewer than 64
# beats are accepted, so no window ends and the tap bank keeps the centre spike that the cut below puts
# into the FIR.
bmc: depth 20
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --no-implicit-memories -F rtl/eq/cpr_eq_layout.f -F formal/eq/fv.f --top cpr_eq_top_order_fv
prep -top cpr_eq_top_order_fv
control: delete t:$check n:p_data_* %i
flatten
# The FIR's tap copies are loaded from the tap bank at every advance. Within the bound the bank holds the
# centre spike, so we drive the copies with it. The products by zero fold away here, and the solver's own
# rewriting takes the products by the constant unity parts.
data: select -set copies w:u_top.u_top.u_fir.tap_q %ci1 w:u_top.u_top.u_fir.tap_q %d
data: select -assert-min 1 @copies
data: delete @copies
data: connect -set u_top.u_top.u_fir.tap_q fir_spike_taps
data: opt -fast
opt_clean
splitcells
simplemap t:$*dff* t:$mux
select -set observed t:$check %ci*
delete @observed %n t:* %i
opt_clean
select -assert-min 1 t:$check

[files]
rtl/
formal/
