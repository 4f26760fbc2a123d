[tasks]
slots
handshake
phase
reach_tic
reach_hold
reach_commit

[options]
mode prove
timeout 300
reach_tic: expect fail
reach_tic: vcd off
reach_hold: vcd off
reach_hold: expect fail
phase: mode bmc
phase: depth 48
reach_commit: mode bmc
reach_commit: depth 48
reach_commit: expect fail
reach_commit: vcd off

[engines]
slots: abc pdr
handshake: abc pdr
reach_tic: abc pdr
reach_hold: abc pdr
phase: abc bmc3
reach_commit: abc bmc3

[script]
slots: read_slang -I . -D LANE_SLOTS dgn_code_gen.v dgn_lane_command.v dgn_lane_pipe.v dgn_lane_reader.v dgn_lane.v dgn_ram_1r1w.v dgn_lane_formal.sv --top dgn_lane_formal
handshake: read_slang -I . -D LANE_HANDSHAKE dgn_code_gen.v dgn_lane_command.v dgn_lane_pipe.v dgn_lane_reader.v dgn_lane.v dgn_ram_1r1w.v dgn_lane_formal.sv --top dgn_lane_formal
reach_tic: read_slang -I . -D LANE_SLOTS -D LANE_REACH dgn_code_gen.v dgn_lane_command.v dgn_lane_pipe.v dgn_lane_reader.v dgn_lane.v dgn_ram_1r1w.v dgn_lane_formal.sv --top dgn_lane_formal
reach_hold: read_slang -I . -D LANE_HANDSHAKE -D LANE_REACH dgn_code_gen.v dgn_lane_command.v dgn_lane_pipe.v dgn_lane_reader.v dgn_lane.v dgn_ram_1r1w.v dgn_lane_formal.sv --top dgn_lane_formal
phase: read_slang -I . -D LANE_PHASE dgn_code_gen.v dgn_lane_command.v dgn_lane_pipe.v dgn_lane_reader.v dgn_lane.v dgn_ram_1r1w.v dgn_lane_formal.sv --top dgn_lane_formal
reach_commit: read_slang -I . -D LANE_PHASE -D LANE_REACH dgn_code_gen.v dgn_lane_command.v dgn_lane_pipe.v dgn_lane_reader.v dgn_lane.v dgn_ram_1r1w.v dgn_lane_formal.sv --top dgn_lane_formal
prep -top dgn_lane_formal
phase: cutpoint dgn_lane_pipe/w:sums_n_reg
reach_commit: cutpoint dgn_lane_pipe/w:sums_n_reg

[files]
../../rtl/dgn_defs.vh
../../rtl/dgn_lane_row.vh
../../rtl/dgn_ram_tiles.vh
../../rtl/dgn_code_gen.v
../../rtl/dgn_lane_command.v
../../rtl/dgn_lane_pipe.v
../../rtl/dgn_lane_reader.v
../../rtl/dgn_lane.v
../../rtl/dgn_ram_1r1w.v
dgn_lane_formal.sv
