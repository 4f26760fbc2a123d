-Irtl
-y rtl
-y rtl/macros
+libext+.v
dv/unit/loop/dgn_loop_tb.sv
