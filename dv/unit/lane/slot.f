-Irtl
-y rtl
-y rtl/macros
+libext+.v
dv/checkers/dgn_lane_checker.sv
dv/unit/lane/dgn_lane_slot_tb.sv
