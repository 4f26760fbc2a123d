-Irtl
-y rtl
-y rtl/macros
+libext+.v
dv/unit/seq/dgn_chan_seq_tb.sv
dv/checkers/dgn_chan_seq_checker.sv
dv/checkers/dgn_ram_1r1w_checker.sv
