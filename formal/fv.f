# Harnesses, read after rtl/cpr.f
cpr_stream_order_fv.sv
cpr_slip_fv.sv
cpr_ingress_slots_fv.sv
cpr_top_order_fv.sv
