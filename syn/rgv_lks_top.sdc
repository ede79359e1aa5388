# One clock shared with both cores, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays count from a virtual clock that stands for the registers of the cores, the memory
# system and the register bus. They hang on the same clock tree, so in layout this clock is given
# the latency of our own tree.
create_clock -name core_clk -period $clock_period

# PORT BUDGET
# The cores, the AXI subordinate and the APB requester launch and capture on the same clock, and
# 30% of the period is left to each side of every port.
set port_max [expr {0.3 * $clock_period}]

# Hold is set by the fastest far register and the skew between the two trees.
set input_min 50
set output_min -50

proc port_delays {ports max min_in min_out} {
  set inputs [get_ports -quiet -filter "direction == in" $ports]
  set outputs [get_ports -quiet -filter "direction == out" $ports]
  if {[llength $inputs] > 0} {
    set_input_delay -max $max -clock core_clk $inputs
    set_input_delay -min $min_in -clock core_clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $max -clock core_clk $outputs
    set_output_delay -min $min_out -clock core_clk $outputs
  }
}

# cores
port_delays [get_ports {main_* shadow_*}] $port_max $input_min $output_min

# AXI4 manager
port_delays [get_ports {m_axi_*}] $port_max $input_min $output_min

# APB4 subordinate
port_delays [get_ports {s_apb_*}] $port_max $input_min $output_min

# interrupt lines, boot address and the block's own event outputs
port_delays [get_ports {irq_* boot_addr_i fatal_o}] $port_max $input_min $output_min

# RESET
# The integrator releases rst_ni from a synchronizer flop on this clock, so it arrives as that
# flop's output: clock to output and a short wire. Recovery and removal at our registers are then
# timed against this edge.
set reset_sync_max 200
set reset_sync_min 40
set_input_delay -max $reset_sync_max -clock clk [get_ports rst_ni]
set_input_delay -min $reset_sync_min -clock clk [get_ports rst_ni]
