-F cpr.f
cpr_top_layout.sv
