# Timing constraints of wh_core on ASAP7 (times in picoseconds), read by OpenSTA in the
# OpenROAD flow. Core clock 400 MHz (clk_i), AXI system clock 250 MHz (sys_clk_i), JTAG
# clock 50 MHz (jtag_tck_i; the debug transport module, used when DmiPort = 0).
current_design wh_core

# The flow takes the synthesis (ABC) target period from clk_period: the core clock.
set clk_period  2500
set sys_period  4000
# JTAG: 50 MHz is above what a debug probe drives on a camera SoC board (OpenOCD's
# remote_bitbang and common probes run at 1 to 30 MHz).
set tck_period  20000
# External delay on every port: a fifth of its clock's period, for the flop and wiring of
# the neighbouring block.
set io_fraction 0.2

create_clock -name core_clk -period $clk_period [get_ports clk_i]
create_clock -name sys_clk  -period $sys_period [get_ports sys_clk_i]
create_clock -name jtag_tck -period $tck_period [get_ports jtag_tck_i]

# ---------------------------------------------------------------------------------------
# Clock-domain crossings. The clocks are asynchronous. Every crossing goes through the common
# cells: a level or a Gray-coded pointer into a synchronizer (wh_sync, wh_rst_sync: the
# registers named sync_q), or the storage of an asynchronous FIFO (wh_async_fifo: the
# registers named data_q of an instance named *fifo), written in one domain and read in the
# other. Only those paths get the max-delay bound below; any other path between the clocks
# keeps the clocks' own setup relation, and syn/sta.tcl reports it as an unsynchronized
# crossing, which syn/check_reports.py fails. The clocks are not declared as exclusive
# groups: OpenSTA would then cut these paths and ignore the max-delay bounds.
# ---------------------------------------------------------------------------------------
# Reason: a Gray pointer must reach its synchronizer within one period of the faster clock,
# so that its bits arrive skewed by less than one pointer step; the storage word is read
# only after the pointer that covers it has crossed two synchronizer stages, so the same
# bound keeps it stable before use. The bound is a delay from the launching flop, whatever
# the phase between the clocks, hence clock latency is not counted against it.
set cdc_max_delay $clk_period
set wh_sync_regs {}
set wh_fifo_regs {}
foreach reg [all_registers -edge_triggered] {
  set name [get_full_name $reg]
  if {[string match {*sync_q*} $name]} {
    lappend wh_sync_regs $reg
  } elseif {[string match {*fifo*data_q*} $name]} {
    lappend wh_fifo_regs $reg
  }
}
foreach {from to} {core_clk sys_clk sys_clk core_clk core_clk jtag_tck jtag_tck core_clk} {
  if {[llength $wh_sync_regs] > 0} {
    set_max_delay $cdc_max_delay -ignore_clock_latency \
      -from [get_clocks $from] -to $wh_sync_regs
  }
  if {[llength $wh_fifo_regs] > 0} {
    set_max_delay $cdc_max_delay -ignore_clock_latency \
      -from $wh_fifo_regs -to [get_clocks $to]
  }
  # Reason: there is no fixed phase between the clocks, so a hold check between them has no
  # meaning; the synchronizer and the pointer protocol make the crossing safe.
  set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
}

# ---------------------------------------------------------------------------------------
# Port delays. The AXI ports (axi_*), sys_rst_i and time_i (the platform time, in the system
# clock domain by the integration document, "Interrupts, time and debug") belong to the
# system clock domain, the JTAG ports (jtag_*) to the JTAG clock; every other port, resets
# and static configuration included, to the core clock domain. TDO is launched on the
# falling edge of TCK (the debug transport module's output register), so the probe samples
# it half a period later on the rising edge; its output delay is taken against the rising
# edge of the full period.
# ---------------------------------------------------------------------------------------
set sys_in   {}
set core_in  {}
set jtag_in  {}
set sys_out  {}
set core_out {}
set jtag_out {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {[string match {axi_*} $name] || $name eq {sys_rst_i} || [string match {time_i*} $name]} {
    lappend sys_in $port
  } elseif {[string match {jtag_*} $name]} {
    lappend jtag_in $port
  } else {
    lappend core_in $port
  }
}
foreach port [all_outputs] {
  set name [get_name $port]
  if {[string match {axi_*} $name]} {
    lappend sys_out $port
  } elseif {[string match {jtag_*} $name]} {
    lappend jtag_out $port
  } else {
    lappend core_out $port
  }
}

set_input_delay  [expr {$sys_period * $io_fraction}] -clock sys_clk  $sys_in
set_output_delay [expr {$sys_period * $io_fraction}] -clock sys_clk  $sys_out
set_input_delay  [expr {$clk_period * $io_fraction}] -clock core_clk $core_in
set_output_delay [expr {$clk_period * $io_fraction}] -clock core_clk $core_out
set_input_delay  [expr {$tck_period * $io_fraction}] -clock jtag_tck $jtag_in
set_output_delay [expr {$tck_period * $io_fraction}] -clock jtag_tck $jtag_out
