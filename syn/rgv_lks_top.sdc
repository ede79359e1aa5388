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

proc port_delays {inputs outputs max min_in min_out} {
  set_input_delay -max $max -clock core_clk $inputs
  set_input_delay -min $min_in -clock core_clk $inputs
  set_output_delay -max $max -clock core_clk $outputs
  set_output_delay -min $min_out -clock core_clk $outputs
}

# cores
port_delays [get_ports {main_*_i shadow_*_i}] [get_ports {main_*_o shadow_*_o main_rst_no shadow_rst_no}] \
  $port_max $input_min $output_min

# AXI4 manager
set axi_inputs [get_ports {m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid m_axi_arready
  m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid}]
set axi_outputs [get_ports {m_axi_aw* m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_wvalid m_axi_bready m_axi_ar*
  m_axi_rready}]
port_delays $axi_inputs [delete_from_list $axi_outputs [get_ports {m_axi_awready m_axi_arready}]] \
  $port_max $input_min $output_min

# APB4 subordinate
port_delays [get_ports {s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr s_apb_pwdata s_apb_pstrb s_apb_pprot}] \
  [get_ports {s_apb_pready s_apb_prdata s_apb_pslverr}] $port_max $input_min $output_min

# interrupt lines, boot address and the block's own event outputs
port_delays [get_ports {irq_*_i boot_addr_i}] [get_ports {irq_o fatal_o}] $port_max $input_min $output_min

# RESET
# The integrator releases rst_ni from a synchronizer flop on this clock, so it arrives as that
# flop's output: clock to output and a short wire. Recovery and removal at our registers are then
# timed against this edge.
set reset_sync_max 200
set reset_sync_min 40
set_input_delay -max $reset_sync_max -clock clk [get_ports rst_ni]
set_input_delay -min $reset_sync_min -clock clk [get_ports rst_ni]
