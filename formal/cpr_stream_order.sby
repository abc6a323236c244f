# Lane order, nothing lost or duplicated, and progress through the stream skeleton
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F rtl/cpr.f -F formal/fv.f --top cpr_stream_order_fv -G Lanes=4 -G Depth=3
prep -top cpr_stream_order_fv

[files]
rtl/
formal/
