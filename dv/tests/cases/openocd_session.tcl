# OpenOCD session of the OpenOCD tests (run after openocd_whistler.cfg, with WH_STEP, WH_BP,
# WH_BUF of openocd_target.S set on the command line): examine (init), halt, register reads
# and writes, memory writes and reads (32 and 64 bits), a single step, a hardware breakpoint,
# resume, reset halt. Register values are read from the hart (reg ... force). Each step echoes a line starting with WH- that the test looks for in
# OpenOCD's output, next to OpenOCD's own lines.
init
poll
echo "WH-EXAMINED [whistler.cpu curstate] [whistler.cpu was_examined]"
halt
wait_halt 60000
echo "WH-HALT [whistler.cpu curstate]"
echo "WH-PC [reg pc]"
reg a0 0x1122334455667788
# "force" reads the register from the hart (an abstract command), not OpenOCD's cache, which
# holds the written value whether or not the write reached the hart.
echo "WH-REG [reg a0 force]"
echo "WH-REG [reg s1]"
mww $WH_BUF 0xcafef00d
echo "WH-MDW [mdw $WH_BUF]"
mwd [expr {$WH_BUF + 8}] 0x0123456789abcdef
echo "WH-MDD [mdd [expr {$WH_BUF + 8}]]"
reg pc $WH_STEP
step
echo "WH-STEP [reg pc]"
bp $WH_BP 4 hw
resume
wait_halt 120000
echo "WH-BP [reg pc]"
rbp $WH_BP
resume
echo "WH-RESUME [whistler.cpu curstate]"
reset halt
echo "WH-RESET [whistler.cpu curstate] [reg pc]"
resume
shutdown
