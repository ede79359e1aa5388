# One clock shared with the scalar core, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays count from a virtual clock that stands for the registers of the scalar core and the
# RAM interface. They hang on the same clock tree, so in layout this clock is given the latency of
# our own tree.
create_clock -name core_clk -period $clock_period

# PORT BUDGET
# The scalar core and the RAM launch and capture on the same clock, and 30% of the period is left
# to each side of every port.
set port_max [expr {0.3 * $clock_period}]

# Hold is set by the fastest far register and the skew between the two trees.
set input_min 50
set output_min -50

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $port_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $port_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# EXCEPTIONS
# The reset is asserted asynchronously and released by the integrator's synchronizer on this
# clock. Its tree is only built in layout, so only data pins are timed, and recovery and removal
# at the registers are not checked by these constraints.
set_false_path -from [get_ports rst_ni]
