+incdir+../include
+incdir+include
../cpr_pkg.sv
../cpr_reset_sync.sv
../cpr_pipe.sv
../cpr_cos_table.sv
../cpr_sincos.sv
../cpr_cordic.sv
../cpr_skid.sv
cpr_eq_pkg.sv
cpr_eq_beat_pkg.sv
cpr_eq_regs.sv
cpr_eq_ingress.sv
cpr_eq_fir.sv
cpr_eq_output.sv
cpr_eq_tracker.sv
cpr_eq_error.sv
cpr_eq_grad.sv
cpr_eq_centroid.sv
cpr_eq_taps.sv
cpr_eq_top.sv
