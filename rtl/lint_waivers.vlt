`verilator_config

// each raw reset drives its own reset synchronizer and, as data through
// dgn_sync, the peer-domain hold of the sample FIFO
lint_off -rule SYNCASYNCNET -file "*rtl/dgn_top.v" -match "*fe_rst_n*"
lint_off -rule SYNCASYNCNET -file "*rtl/dgn_top.v" -match "*core_rst_n*"
