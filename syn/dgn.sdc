# ASAP7 times are in picoseconds

set core_period 2444
set fe_period   24440

create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name fe_clk   -period $fe_period   [get_ports fe_clk]

# the clocks share a reference but have no known phase, so the crossing is
# asynchronous. Gray pointer and data paths are bounded to one core period
# so that the bits of a pointer arrive together at the synchronizers.
set_max_delay -ignore_clock_latency -from [get_clocks fe_clk] -to [get_clocks core_clk] $core_period
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks fe_clk] $core_period
set_min_delay -from [get_clocks fe_clk] -to [get_clocks core_clk] 0
set_min_delay -from [get_clocks core_clk] -to [get_clocks fe_clk] 0

# apb and interrupt
set apb_inputs [get_ports {s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set apb_outputs [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr irq}]
set_input_delay  -clock core_clk -max [expr 0.40 * $core_period] $apb_inputs
set_input_delay  -clock core_clk -min [expr 0.05 * $core_period] $apb_inputs
set_output_delay -clock core_clk -max [expr 0.40 * $core_period] $apb_outputs
set_output_delay -clock core_clk -min [expr 0.05 * $core_period] $apb_outputs

# sample port
set sample_inputs [get_ports {s_sample_valid s_sample_i* s_sample_q*}]
set_input_delay -clock fe_clk -max [expr 0.50 * $fe_period] $sample_inputs
set_input_delay -clock fe_clk -min [expr 0.05 * $fe_period] $sample_inputs

# asynchronous inputs
# The reset pins drive only the asynchronous clears of reset synchronizers
# and, for fe_rst_n, a two-flop synchronizer of core_clk. tic_in enters a
# two-flop synchronizer of fe_clk. Their paths are false. Past a reset
# synchronizer the release is timed from its last flop, and only the
# assertion goes untimed. The sample FIFO, which keeps its pointers through
# a core reset, takes that assertion through one flop of each clock. The
# ports still get delays to the clock that samples them, so that every
# port is constrained at both limits.
set fe_async_inputs [get_ports {fe_rst_n tic_in}]
set core_async_inputs [get_ports core_rst_n]
set_input_delay -clock fe_clk -max [expr 0.50 * $fe_period] $fe_async_inputs
set_input_delay -clock fe_clk -min [expr 0.05 * $fe_period] $fe_async_inputs
set_input_delay -clock core_clk -max [expr 0.40 * $core_period] $core_async_inputs
set_input_delay -clock core_clk -min [expr 0.05 * $core_period] $core_async_inputs
set_false_path -from [get_ports {fe_rst_n core_rst_n tic_in}]

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
