# Yosys elaboration check of one configuration (file list in $FLIST).
# Fails on: an unintended latch (the clock-gate model wh_clk_gate holds the only intended
# one), a combinational loop, an undriven or a multiply driven net, and a clock-domain
# crossing or ndmreset_o driven through logic (below).
yosys read_slang -f $::env(FLIST) --top wh_core
yosys hierarchy -check -top wh_core
yosys proc
yosys select -assert-none */t:\$dlatch */t:\$adlatch */t:\$dlatchsr %u %u wh_clk_gate/* %d
yosys flatten
yosys opt_clean
yosys check -assert
# Clock-domain crossings (common cells, wh_sync): the input of every synchronizer (wh_sync d_i,
# wh_rst_sync rst_async_i, wh_fifo_rst rst_a_i and rst_b_i: port names of these cells only)
# and the ndmreset_o port are driven directly by a flop of the source domain or by a primary
# input. Logic between the flops and the crossing can pulse between the source's edges, and
# the other domain can sample the pulse. The cone of each input stops at flops; any other cell
# in it fails, except for the inputs listed in cdc_except.
set cdc_except {
  u_dbg.gen_jtag_dtm.i_dtm.i_trst_tck.rst_async_i
  {the JTAG TRST pin jtag_trst_ni through one inverter (active low at the pin)}
  u_dbg.gen_jtag_dtm.i_dtm.i_trst_clk.rst_async_i
  {the JTAG TRST pin jtag_trst_ni through one inverter (active low at the pin)}
}
set cdc_flops {$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre}
set cdc_stop "-${cdc_flops}\[D,EN,CLK,ARST,SRST,AD,ALOAD,SET,CLR\]"
proc cdc_select {args} {
  set fd [file tempfile path]
  close $fd
  yosys select -write $path {*}$args
  set fd [open $path]
  set objs [split [string trim [read $fd]] "\n"]
  close $fd
  file delete $path
  return [lmap obj $objs {lindex [split $obj /] 1}]
}
set cdc_inputs [cdc_select w:*.d_i w:*.rst_async_i w:*.rst_a_i w:*.rst_b_i w:ndmreset_o]
if {[llength $cdc_inputs] == 0} {
  error "CDC: no synchronizer input found (the common cells' port names changed?)"
}
set cdc_bad {}
foreach input $cdc_inputs {
  set pat [string map {[ \\[ ] \\]} $input]
  set logic [cdc_select w:$pat %ci*:$cdc_stop w:* %d t:\$*dff* %d]
  if {[llength $logic] == 0} continue
  if {[dict exists $cdc_except $input]} {
    puts "CDC exception: $input: [dict get $cdc_except $input]"
    continue
  }
  set srcs [cdc_select w:$pat %ci*:$cdc_stop t:\$*dff* %i]
  lappend cdc_bad "CDC: $input is driven through [llength $logic] logic cells from [join $srcs ", "]"
}
puts "CDC: [llength $cdc_inputs] synchronizer inputs and ports checked"
if {[llength $cdc_bad] > 0} {
  error [join $cdc_bad "\n"]
}
