# Stream order, latency and progress through the equalizer's ingress, a stand-in FIR and its output unit
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F rtl/eq/cpr_eq.f -F formal/eq/fv.f --top cpr_eq_order_fv -G Lanes=2 -G Taps=3 -G FirStages=2
prep -top cpr_eq_order_fv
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
