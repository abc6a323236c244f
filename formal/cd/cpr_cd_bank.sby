# APPLY, PENDING, BUSY and the bank load of the compensator's layout top, with APB4 accesses chosen by the
# solver
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
# The last point is an APPLY after a GENERATE, which waits for the N + 4 BUSY cycles behind 4 cycles of
# reset and two writes. A point not reached within 44 steps fails the run.
cover: depth 44

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --no-implicit-memories -F rtl/cd/cpr_cd_layout.f -F formal/cd/fv.f --top cpr_cd_bank_fv
prep -top cpr_cd_bank_fv
flatten
# The generator's coefficients and the saturation count are cut to free values. No check depends on what
# the generator writes, only on when, and the count is the one link from the data path to the read data.
cutpoint w:u_top.u_top.u_coef.round_coef_q w:u_top.u_top.saturated_count
# Cone of the checks, bit by bit, so that only the checked bins of the banks stay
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
