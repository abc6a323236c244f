# Stream order, latency and progress at the ports of the 12-lane top, cpr_top_layout, reading registers only
# prove: unbounded (PDR), reset and release, in_ready after out_ready, a shown beat held until delivered.
# bmc: bounded, depth 54, one-hot marks: exactly once, in order, lanes in place, shown in the 38th
# advancing cycle, delivered within 39 cycles of out_ready held high.
# bmc_counts: bounded, depth 54, counted watch: the n-th delivered beat is the n-th accepted one, nothing is
# delivered beyond the accepted count, at most 40 in flight, a delivery within 38 cycles of out_ready held high.
# Depth 54 leaves 10 cycles of input gaps and stalls around the 4 cycles of reset and release, the 38 of
# latency and the 2 of the output buffer.
# cover: the bounds and the watched deliveries are reached, depth 50.
[tasks]
prove control
bmc marks
bmc_counts counts
cover

[options]
prove: mode prove
prove: timeout 600
bmc: mode bmc
bmc: depth 54
bmc: timeout 840
bmc_counts: mode bmc
bmc_counts: depth 54
bmc_counts: timeout 840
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
