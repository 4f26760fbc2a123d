`verilator_config

// fe_rst_n clears its own reset synchronizer and also reaches the core as
// data, through the sample FIFO's two-flop synchronizer
lint_off -rule SYNCASYNCNET -file "*rtl/dgn_top.v" -match "*fe_rst_n*"
