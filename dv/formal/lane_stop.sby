[tasks]
half

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I . dgn_lane_command.v dgn_lane_stop_formal.sv --top dgn_lane_stop_formal
prep -top dgn_lane_stop_formal

[files]
../../rtl/dgn_defs.vh
../../rtl/dgn_lane_row.vh
../../rtl/dgn_lane_command.v
dgn_lane_stop_formal.sv
