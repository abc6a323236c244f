# One tap update and one row move a window at most, with pending spans that do not overlap
[tasks]
prove
changes
adapt
moves
cover

[options]
prove: mode prove
changes: mode prove
adapt: mode prove
moves: mode prove
cover: mode cover
cover: depth 130
# The traces are simulated from their witness files. With the step's datapath in the cone, the solver took
# about 4 minutes to write each 65-step trace itself, which put the run past its time limit.
cover: vcd_sim on

[engines]
prove: abc pdr
changes: abc pdr
adapt: abc pdr
moves: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F rtl/eq/cpr_eq.f -F formal/eq/fv.f --top cpr_eq_taps_fv -G Taps=3
prep -top cpr_eq_taps_fv
# The window rules and the change rule are proved apart, because the first needs no accumulator. The count
# of adaptation changes (adapt) then assumes both, which is sound because the other two tasks prove them.
prove: delete t:$check n:p_changes_* n:p_one_change_* n:p_one_move_* %u %u %i
changes: delete t:$check n:p_* %i n:p_changes_* %d
adapt: delete t:$check n:p_* %i n:p_one_change_* n:p_changes_* n:p_one_load_* %u %u %d
adapt: chformal -assert2assume n:p_changes_* n:p_one_load_* %u
# The row-move count holds for results as the correlator gives them, one for each adapting window, inside
# its pending span and formed before its report beat. Those assumptions (e_*) serve that task alone.
moves: delete t:$check n:p_* %i n:p_one_move_* %d
cover: delete t:$check n:p_one_move_* %i
prove: delete t:$check n:e_* %i
changes: delete t:$check n:e_* %i
adapt: delete t:$check n:e_* %i
cover: delete t:$check n:e_* %i
flatten
# The accumulators are cut to a free value. The change count needs no more of them than the change rule it
# assumes, and the datapath of the staged update made the unbounded proof run out of time.
adapt: cutpoint w:bank
# The decided move is cut free, because the move count holds for any decision.
moves: cutpoint w:u_taps.move_q
# Cutting the measurement and the two rules free keeps the centroid unit and the products of the limits out of
# the solver (with them the run took 15 minutes, and 5 without), and leaves the eligibility and the stages to
# reach.
cover: cutpoint w:u_taps.measure w:u_taps.rule_x_q w:u_taps.rule_y_q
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
