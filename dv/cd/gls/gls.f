+incdir+../../../rtl/include
+incdir+../../../rtl/cd/include
+define+CPR_CD_TB_LAYOUT
../../../rtl/cpr_pkg.sv
../../../rtl/cd/cpr_cd_pkg.sv
../../../rtl/cd/cpr_cd_beat_pkg.sv
-F ../tb/tb.f
cpr_cd_gls_monitor.sv
