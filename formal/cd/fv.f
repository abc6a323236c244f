# Harnesses of the compensator, read after rtl/cd/cpr_cd_layout.f
cpr_cd_order_fv.sv
cpr_cd_bank_fv.sv
cpr_cd_top_order_fv.sv
