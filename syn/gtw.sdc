# Gigha-TWA timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 libraries.

# Clock
set clock_period 3000
create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Port budgets
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clk -max $input_delay_max $data_inputs
set_input_delay -clock core_clk -min $input_delay_min $data_inputs
set_output_delay -clock core_clk -max $output_delay_max [all_outputs]
set_output_delay -clock core_clk -min $output_delay_min [all_outputs]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The reset reaches every register unbuffered until placement builds its
# tree, and its delay before then means nothing, so its paths are cut.
set_false_path -from [get_ports i_rst_n]
