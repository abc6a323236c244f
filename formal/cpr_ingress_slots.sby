# Pilot slots leave the ingress packed, in lane order and matching the pilot mask, at the full 48 lanes
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F rtl/cpr.f -F formal/fv.f --top cpr_ingress_slots_fv -G Lanes=48
prep -top cpr_ingress_slots_fv

[files]
rtl/
formal/
