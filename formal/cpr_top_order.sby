# Stream order, latency and progress at the ports of the 12-lane top, reading registers only
[tasks]
prove control
bmc marks
bmc_counts counts
cover

[options]
prove: mode prove
prove: timeout 600
bmc: mode bmc
# Both bounded runs go to depth 54, which leaves 10 cycles for input gaps, stalls and further resets beside
# the 4 cycles of reset and release, the 38 of latency and the 2 of the output buffer. That fills the
# pipeline and the buffer with beats and bubbles in any order. Longer traffic rests on the unbounded proof of
# cpr_stream_order. Each step past 50 takes about twice as long as the one before.
bmc: depth 54
bmc: timeout 1500
bmc_counts: mode bmc
bmc_counts: depth 54
bmc_counts: timeout 1500
cover: mode cover
cover: depth 50
cover: timeout 600

[engines]
prove: abc pdr
bmc: abc bmc3
bmc_counts: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --no-implicit-memories -F rtl/cpr_layout.f -F formal/fv.f --top cpr_top_order_fv
prep -top cpr_top_order_fv
control: delete t:$check n:*_mark_* n:*_count_* %u %i
marks: delete t:$check n:*_count_* %i
counts: delete t:$check n:*_mark_* %i
flatten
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
