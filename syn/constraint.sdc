set clock_period 1739
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# Boundary budgets assume a register on the far side of every port. The minimum
# input delay is a fast-corner clock-to-output, the minimum output delay the
# negated hold time of the capturing register.
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min -10

set data_inputs [delete_from_list [all_inputs] $clock_port]

# The far-side registers hang on the same clock tree, so once the clock is propagated
# the port delays count from the clock at one of the block's own registers. Timed from
# the ideal edge instead, every input-to-register path of a unit misses hold by the
# tree's insertion delay (about 120 ps) and the hold buffers run out.
set reference_args {}
set reference_register [lindex [all_registers -edge_triggered] 0]
if { $reference_register != "" } {
  set reference_pin [lindex [get_pins -of_objects $reference_register -filter "is_clock"] 0]
  set reference_args [list -reference_pin $reference_pin]
}

set_input_delay -clock clk -max $input_delay_max {*}$reference_args $data_inputs
set_input_delay -clock clk -min $input_delay_min {*}$reference_args $data_inputs
set_output_delay -clock clk -max $output_delay_max {*}$reference_args [all_outputs]
set_output_delay -clock clk -min $output_delay_min {*}$reference_args [all_outputs]

# At the top, rst_n only reaches the asynchronous clear of the reset synchronizer,
# whose release is retimed inside, so no timing relation to clk exists on that port.
# A unit's rst_n comes from that synchronizer's register and keeps its input delay,
# so its release is timed by the recovery and removal checks.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0 && $::env(DESIGN_NAME) == "pmap_top"} {
  set_false_path -from $reset_port
}
