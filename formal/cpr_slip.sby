# Quadrants move only at pilot lanes, once per pilot, with the slip flag set exactly on a move
[tasks]
prove lanes_12
prove_full lanes_48
cover lanes_12

[options]
prove: mode prove
prove_full: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
prove_full: abc pdr
cover: smtbmc bitwuzla

[script]
lanes_12: read_slang -DSYNTHESIS -DFORMAL -F rtl/cpr.f -F formal/fv.f --top cpr_slip_fv -G Lanes=12
lanes_48: read_slang -DSYNTHESIS -DFORMAL -F rtl/cpr.f -F formal/fv.f --top cpr_slip_fv -G Lanes=48
prep -top cpr_slip_fv

[files]
rtl/
formal/
