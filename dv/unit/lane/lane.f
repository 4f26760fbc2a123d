-Irtl
-y rtl
-y rtl/macros
+libext+.v
dv/unit/lane/dgn_lane_tb.sv
