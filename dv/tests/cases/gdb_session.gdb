# GDB session of the GDB checks (gdb.<config>), after "target extended-remote | openocd ..."
# with openocd_whistler.cfg: reset and halt, load openocd_target.elf (through System Bus
# Access), a hardware breakpoint
# at wh_oc_bp, run to it from the entry, registers and memory read there, a register
# written, a single instruction step, run to the breakpoint again, then detach. Each step
# prints a line starting with WH- that the test looks for.
set pagination off
set confirm off
monitor reset halt
# The image goes to memory through System Bus Access (a few DMI writes a word, against some
# thirty through the program buffer): the hart has just left reset, so no cache holds a line
# of it. Every later access goes through the program buffer, coherent with the data cache.
monitor riscv set_mem_access sysbus progbuf
load
monitor riscv set_mem_access progbuf sysbus
echo WH-LOADED\n
printf "WH-ENTRY %#x\n", $pc
hbreak wh_oc_bp
continue
printf "WH-BP1 %#x s2=%d\n", $pc, $s2
set var $t2 = 0x55aa
printf "WH-T2 %#x\n", $t2
stepi
printf "WH-STEPI %#x\n", $pc
printf "WH-MEM %d\n", *(long long *)((char *)&wh_oc_buf + 8)
continue
printf "WH-BP2 %#x s2=%d\n", $pc, $s2
delete
detach
echo WH-DETACHED\n
