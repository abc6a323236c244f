+incdir+../../rtl/include
+define+CPR_TB_LAYOUT
../../rtl/cpr_pkg.sv
../../rtl/cpr_beat_pkg.sv
-F ../tb/tb.f
