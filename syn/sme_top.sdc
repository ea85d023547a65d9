# Smelter-SPD timing constraints, ASAP7 (times in ps)

set clock_period 2500
set input_max [expr {0.30 * $clock_period}]
set input_min 50
set output_max [expr {0.30 * $clock_period}]
set output_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks core_clk]

# Hold launches and captures on one edge, so cycle-to-cycle jitter does not count there.
set_clock_uncertainty -hold 20 [get_clocks core_clk]

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay -clock core_clk -max $input_max $data_inputs
set_input_delay -clock core_clk -min $input_min $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# The reset input feeds only the synchronizer's asynchronous pins.
set_false_path -from [get_ports rst_ni]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
