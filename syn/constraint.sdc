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

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# rst_n only reaches the asynchronous clear of the reset synchronizer, whose
# release is retimed inside, so no timing relation to clk exists on this port.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
