[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
timeout 300
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . dgn_record_arbiter.v dgn_out_fifo.v dgn_ram_1p.v dgn_irq.v dgn_out_path_formal.sv --top dgn_out_path_formal
prep -top dgn_out_path_formal

[files]
../../rtl/dgn_defs.vh
../../rtl/dgn_record_arbiter.v
../../rtl/dgn_out_fifo.v
../../rtl/dgn_ram_tiles.vh
../../rtl/dgn_ram_1p.v
../../rtl/dgn_irq.v
dgn_out_path_formal.sv
