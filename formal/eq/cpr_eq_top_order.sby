# Stream order, latency and progress at the ports of the 12-lane top, with register reads only
[tasks]
prove control
bmc data
cover data

[options]
prove: mode prove
bmc: mode bmc
# A depth of 20 covers 4 cycles of reset and release, the latency of 7, the 2 entries of the output buffer
# and 7 of gaps, stalls and further resets. That fills the pipeline and the buffer with beats and bubbles in
# any order and stalls with a marked beat in any stage. Longer traffic rests on the unbounded proof of
# cpr_eq_order. At most 16 beats are accepted, fewer than the 64 of the shortest window, so no update is
# applied and the tap bank keeps the centre spike that the cut below puts into the FIR. Each step past 16
# takes about twice as long as the one before.
bmc: depth 20
cover: mode cover
# The cover points are reached by step 12, and a point not reached within 30 steps fails the run
cover: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --no-implicit-memories -F rtl/eq/cpr_eq_layout.f -F formal/eq/fv.f --top cpr_eq_top_order_fv
prep -top cpr_eq_top_order_fv
# The prover takes no cover points, and the p_data_ checks read the symbols
control: delete t:$check n:p_data_* n:c_* %u %i
flatten
# The FIR's tap copies are loaded from the tap bank at every advance. Within the bound the bank holds the
# centre spike, so we drive the copies with it.
data: select -set copies w:u_top.u_top.u_fir.tap_q %ci1 w:u_top.u_top.u_fir.tap_q %d
data: select -assert-min 1 @copies
data: delete @copies
data: connect -set u_top.u_top.u_fir.tap_q fir_spike_taps
# The products by the spike fold here. The flip-flops are left alone (-noff), so that those without a reset
# keep a free start value.
data: opt -fast -noff
# Cone of the checks, bit by bit
# A check that reads one bit of a bus would otherwise keep the drivers of all its bits, which here brings in
# the whole adaptation loop. Splitting the nets before the cells are mapped is quick.
splitnets
splitcells
simplemap t:$*dff* t:$mux
select -set observed t:$check %ci*
delete @observed %n t:* %i
opt_clean
select -assert-min 1 t:$check

[files]
rtl/
formal/
