# Layout constraints of one unit or part, ASAP7 (times in ps)

set clock_period 2500
set setup_uncertainty 50
set hold_uncertainty 20

# Port budgets. Every output leaves from a register or a short gate after one, so a part must
# drive its outputs within output_max of the edge and hold them for output_min. The neighbour
# that takes them is timed with those figures plus the wire between the two parts, and a path
# from a register in one part to a register in another then fits the period. A path from an
# input port to an output port misses setup by at least the wire allowance.
set output_max 600
set output_min 30
set wire_max 250
set input_max [expr {$output_max + $wire_max}]
set input_min $output_min

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# Port delays count from a virtual copy of the clock that layout gives the insertion delay of
# this unit's tree, because the neighbours' registers sit on the same tree. Counted from the
# ideal edge, every input missed hold by that delay, about 100 ps.
create_clock -name core_clk_ports -period $clock_period

# Hold launches and captures on one edge, so the cycle-to-cycle jitter in the setup figure does
# not apply to it. The 20 ps left cover the skew between this part's tree and a neighbour's.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {core_clk core_clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {core_clk core_clk_ports}]

set inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]

# The reset of a unit comes from the top's synchronizer on the same clock, so it keeps its
# delays and its recovery and removal checks are timed like data.
set_input_delay -clock core_clk_ports -max $input_max $inputs
set_input_delay -clock core_clk_ports -min $input_min $inputs

# An output check with delay d requires arrival by period - uncertainty - d, and for hold no
# earlier than uncertainty - d.
set_output_delay -clock core_clk_ports -max [expr {$clock_period - $setup_uncertainty - $output_max}] \
  [all_outputs]
set_output_delay -clock core_clk_ports -min [expr {$hold_uncertainty - $output_min}] [all_outputs]

# Ports of the block itself face the rest of the chip, so they keep the budgets of the block's
# own constraints (30% of the period on each side) instead. A channel counts only where its
# valid is a port too, because sme_seq_update has a commit_rsp_o of its own inside sme_seq.
set block_inputs [get_ports -quiet {s_axi_*_i}]
set block_outputs [get_ports -quiet {s_axi_*_o irq_o}]
foreach channel {ob_req ib_req ob_res ib_res sa_req sa_res commit_req commit_rsp} {
  if {[llength [get_ports -quiet ${channel}_valid_*]] > 0} {
    set block_inputs [concat $block_inputs [get_ports -quiet ${channel}*_i]]
    set block_outputs [concat $block_outputs [get_ports -quiet ${channel}*_o]]
  }
}
set block_max [expr {0.30 * $clock_period}]
set block_min 50
if {[llength $block_inputs] > 0} {
  set_input_delay -clock core_clk_ports -max $block_max $block_inputs
  set_input_delay -clock core_clk_ports -min $block_min $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock core_clk_ports -max $block_max $block_outputs
  set_output_delay -clock core_clk_ports -min $block_min $block_outputs
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
