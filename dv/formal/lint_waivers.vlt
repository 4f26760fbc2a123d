`verilator_config

// wrapper state starts from declared values, which only the prover reads
lint_off -rule PROCASSINIT -file "*dv/formal/*"

// outputs that no property reads are left open
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/dgn_out_path_formal.sv" -match "*irq_status*"

// each reset pin drives its reset synchronizer and, as data, the peer-domain hold
lint_off -rule SYNCASYNCNET -file "*dv/formal/dgn_sample_fifo_formal.sv" -match "*_pin_reg*"

// at two channels the lane's three-bit slot numbers index two-entry arrays
lint_off -rule WIDTHTRUNC -file "*rtl/dgn_lane*.v"
lint_off -rule WIDTHTRUNC -file "*rtl/dgn_ram_1r1w.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgn_ram_1r1w.v" -match "*_addr*"
