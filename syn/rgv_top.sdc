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

# RESET
# The release of rst_ni comes from the last flop of the integrator's reset synchronizer. That flop
# hangs on the same tree as our registers, so the port counts from core_clk like the data ports.
# The delay is its clock to output (DFFASRHQNx1, CLK to QN rising) and the transition its output
# edge: 132 ps and 101 ps at WC with a 40 ps clock edge and 5.76 fF, 42 ps and 18 ps at BC with a
# 10 ps edge and 1.44 fF. One pair of bounds serves both corners, which is pessimistic for recovery
# at BC and for removal at WC.
set reset_max 132
set reset_min 42
set_input_delay -max $reset_max -clock core_clk [get_ports rst_ni]
set_input_delay -min $reset_min -clock core_clk [get_ports rst_ni]
set_input_transition -max 101 [get_ports rst_ni]
set_input_transition -min 18 [get_ports rst_ni]

# EXCEPTIONS
# Synthesis and the layout up to the clock tree time data pins only, because until the layout's
# repair the reset is one net with about ten thousand loads. The layout lifts this exception once
# the reset tree and the clock tree are built, and recovery and removal are checked from then on.
set_false_path -from [get_ports rst_ni]
