# Layout constraints of one unit or top, ASAP7 (times in ps)

set clock_period 2500

# Port budgets. A unit's neighbours launch and capture on the same clock, so each side of a
# boundary gets 30% of the period. The early figures stand for the shortest path of a neighbour.
set input_max [expr {0.30 * $clock_period}]
set input_min 50
set output_max [expr {0.30 * $clock_period}]
set output_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# Port delays count from a virtual copy of the clock that layout gives the insertion delay of
# this unit's tree, because the neighbours' registers sit on the same tree. Counted from the
# ideal edge, every input missed hold by that delay, about 100 ps.
create_clock -name core_clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks {core_clk core_clk_ports}]

set inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]

# The reset of a unit comes from the top's synchronizer on the same clock, so it keeps its
# delays and its recovery and removal checks are timed like data.
set_input_delay -clock core_clk_ports -max $input_max $inputs
set_input_delay -clock core_clk_ports -min $input_min $inputs
set_output_delay -clock core_clk_ports -max $output_max [all_outputs]
set_output_delay -clock core_clk_ports -min $output_min [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
