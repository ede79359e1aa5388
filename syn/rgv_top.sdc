# One clock shared with the scalar core, 400 MHz
create_clock -name clk -period 2500 [get_ports clk_i]

# The scalar core and the RAM launch and capture on the same clock; 30% of
# the period is left to each side of every port.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max 750 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 750 -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# The reset tree is built in layout, so before placement only data pins are timed.
set_false_path -from [get_ports rst_ni]
