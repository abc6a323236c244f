# Stream order, latency, the stall rule and the reset release at the ports of the compensator's layout top,
# with register reads only
[tasks]
prove control
bmc data
cover data

[options]
prove: mode prove
bmc: mode bmc
# A depth of 21 covers 3 cycles of reset and release, the latency of 13, the 2 entries of the output buffer
# and 3 cycles more. A marked beat can then pass every stage, be shown with the buffer full and be held by
# a stall, with a second marked beat behind it, which the cover run reaches by step 18. Each step past 19
# takes about twice as long as the one before, and a depth of 22 already took 8 minutes. Longer traffic,
# gaps and stalls rest on the unbounded proof of cpr_cd_order, which has the same ingress, output unit,
# stall register and latency. The banks keep their reset values, because the proof allows register reads
# only.
bmc: depth 21
cover: mode cover
# The cover points are reached by step 18, and a point not reached within 24 steps fails the run
cover: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --no-implicit-memories -F rtl/cd/cpr_cd_layout.f -F formal/cd/fv.f --top cpr_cd_top_order_fv
prep -top cpr_cd_top_order_fv
# The prover takes no cover points, and the p_data_ checks read the samples
control: delete t:$check n:p_data_* n:c_* %u %i
flatten
# With reads only both copies of the active bank keep their reset value, which we drive into the multiply so
# that its products fold to constant multiplies
data: select -set bank w:u_top.u_top.u_mult.active_?_q %ci1 w:u_top.u_top.u_mult.active_?_q %d
data: select -assert-count 2 w:u_top.u_top.u_mult.active_?_q
data: select -assert-min 1 @bank
data: delete @bank
data: connect -set u_top.u_top.u_mult.active_x_q delay_bank
data: connect -set u_top.u_top.u_mult.active_y_q delay_bank
data: opt -fast -noff
# Cone of the checks, bit by bit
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
