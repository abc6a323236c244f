# Stream order, delivery and progress at the ports of the 12-lane top, cpr_top_layout
[tasks]
prove marks
bmc counts
cover marks
cover_counts counts

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 50
cover_counts: mode cover
cover_counts: depth 50

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
cover_counts: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --no-implicit-memories -F rtl/cpr_layout.f -F formal/fv.f --top cpr_top_order_fv
prep -top cpr_top_order_fv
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
