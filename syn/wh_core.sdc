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
# bound keeps it stable before use. A level into a synchronizer (a FIFO half's reset, the
# debug transport's reset levels, among them the asynchronous set of a wh_rst_sync driven by
# another clock's register) takes the same bound, so that its delay stays within the cycle
# the crossing's stated latency allows. The bound is a delay from the launching flop,
# whatever the phase between the clocks, hence clock latency is not counted against it.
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
# Setup budget (-max): a fifth of the port's clock period outside the core, for the flop and
# wiring of the neighbouring block.
# Hold budget (-min): an input may change at the launching edge itself (0: the neighbour's
# clock-to-output and wiring counted as no delay); an output must stay stable for the
# receiving flop's hold time after the capturing edge (minus that hold time: no wiring delay
# counted). Hold time: 70 ps, the largest hold constraint of the platform's
# rising-edge flops (DFFHQN*, DFFHQx4) over the library's slew range at either corner
# (69.2 ps, DFFHQNx1 at the slow corner; 33.8 ps at the fast one).
# Drive and load: every input is driven by the platform's BUFx2 and every output drives
# 3.898 fF, the flow's values for the platform (ABC_DRIVER_CELL, ABC_LOAD_IN_FF: about six
# flop inputs).
# ---------------------------------------------------------------------------------------
set io_fraction  0.2
set in_min_delay 0
set ext_hold     70
set port_driver  BUFx2_ASAP7_75t_R
set port_load    3.898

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

foreach {clk period in out} [list sys_clk $sys_period $sys_in $sys_out \
    core_clk $clk_period $core_in $core_out jtag_tck $tck_period $jtag_in $jtag_out] {
  set_input_delay  -max [expr {$period * $io_fraction}] -clock $clk $in
  set_input_delay  -min $in_min_delay -clock $clk $in
  set_output_delay -max [expr {$period * $io_fraction}] -clock $clk $out
  set_output_delay -min [expr {-$ext_hold}] -clock $clk $out
}
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ---------------------------------------------------------------------------------------
# Asynchronous reset inputs. rst_i, sys_rst_i and jtag_trst_ni reach the asynchronous set of
# reset synchronizers (wh_rst_sync: the registers named sync_q): rst_i that of u_rst_sync
# (core clock), sys_rst_i that of u_sys_rst_sync (system clock), jtag_trst_ni (inverted)
# those of the debug transport's i_trst_tck (JTAG clock) and i_trst_clk (core clock).
# Besides, jtag_trst_ni is the asynchronous clear of the TAP's TDO register (two falling-edge
# TCK flops); those paths are not synchronizer pins and stay timed (recovery and removal).
# Reason: the assertion is asynchronous (it sets the synchronizer at any phase of its clock,
# or with the clock stopped), and the synchronizer retimes the release: a first stage that
# misses its recovery time settles within a cycle while the last stage, whose input is still
# one, holds the domain's reset, which therefore falls on a clock edge. Recovery and removal
# from these ports are not needed, so only the paths from the ports to those asynchronous
# pins are cut; any other path from the ports stays timed. The other asynchronous-set pins
# (the debug transport's i_hardreset_clk, set from a JTAG-clock register) are a clock
# crossing into a synchronizer, bounded above.
# ---------------------------------------------------------------------------------------
set wh_rst_ports {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact {rst_i sys_rst_i jtag_trst_ni} [get_name $port]] >= 0} {
    lappend wh_rst_ports $port
  }
}
set wh_rst_sync_pins {}
foreach pin [all_registers -async_pins] {
  if {[string match {*sync_q*} [get_full_name $pin]]} {
    lappend wh_rst_sync_pins $pin
  }
}
set_false_path -from $wh_rst_ports -to $wh_rst_sync_pins
