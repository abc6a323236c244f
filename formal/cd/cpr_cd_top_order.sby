# Stream order, latency, the stall rule and the reset release at the ports of the compensator's layout top,
# with register reads only
[tasks]
prove control
bmc data
cover data

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30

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
# With reads only the active bank keeps its reset value, which we drive into the multiply so that its
# products fold to constant multiplies
data: select -set bank w:u_top.u_top.u_mult.active_q %ci1 w:u_top.u_top.u_mult.active_q %d
data: select -assert-min 1 @bank
data: delete @bank
data: connect -set u_top.u_top.u_mult.active_q delay_bank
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
