create_clock -name clk -period 2500 [get_ports clk]

# port clock of an entry laid out alone: a virtual clock whose source latency stands for the
# clock arrival at the register beyond each port in the assembled chip, because timing the ports
# from the ideal edge asks a deep clock tree for input hold padding that overruns the cycle. the
# latency is set with -source, which the router keeps once the clock tree is built
proc port_latency {name} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return 0
}
set latency_min [port_latency PNR_LATENCY_MIN]
set latency_max [port_latency PNR_LATENCY_MAX]
if {$latency_min == 0 && $latency_max == 0} {
  set port_clock clk
} else {
  create_clock -name clk_ports -period 2500
  set_clock_latency -source -min $latency_min [get_clocks clk_ports]
  set_clock_latency -source -max $latency_max [get_clocks clk_ports]
  set port_clock clk_ports
}

# Clock uncertainty until the clock tree is built, on the port clock too: 25 ps of jitter and
# 50 ps for the skew that the tree will add, and the skew alone for hold. clock_tree.tcl, run
# just before the tree is built, lowers both for the tree's stage and every later one, whose
# timing carries the tree's own skew.
set_clock_uncertainty -setup 75 [all_clocks]
set_clock_uncertainty -hold 50 [all_clocks]

# every port but the clock, fast and slow arrival
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock $port_clock -max 500 $inputs
set_input_delay -clock $port_clock -min 50 $inputs
set_output_delay -clock $port_clock -max 500 [all_outputs]
set_output_delay -clock $port_clock -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
set_max_transition 320 [current_design]
