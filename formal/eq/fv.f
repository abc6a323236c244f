# Harnesses of the equalizer, read after rtl/eq/cpr_eq.f
cpr_eq_order_fv.sv
cpr_eq_taps_fv.sv
cpr_eq_top_order_fv.sv
