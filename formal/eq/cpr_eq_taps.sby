# At most one adaptation update of the tap accumulators a window, and pending spans never overlap. The
# window rules and the change rule are proved apart, because the first needs no accumulator. The count of
# adaptation changes then assumes both, which is sound because the other two tasks prove them.
# The count also cuts the accumulators to a free value. The change rule that it assumes is all it needs of
# them, and the datapath of the staged update made the unbounded proof run out of time.
[tasks]
prove
changes
adapt
cover

[options]
prove: mode prove
changes: mode prove
adapt: mode prove
cover: mode cover
cover: depth 130

[engines]
prove: abc pdr
changes: abc pdr
adapt: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F rtl/eq/cpr_eq.f -F formal/eq/fv.f --top cpr_eq_taps_fv -G Taps=3
prep -top cpr_eq_taps_fv
prove: delete t:$check n:p_changes_* n:p_one_change_* %u %i
changes: delete t:$check n:p_* %i n:p_changes_* %d
adapt: delete t:$check n:p_* %i n:p_one_change_* n:p_changes_* n:p_one_load_* %u %u %d
adapt: chformal -assert2assume n:p_changes_* n:p_one_load_* %u
flatten
adapt: cutpoint w:bank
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
