-F cpr_cd.f
cpr_cd_top_layout.sv
