# One clock shared with the scalar core, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays are given against a virtual clock that stands for the registers of the neighbouring
# units. Every unit hangs on the same tree, so this clock is given the latency of the block's own
# tree during layout.
create_clock -name unit_clk -period $clock_period

# PORT BUDGET
# A unit port is driven or captured by another unit's registers and the wiring between the two
# units in the same cycle. Each side of a port is given 30% of the period for the far unit's
# logic and that wiring. A registered path is then left 70% of the period inside the block, and
# a path from port to port 40%. The same share is used at the top level, so block and top figures
# compare.
set port_max [expr {0.3 * $clock_period}]

# Hold is set by the fastest far flop (34 ps clock to output at the fast corner, under 10 ps of
# hold) and 15 ps of skew between the clock pins of two units.
set input_min 20
set output_min -25

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $port_max -clock unit_clk $data_inputs
set_input_delay -min $input_min -clock unit_clk $data_inputs
set_output_delay -max $port_max -clock unit_clk [all_outputs]
set_output_delay -min $output_min -clock unit_clk [all_outputs]

# EXCEPTIONS
# The reset net is unbuffered until the router builds its tree, and the integrator releases it
# synchronously at the top, where its recovery and removal are timed. A block only times its data
# pins.
set_false_path -from [get_ports rst_ni]
