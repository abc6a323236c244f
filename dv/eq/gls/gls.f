+incdir+../../../rtl/include
+incdir+../../../rtl/eq/include
+define+CPR_EQ_TB_LAYOUT
../../../rtl/cpr_pkg.sv
../../../rtl/eq/cpr_eq_pkg.sv
../../../rtl/eq/cpr_eq_beat_pkg.sv
-F ../tb/tb.f
cpr_eq_gls_monitor.sv
