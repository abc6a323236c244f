# Stream order, latency, progress and the buffer's stall rule through the compensator's ingress, a stand-in
# for the transforms and the multiply, and its output unit
[tasks]
prove
data
cover

[options]
prove: mode prove
data: mode prove
cover: mode cover
# The cover points are reached by step 20, and a point not reached within 30 steps fails the run
cover: depth 30

[engines]
prove: abc pdr
data: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F rtl/cd/cpr_cd_layout.f -F formal/cd/fv.f --top cpr_cd_order_fv
prep -top cpr_cd_order_fv
# The stream rules are proved without the samples. The checks on the samples (data) then assume them,
# which is sound because the first task proves them.
prove: delete t:$check n:p_data_* %i
data: chformal -assert2assume t:$check n:p_* %i n:p_data_* %d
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
