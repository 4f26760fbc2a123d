# one unit alone, for area and depth while it changes; ASAP7 times in ps

set core_period 2444

create_clock -name core_clk -period $core_period [get_ports clk]

# unit ports are registered on both sides in the block, so a port gets
# half the period
set unit_inputs [all_inputs -no_clocks]
set_input_delay  -clock core_clk -max [expr 0.50 * $core_period] $unit_inputs
set_input_delay  -clock core_clk -min 0 $unit_inputs
set_output_delay -clock core_clk -max [expr 0.50 * $core_period] [all_outputs]
set_output_delay -clock core_clk -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
