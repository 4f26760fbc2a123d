[tasks]
pointers
words
flush
reach_flush
reach_order
hazard

[options]
pointers: mode prove
words: mode bmc
words: depth 48
flush: mode bmc
flush: depth 50
reach_flush: mode prove
reach_order: mode bmc
reach_order: depth 48
hazard: mode bmc
hazard: depth 48
timeout 300
reach_flush: expect fail
reach_order: expect fail

[engines]
pointers: abc pdr
words: abc bmc3
flush: abc bmc3
reach_flush: abc pdr
reach_order: abc bmc3
hazard: abc bmc3

[script]
pointers: read_slang -D SAMPLE_POINTERS dgn_sync.v dgn_reset_sync.v dgn_sample_fifo.v dgn_sample_fifo_formal.sv --top dgn_sample_fifo_formal
words: read_slang -G RESET_CLOCKS=3 -D SAMPLE_WORDS dgn_sync.v dgn_reset_sync.v dgn_sample_fifo.v dgn_sample_fifo_formal.sv --top dgn_sample_fifo_formal
flush: read_slang -D SAMPLE_FLUSH dgn_sync.v dgn_reset_sync.v dgn_sample_fifo.v dgn_sample_fifo_formal.sv --top dgn_sample_fifo_formal
reach_flush: read_slang -D SAMPLE_REACH_FLUSH dgn_sync.v dgn_reset_sync.v dgn_sample_fifo.v dgn_sample_fifo_formal.sv --top dgn_sample_fifo_formal
reach_order: read_slang -G RESET_CLOCKS=3 -D SAMPLE_REACH_ORDER dgn_sync.v dgn_reset_sync.v dgn_sample_fifo.v dgn_sample_fifo_formal.sv --top dgn_sample_fifo_formal
hazard: read_slang -G RESET_CLOCKS=3 -D SAMPLE_WORDS -D SAMPLE_HAZARD dgn_sync.v dgn_reset_sync.v dgn_sample_fifo.v dgn_sample_fifo_formal.sv --top dgn_sample_fifo_formal
prep -top dgn_sample_fifo_formal
memory_map
hazard: opt_clean
hazard: read_verilog -formal dgn_formal_hazard.v
hazard: tcl dgn_sample_fifo_hazard.tcl
hazard: hierarchy -top dgn_sample_fifo_formal
hazard: proc
hazard: flatten
techmap -map dgn_formal_ticks.v
opt_clean
select -assert-none t:$dff t:$adff t:$aldff t:$dffe t:$sdff t:$dffsr t:$dlatch t:$mem* t:$check r:TRG_WIDTH>0 %i

[files]
../../rtl/dgn_sync.v
../../rtl/dgn_reset_sync.v
../../rtl/dgn_sample_fifo.v
dgn_sample_fifo_formal.sv
dgn_formal_ticks.v
dgn_formal_hazard.v
dgn_sample_fifo_hazard.tcl
