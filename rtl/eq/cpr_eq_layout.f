-F cpr_eq.f
cpr_eq_top_layout.sv
