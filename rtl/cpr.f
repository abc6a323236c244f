+incdir+include
cpr_pkg.sv
cpr_beat_pkg.sv
cpr_reset_sync.sv
cpr_pipe.sv
cpr_cos_table.sv
cpr_sincos.sv
cpr_mac.sv
cpr_scan.sv
cpr_cordic.sv
cpr_slip.sv
cpr_skid.sv
cpr_regs.sv
cpr_ingress.sv
cpr_freq.sv
cpr_freq_est.sv
cpr_modrem.sv
cpr_wiener_loop.sv
cpr_wiener.sv
cpr_unwrap.sv
cpr_derot.sv
cpr_monitors.sv
cpr_top.sv
