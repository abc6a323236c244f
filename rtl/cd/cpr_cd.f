+incdir+../include
+incdir+include
../cpr_pkg.sv
../cpr_reset_sync.sv
../cpr_pipe.sv
../cpr_cos_table.sv
../cpr_sincos.sv
../cpr_skid.sv
cpr_cd_pkg.sv
cpr_cd_beat_pkg.sv
cpr_cd_regs.sv
cpr_cd_coef.sv
cpr_cd_ingress.sv
cpr_cd_fft.sv
cpr_cd_mult.sv
cpr_cd_output.sv
cpr_cd_top.sv
