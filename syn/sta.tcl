# OpenSTA on the synthesized netlist of wh_core, run inside the flow's environment
# (`make synth` calls the flow's `run` target). Loads the netlist with the flow's own
# load_design (both corners of CORNERS, the macros, syn/wh_core.sdc, whose constraints and
# exceptions are the only ones) and writes wh_sta.rpt in the reports directory: per corner
# and clock the setup and hold WNS/TNS, the CDC max-delay group, the port paths, the reset
# inputs, the ten worst paths with their start and end units, and the cells per unit.
# Units are the instances under wh_core (first level of the instance name).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set rpt_file $::env(REPORTS_DIR)/wh_sta.rpt
set rpt [open $rpt_file w]
set wh_corners $::env(CORNERS)
set path_limit 200000

# The unit of an instance or pin: the first level of its name, whether that level was kept
# as a module ("u_exec/...") or flattened into wh_core by synthesis ("u_exec.x..."); the
# units' instance names all begin with u_. Anything else belongs to wh_core itself.
proc unit_of {name} {
  if {[regexp {^(u_[A-Za-z0-9_]+)[/.]} $name -> unit]} {
    return $unit
  }
  return "wh_core"
}

# Flip-flops of the ASAP7 library (plain, scan and asynchronous-reset types).
proc is_flop {cell_name} {
  return [expr {[string match {DFF*} $cell_name] || [string match {SDF*} $cell_name] ||
    [string match {ASYNC_DFF*} $cell_name]}]
}

proc pin_name {obj} {
  return [get_full_name $obj]
}

# Path group of a path end: a path between the two clocks can only be timed by the SDC's
# max delay ("path delay" group; checked from OpenSTA's own grouping in the crossing
# section); any other path is in the group of its capturing clock.
proc group_of {pe} {
  set from [get_property $pe startpoint_clock]
  set to [get_property $pe endpoint_clock]
  if {$to eq {} || $to eq "NULL"} {
    return unclocked
  }
  if {$from ne {} && $from ne "NULL" && [get_name $from] ne [get_name $to]} {
    return path_delay
  }
  return [get_name $to]
}

proc fmt {value} {
  return [format "%.1f" $value]
}

# Worst slack, total negative slack and number of paths per group of the path ends (one per
# endpoint); group_cmd gives a path's group.
proc group_slacks {ends group_cmd} {
  set stats [dict create]
  foreach pe $ends {
    set group [{*}$group_cmd $pe]
    set slack [get_property $pe slack]
    if {![dict exists $stats $group]} {
      dict set stats $group [list $slack 0.0 0]
    }
    lassign [dict get $stats $group] wns tns cnt
    if {$slack < $wns} {
      set wns $slack
    }
    if {$slack < 0} {
      set tns [expr {$tns + $slack}]
    }
    dict set stats $group [list $wns $tns [incr cnt]]
  }
  return $stats
}

proc put_slacks {rpt prefix stats} {
  foreach group [lsort [dict keys $stats]] {
    lassign [dict get $stats $group] wns tns cnt
    puts $rpt [format "%s %-12s wns %10s ps  tns %14s ps  endpoints %d" $prefix $group \
      [fmt $wns] [fmt $tns] $cnt]
  }
}

# Per path group (a clock, or the CDC "path delay" group), from one path per endpoint.
proc slack_table {rpt corner delay} {
  set ends [find_timing_paths -path_delay $delay -scenes [get_scenes $corner] \
    -group_path_count $::path_limit -endpoint_path_count 1]
  put_slacks $rpt [format "%-6s %-5s" $corner $delay] [group_slacks $ends group_of]
}

proc clock_name {clk} {
  if {$clk eq {} || $clk eq "NULL"} {
    return unclocked
  }
  return [get_name $clk]
}

proc input_group {pe} {
  return [clock_name [get_property $pe startpoint_clock]]
}

proc output_group {pe} {
  return [clock_name [get_property $pe endpoint_clock]]
}

# Paths from the input ports, grouped by the clock of the port's input delay, and to the
# output ports, grouped by the clock of the output delay; one path per endpoint.
proc port_table {rpt corner delay} {
  set scene [get_scenes $corner]
  set ends [find_timing_paths -path_delay $delay -scenes $scene -from [all_inputs -no_clocks] \
    -group_path_count $::path_limit -endpoint_path_count 1]
  put_slacks $rpt [format "%-6s %-5s in " $corner $delay] [group_slacks $ends input_group]
  set ends [find_timing_paths -path_delay $delay -scenes $scene -to [all_outputs] \
    -group_path_count $::path_limit -endpoint_path_count 1]
  put_slacks $rpt [format "%-6s %-5s out" $corner $delay] [group_slacks $ends output_group]
}

puts $rpt "wh_core static timing, netlist [file tail $::env(RESULTS_DIR)]/1_2_yosys.v"
puts $rpt "corners: $wh_corners (setup and hold at each); times in ps"
puts $rpt "constraints: the SDC alone"

puts $rpt "\n== section: slack"
foreach corner $wh_corners {
  slack_table $rpt $corner max
  slack_table $rpt $corner min
}

puts $rpt "\n== section: port paths"
foreach corner $wh_corners {
  port_table $rpt $corner max
  port_table $rpt $corner min
}

# Reset inputs: the endpoints each one reaches, counted as the asynchronous pins of
# synchronizer registers (sync_q), which the SDC's exception cuts, and the others, which
# stay timed; the number of endpoints timed from the port at the slow corner, setup and
# hold; the synchronizers reached (instance names).
puts $rpt "\n== section: reset inputs"
set wh_sync_async [dict create]
foreach pin [all_registers -async_pins] {
  if {[string match {*sync_q*} [pin_name $pin]]} {
    dict set wh_sync_async [pin_name $pin] 1
  }
}
foreach name {rst_i sys_rst_i jtag_trst_ni} {
  set port [get_ports -quiet $name]
  if {[llength $port] == 0} {
    continue
  }
  set syncs {}
  set others 0
  foreach pin [get_fanout -from $port -endpoints_only -flat] {
    set pname [pin_name $pin]
    if {[dict exists $wh_sync_async $pname]} {
      lappend syncs [regsub {[./]sync_q.*$} $pname {}]
    } else {
      incr others
    }
  }
  set timed {}
  foreach delay {max min} {
    lappend timed [llength [find_timing_paths -path_delay $delay -scenes [get_scenes WC] \
      -from $port -group_path_count $path_limit -endpoint_path_count 1]]
  }
  set sync_names [join [lsort -unique $syncs] ","]
  if {$sync_names eq {}} {
    set sync_names none
  }
  set line [format "reset %-13s sync_pins %d  other_endpoints %d" $name [llength $syncs] $others]
  append line [format "  timed_setup %d  timed_hold %d  synchronizers %s" {*}$timed $sync_names]
  puts $rpt $line
}

proc path_line {corner n pe} {
  set start [pin_name [get_property $pe startpoint]]
  set end [pin_name [get_property $pe endpoint]]
  set levels [expr {[llength [get_property $pe points]] / 2}]
  return [format "%-6s %2d slack %9s ps  group %-10s %s -> %s  levels %d  start %s  end %s" \
    $corner $n [fmt [get_property $pe slack]] [group_of $pe] [unit_of $start] [unit_of $end] \
    $levels $start $end]
}

puts $rpt "\n== section: worst paths"
foreach corner $wh_corners {
  set paths [find_timing_paths -path_delay max -scenes [get_scenes $corner] \
    -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
  set n 0
  foreach pe [lrange $paths 0 9] {
    puts $rpt [path_line $corner [incr n] $pe]
  }
}

# The worst paths that start at a flop (or macro) rather than at an input port.
puts $rpt "\n== section: register paths"
foreach corner $wh_corners {
  set paths [find_timing_paths -path_delay max -scenes [get_scenes $corner] \
    -from [all_registers -clock_pins] -group_path_count 10 -endpoint_path_count 1 \
    -sort_by_slack]
  set n 0
  foreach pe [lrange $paths 0 9] {
    puts $rpt [path_line $corner [incr n] $pe]
  }
}

# At the slow corner, the worst path of each pair of start and end unit among the failing
# endpoints, for paths from the input ports and for paths from flops (or macros) apart: where
# the RTL has to change. Each line counts the failing endpoints of its pair.
proc unit_pairs {rpt from_regs} {
  set args [list -path_delay max -scenes [get_scenes WC] -group_path_count $::path_limit \
    -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
  if {$from_regs} {
    lappend args -from [all_registers -clock_pins]
  } else {
    lappend args -from [all_inputs -no_clocks]
  }
  set pairs [dict create]
  foreach pe [find_timing_paths {*}$args] {
    set key "[unit_of [pin_name [get_property $pe startpoint]]]\
      [unit_of [pin_name [get_property $pe endpoint]]]"
    if {![dict exists $pairs $key]} {
      dict set pairs $key [list $pe 1]
    } else {
      lassign [dict get $pairs $key] first count
      dict set pairs $key [list $first [incr count]]
    }
  }
  set n 0
  foreach key [dict keys $pairs] {
    lassign [dict get $pairs $key] pe count
    puts $rpt "[path_line WC [incr n] $pe]  failing $count"
  }
}

puts $rpt "\n== section: unit pairs"
unit_pairs $rpt 0
unit_pairs $rpt 1

# Clock crossings, for each ordered pair of clocks: every path between them, one per
# endpoint, classed by where it goes: into a synchronizer (an endpoint register named
# sync_q), out of an asynchronous FIFO's storage (a startpoint register named data_q in an
# instance named *fifo), or neither, which is an unsynchronized crossing and listed by name.
# The classed paths must be timed in the "path delay" group, against the SDC's max delay.
proc crossing_class {pe} {
  set end [pin_name [get_property $pe endpoint]]
  set start [pin_name [get_property $pe startpoint]]
  if {[string match {*sync_q*} $end]} {
    return sync
  }
  if {[string match {*fifo*data_q*} $start]} {
    return fifo
  }
  return other
}

puts $rpt "\n== section: clock crossings"
set wh_clocks {}
foreach clk {core_clk sys_clk jtag_tck} {
  if {[llength [get_clocks -quiet $clk]] > 0} {
    lappend wh_clocks $clk
  }
}
set wh_unsync {}
foreach from $wh_clocks {
  foreach to $wh_clocks {
    if {$from eq $to} {
      continue
    }
    foreach corner $wh_corners {
      # OpenSTA's own path group of each endpoint (report_checks names the max-delay group
      # "path delay"); with_output_to_variable runs its body in its own scope.
      set cmd [list report_checks -path_delay max -scenes [get_scenes $corner] \
        -from [get_clocks $from] -to [get_clocks $to] -group_path_count $path_limit \
        -endpoint_path_count 1 -format end]
      with_output_to_variable text $cmd
      set end_group [dict create]
      set group {}
      foreach line [split $text "\n"] {
        if {[regexp {^max_delay/setup group (.+)$} $line -> group]} {
          set group [string map {" " _} [string trim $group]]
        } elseif {[regexp {^(\S+) \(.*\)\s+-?[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+ \((MET|VIOLATED)\)} \
            $line -> pin]} {
          dict set end_group $pin $group
        }
      }
      set paths [find_timing_paths -path_delay max -scenes [get_scenes $corner] \
        -from [get_clocks $from] -to [get_clocks $to] -group_path_count $path_limit \
        -endpoint_path_count 1]
      set count [dict create sync 0 fifo 0 other 0]
      set groups {}
      set worst {}
      set wpin {}
      foreach pe $paths {
        set class [crossing_class $pe]
        set end [pin_name [get_property $pe endpoint]]
        dict incr count $class
        if {$class eq "other"} {
          lappend wh_unsync [list $corner $from $to [pin_name [get_property $pe startpoint]] \
            $end]
        } elseif {[dict exists $end_group $end]} {
          lappend groups [dict get $end_group $end]
        } else {
          lappend groups none
        }
        set slack [get_property $pe slack]
        if {$worst eq {} || $slack < $worst} {
          set worst $slack
          set wpin $end
        }
      }
      set line [format "%-6s %s -> %s  timed %d  sync %d  fifo %d  other %d" $corner $from $to \
        [llength $paths] [dict get $count sync] [dict get $count fifo] [dict get $count other]]
      if {[llength $paths] > 0} {
        if {[llength $groups] == 0} {
          set groups {none}
        }
        append line [format "  groups %s  worst %s ps  endpoint %s" \
          [join [lsort -unique $groups] ","] [fmt $worst] $wpin]
      }
      puts $rpt $line
    }
  }
}
foreach u [lrange $wh_unsync 0 49] {
  lassign $u corner from to start end
  puts $rpt [format "%-6s unsynchronized %s -> %s  start %s  end %s" $corner $from $to $start \
    $end]
}

# AXI outputs: every path to an axi_* port must start at a register of the system clock
# (the integration document: every AXI output leaves from a register in the sys_clk_i
# domain). A port with no path is driven by a constant.
puts $rpt "\n== section: axi outputs"
foreach port [all_outputs] {
  set name [get_name $port]
  if {![string match {axi_*} $name]} {
    continue
  }
  set paths [find_timing_paths -path_delay max -scenes [get_scenes WC] -to $port \
    -group_path_count $path_limit -endpoint_path_count $path_limit -unique_paths_to_endpoint]
  set bad 0
  set levels 0
  foreach pe $paths {
    set clk [get_property $pe startpoint_clock]
    set start [get_property $pe startpoint]
    set from_reg 0
    if {![get_property $start is_port]} {
      set cell [get_cells -of_objects $start]
      set from_reg [is_flop [get_name [get_property $cell liberty_cell]]]
    }
    if {$clk eq {} || $clk eq "NULL" || [get_name $clk] ne "sys_clk" || !$from_reg} {
      incr bad
    }
    set n [expr {[llength [get_property $pe points]] / 2}]
    if {$n > $levels} {
      set levels $n
    }
  }
  puts $rpt [format "port %-18s paths %d  not_from_sys_reg %d  levels %d" $name \
    [llength $paths] $bad $levels]
}

# Cells, area, flops and macros per unit; arrays of note by their instance path.
puts $rpt "\n== section: units"
set area [dict create]
set cells [dict create]
set flops [dict create]
set macros [dict create]
set macro_list [dict create]
set sub_area [dict create]
foreach inst [get_cells -hierarchical *] {
  set name [get_full_name $inst]
  set lib_cell [get_property $inst liberty_cell]
  set cell_name [get_name $lib_cell]
  set cell_area [get_property $lib_cell area]
  set unit [unit_of $name]
  dict incr cells $unit
  if {![dict exists $area $unit]} {
    dict set area $unit 0.0
    dict set flops $unit 0
    dict set macros $unit 0
  }
  dict set area $unit [expr {[dict get $area $unit] + $cell_area}]
  if {[string match {fake*} $cell_name]} {
    dict incr macros $unit
    dict lappend macro_list $unit "$cell_name:$name"
  } elseif {[is_flop $cell_name]} {
    dict incr flops $unit
  }
  set parts [split $name "/"]
  if {[llength $parts] > 2} {
    set sub [join [lrange $parts 0 1] "/"]
    if {![dict exists $sub_area $sub]} {
      dict set sub_area $sub [list 0.0 0 0]
    }
    lassign [dict get $sub_area $sub] a c f
    set a [expr {$a + $cell_area}]
    incr c
    if {[is_flop $cell_name]} {
      incr f
    }
    dict set sub_area $sub [list $a $c $f]
  }
}
set total_area 0.0
set total_cells 0
set total_flops 0
set total_macros 0
foreach unit [lsort [dict keys $area]] {
  puts $rpt [format "unit %-14s area %12.1f um2  cells %8d  flops %7d  macros %3d" $unit \
    [dict get $area $unit] [dict get $cells $unit] [dict get $flops $unit] \
    [dict get $macros $unit]]
  set total_area [expr {$total_area + [dict get $area $unit]}]
  incr total_cells [dict get $cells $unit]
  incr total_flops [dict get $flops $unit]
  incr total_macros [dict get $macros $unit]
}
puts $rpt [format "total %-13s area %12.1f um2  cells %8d  flops %7d  macros %3d" wh_core \
  $total_area $total_cells $total_flops $total_macros]

puts $rpt "\n== section: macros"
foreach unit [lsort [dict keys $macro_list]] {
  foreach m [lsort [dict get $macro_list $unit]] {
    puts $rpt "macro $unit $m"
  }
}
puts $rpt "macros total $total_macros"

puts $rpt "\n== section: blocks"
foreach sub [lsort [dict keys $sub_area]] {
  lassign [dict get $sub_area $sub] a c f
  if {$a >= 500.0} {
    puts $rpt [format "block %-40s area %11.1f um2  cells %8d  flops %7d" $sub $a $c $f]
  }
}

puts $rpt "\n== end"
close $rpt
puts "wrote $rpt_file"
