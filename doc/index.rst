============
Whistler-CPU
============

.. toctree::
   :maxdepth: 2

   architecture
   macro-op
   units/fetch
   units/icache
   units/decode
   units/rename
   units/sched
   units/exec
   units/lsu
   units/dcache
   units/mmu
   units/biu
   units/rob
   units/perf
   units/trace
   units/common
   debug
   registers
   integration
   ports
   synthesis
   pipeview
   testplan
   known-issues
