# Iolite-FTL timing constraints
# Times are in picoseconds, the unit of the standard-cell libraries.

set clock_period 2500
set input_delay_max 1000
set input_delay_min 100
set output_delay_max 1000
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# Ports of the on-chip neighbors, which share the clock
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# The reset input is timed like the other inputs. A unit's reset comes from the reset
# synchronizer and is checked for recovery and removal at every register once the layout has
# built its tree. The top's reset reaches only the synchronizer.
