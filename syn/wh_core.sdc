# Timing constraints of wh_core (ASAP7; times in picoseconds).
# Core clock 400 MHz, AXI system clock 250 MHz. The two clocks are asynchronous: every crossing
# goes through the BIU's asynchronous FIFOs (Gray-coded pointers through two-flop
# synchronizers), so the clock groups are exclusive; the FIFO data paths are bounded by the
# max-delay below rather than left unconstrained.
current_design wh_core

set core_period 2500
set sys_period  4000
set io_pct      0.2

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name sys_clk  -period $sys_period  [get_ports sys_clk_i]
set_clock_groups -asynchronous -group {core_clk} -group {sys_clk}

# Gray-coded pointer and FIFO-storage paths between the domains: at most one core period.
set_max_delay -datapath_only $core_period \
  -from [get_clocks core_clk] -to [get_clocks sys_clk]
set_max_delay -datapath_only $core_period \
  -from [get_clocks sys_clk] -to [get_clocks core_clk]

# AXI ports are in the system clock domain; everything else in the core clock domain.
set axi_in  [get_ports {axi_*_i}]
set axi_out [get_ports {axi_*_o}]
set core_in [remove_from_collection [all_inputs] \
  [add_to_collection [get_ports {clk_i sys_clk_i}] $axi_in]]
set core_out [remove_from_collection [all_outputs] $axi_out]

set_input_delay  [expr $sys_period * $io_pct]  -clock sys_clk  $axi_in
set_output_delay [expr $sys_period * $io_pct]  -clock sys_clk  $axi_out
set_input_delay  [expr $core_period * $io_pct] -clock core_clk $core_in
set_output_delay [expr $core_period * $io_pct] -clock core_clk $core_out
