# ASAP7 times are in picoseconds

set core_period 2444
set fe_period   24440

# clocks
# Most units name their core clock clk. Only the sample front has fe_clk.
set core_clock_port [get_ports -quiet core_clk]
if {[llength $core_clock_port] == 0} {
  set core_clock_port [get_ports clk]
}
create_clock -name core_clk -period $core_period $core_clock_port

set fe_clock_port [get_ports -quiet fe_clk]
set has_fe_clock [expr {[llength $fe_clock_port] > 0}]
if {$has_fe_clock} {
  create_clock -name fe_clk -period $fe_period $fe_clock_port

  # The clocks have no known phase. Paths across are bounded to one core
  # period, without clock latency, so that the bits of a gray pointer reach
  # the synchronizers together.
  set_max_delay -ignore_clock_latency -from [get_clocks fe_clk] -to [get_clocks core_clk] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks fe_clk] $core_period
  set_min_delay -from [get_clocks fe_clk] -to [get_clocks core_clk] 0
  set_min_delay -from [get_clocks core_clk] -to [get_clocks fe_clk] 0
}

# port groups
set fe_patterns {s_sample_* tic_in fe_rst_n fe_rst_raw_n}
set asynchronous_patterns {*_rst_raw_n tic_in}

set core_inputs {}
set fe_inputs {}
set asynchronous_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  set in_fe 0
  foreach pattern $fe_patterns {
    if {$has_fe_clock && [string match $pattern $name]} {
      set in_fe 1
    }
  }
  if {$in_fe} {
    lappend fe_inputs $port
  } else {
    lappend core_inputs $port
  }
  foreach pattern $asynchronous_patterns {
    if {[string match $pattern $name]} {
      lappend asynchronous_inputs $port
    }
  }
}

# unit ports
# Unit ports are registered in the block on at least one side, so each
# port gets half the period. The synchronous resets come from the reset
# synchronizer flops of the top level and are timed like data.
set_input_delay  -clock core_clk -max [expr 0.50 * $core_period] $core_inputs
set_input_delay  -clock core_clk -min [expr 0.05 * $core_period] $core_inputs
set_output_delay -clock core_clk -max [expr 0.50 * $core_period] [all_outputs]
set_output_delay -clock core_clk -min [expr 0.05 * $core_period] [all_outputs]

if {[llength $fe_inputs] > 0} {
  set_input_delay -clock fe_clk -max [expr 0.50 * $fe_period] $fe_inputs
  set_input_delay -clock fe_clk -min [expr 0.05 * $fe_period] $fe_inputs
}

# core_rst_raw_n clears a reset synchronizer whose output only one flop
# takes, and fe_rst_raw_n and tic_in enter two-flop synchronizers, so their
# paths are false. They keep their delays so that every port has both limits.
if {[llength $asynchronous_inputs] > 0} {
  set_false_path -from $asynchronous_inputs
}

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
