============
Known issues
============

Each line is a missed target, a feature not built yet, or a weakness found by a test, a review
or reasoning. Failing checks that ``make test`` runs but does not count as failures are listed
in ``dv/known_failures.txt``: the planted faults of ``dv/mutants/mutants.tsv`` that their tests
do not catch (listed there with their reasons).

* The OpenSBI boot checks (``opensbi.<config>``) are not in ``make test``: the boot takes about
  6.6 million instructions. They were last run on a tree without the commit-path cut and the
  interrupt change: ``make opensbi.vision-host`` passed, 6,607,021 instructions checked by the
  model in 2,861,568 cycles (IPC 2.31, 12,793 cycles a second), Spike's log matched (6,606,670
  instructions, 26 divergences of the 2 listed causes); ``make opensbi.bringup-min`` passed
  (6,606,742 instructions checked in 6,278,472 cycles, Spike matched with 26 listed
  divergences). They run on a 20-cycle memory. Their Spike comparison accepts, and lists, the
  divergences where OpenSBI branches on a value that legally differs from Spike's (writable hpm
  counters and event selectors, medeleg and mideleg masks, mseccfg and the trigger registers
  that Spike has and the core does not); after a divergence the heap addresses can differ, and
  stores through such pointers are compared by count only.
* Timing at 400 MHz is not closed at vision-host, after two attempts at the clock: ``make synth
  CONFIG=vision-host`` of commit aaba297: -767.0 ps (TNS -375,955.4 ps), its worst paths from the
  aligner's fetch-buffer read pointer (``u_fetch.u_align/ibuf_rd_q``) through the four-slot
  decode into decode's group-split counter and output register (66 to 76 levels): decode's D1
  stage at four slots does not fit the cycle; sys_clk, the JTAG clock and the crossings' max
  delay met. vision-host has not been synthesized since. bringup-min meets setup before
  placement (``make synth CONFIG=bringup-min``, commit c8e3974: +38.2 ps at the slow corner).
  ``make pnr`` does not exist.
* Hold at the fast corner is not met before placement at bringup-min (``make synth
  CONFIG=bringup-min``, commit c8e3974): the output ports of the core and system clocks (988
  timed) by up to 23.1 ps against the 70 ps output hold budget (core outputs TNS -16,151.5 ps,
  AXI outputs -22.8 ps, TNS -6,052.0 ps; 985 of 990 failed in the run of commit 31e5dd5), and
  flop-to-flop endpoints add -89.4 ps of TNS (worst -2.0 ps, the decode pointer table's write
  data, in the run of commit 7f631d4).
  The outputs leave flops directly and synthesis inserts no hold buffers; ``make pnr``, whose
  hold repair would add them, does not exist.
* Commit redirects (exceptions, interrupts, refetches, serialising instructions) are broadcast
  from flops one cycle after the commit decision, empty fetch in that cycle and restart it from
  registered state in the next; fetch restarts after the FTQ head entry and restores prediction
  state from it, not from the trapping instruction's entry (cost not measured). The commit
  trace shows a retirement two cycles after the decision and the E-Trace port three. A
  programmable counter reads its events two cycles after its unit reports them (its input stage
  and its increment register; "Performance monitor").
* Four interleaved add chains miss their target after four attempts (best figure 0.585 per
  chain after one warm-up pass of the loop, perf_chains4 in ``make perf``): the branch port
  also sequences pairs (three ports, each a pair every two cycles: 0.75 per chain at most with
  every chain paired), but a pending pair head pairs only when its tail's group reaches rename
  in the next cycle, so about half the candidate pairs form and the singles advance at 0.5.
  Macro-op execution with two cascaded ALUs a lane ("Macro-op Scheduling and Execution",
  chapter 8), which frees the lane in the tail's cycle, is not built (it needs a second
  register-file write, completion and bypass source per lane). The scheduler bench's pair
  chains reach 0.727 per chain and its mixed chains 0.746 (``make test-sched-vision-host``).
* ``make perf``'s older estimate of the cycles each mispredict costs the loop (perf_mispred)
  reads 14.859 against the requirements' 14; the exact measure (EV_MISP_RECOVERY over
  EV_BR_MISPREDICT, 7.993) meets it. The kernel suite's target is met (1.520) with the
  predictor's taken-run term, which costs the list walk 3.8 % and gives CRC 537 mispredicts (no
  cycle lost: back-end bound); matmul2's 1.827 (11.6 % of its branches mispredicted) is not
  analysed. How stable the kernel figures are has not been shown: ``make perf`` runs on
  near-identical RTL gave sort from 0.85 to 1.19.
* Memory system not built yet: the prefetch for ownership of a store whose address is known
  before it commits, same-ID transactions in flight on AXI. Svpbmt NC pages are accessed as
  device transfers (AxCACHE 0000, single beats), not as normal non-cacheable bufferable memory
  (0011): the translation reports only whether an access is cacheable. Prefetch hints (Zicbop)
  fetch a line only while loads and stores are untranslated (M mode or satp Bare); with paging
  they are dropped (a DTLB lookup that starts no walk is not built); prefetch.i is a no-op.
  Cache-block operations are served one at a time by the store port; cbo.zero takes 8 cycles a
  line, and cbo.clean/flush/inval wait for every write-back in the buffer, not only their
  line's. Their faults report rs1 in tval, as the CMO specification says; Spike reports the
  block's base, so logs differ past such a fault (``cbo.S`` checks those cases after the Spike
  comparison ends). The data-cache top (599 lines of logic) sits at the house size of about
  600; the store port's serial engine is a module of its own.
* The AXI protocol-fault programs (``axi_rlast_*``, ``axi_bdup_writes``) check the bus-error
  record (mbuserr) only where it reads nonzero, as the reference model running alone reads 0;
  that the core raised a record at all is shown only by the ``CovBusError`` counts and by the
  BIU bench's runs, which compare the errors reported with those sent. ``axi_bdup_writes``
  passes on the bus interface without the AXI-side in-flight table as well (the bench's
  duplicate B does not meet a write-back that took the ID), and ``axi_rlast_late_loads`` fails
  there only at vision-host: they guard the fix at the top level, while the BIU bench's
  ``+dup_b``, ``+late_last`` and ``+early_last`` runs are the ones shown to fail without it.
* A store-conditional loses its reservation when the reserved line is evicted (a refill of the
  set, for example for a younger load or the stream prefetcher), so an SC right after its LR
  can fail; the data cache has no window that holds the line for the SC. The reference model
  follows an SC that the core fails while the model's reservation holds (the unprivileged
  specification lets an SC fail so) and counts it (``SC-SPURIOUS``); the scoreboard fails a
  run only after more than 16 such failures in a row, so a core that fails a single SC
  wrongly is not caught, and the programs compared with Spike see any such failure as a
  mismatch. ``random-su.bringup-min.34`` has one.
* Three fixes have a directed test in a unit bench only, none at the top level: an L1 TLB
  fill that invalidates the smaller entries it overlaps (``test-mmu``, superpage case; the
  overlap assertion of ``wh_mmu_tlb_chk`` runs in every top-level run, but no top-level
  program maps a superpage over a cached smaller page), three imprecise bus errors in one
  cycle each counted (``test-dcache-<config>``, error bursts; no top-level program makes them
  meet), and the debug transport's DMI status across a core reset (``test-dtm``; its
  assertions run in every top-level debug check, but no top-level check resets the core while
  a DMI access is in flight).
* A late response of an earlier AXI transaction that arrives after its ID's next AR or AW has
  been accepted on AXI is taken as that request's response: AXI cannot tell them apart, so only
  the protocol errors that follow reveal it ("Bus interface unit", "Errors").
* A store to a page whose D bit is clear waits until it is the ROB head, walks again and
  refetches every younger instruction (once per clean page; the cost is not measured); a
  failing SC to such a page sets D.
* Store sets: the SSIT is indexed by PC bits without hashing, training is dropped while a
  previous training or a table clear is in progress (the clear also runs for 1,024 cycles after
  reset), and a load waits only for the last store fetched in its set.
* MMU: a third sfence.vma during an L2 TLB scan, with one already held, clears the whole L2 TLB;
  a fetch-side walk that read a PTE before a data-side A/D update can refill the L2 TLB without
  the new bits (the page then waits for the ROB head once more); the PMP check of untranslated
  accesses is in the request cycle (not timed).
* A FENCE that orders reads holds the loads after it at rename until it retires, not only until
  the older accesses its predecessor set names are done: the load-store unit reports no
  completion state to rename. A CSR access at the ROB head stops retirement for about four
  cycles.
* The commit trace carries no register values (the top-level port trace_slot_rd_data_o is
  removed); the bench takes them from a monitor bound into the RTL of wh_core
  (wh_rd_value_mon), so a netlist run of the bench would have none to compare. No assertion
  checks that the multiply/divide port is idle while commit reads SFENCE.VMA's operands on its
  register-file read ports.
* Front end: the fall-through guess is dropped when the first prediction stage predicts taken;
  the last-arriving-operand filter is static only; the 64-entry FTQ is flops with 64-to-1 reads
  (not timed); BTB replacement is round-robin, and a fetch block holds at most one branch per
  BTB way (bringup-min's two ways lose the third branch of a block); a commit redirect's first
  fetch waits one cycle for the new privilege. The MOP detector's write buffer holds one entry:
  a third block finished in one cycle, or a second while the buffer is full, is not written.
* A single step has not been shown to end between the head and tail of one pair instance:
  ``CovDebugStepPairSplit`` is hit by a step at the tail of a pair formed in a later iteration
  (``debug_step.S`` steps a divide loop whose run-ahead trains the pair). An instrumented run on
  RTL in which decode did not look up MOP pointers for the first group after a redirect showed
  the retired head unpaired in 4 of 4 splits at bringup-min and 13 of 13 at vision-host (the
  stepped instruction is the first group after DRET's redirect); it was not repeated on the
  current RTL. The ROB's split handling is checked by ``make test-rob``.
* Sscofpmf and the counters' privilege-mode filters have no top-level test that checks them:
  the ROB bench (``make test-rob``) checks OF, LCOFIP, scountovf and MINH/SINH/UINH (not the
  delegation of interrupt 13), but the reference model and Spike do not count events, so a
  counter overflow taken by the core alone cannot be compared at the top level; a bench-side
  check like ``hpm_events.S``'s is not written. The random privileged programs program a
  counter with MINH set but do not check that it stops in M.
* Counters: the scheduler's squash count is not split by reason (the speculative-wakeup cancel
  carries none); the load pipes count the withdrawn wakeups by reason instead (events 42 to 44:
  data-cache miss, no cache answer, DTLB miss; a waiting store, a device load, a fault or a kill
  is counted by none of them). The mode filters use the privilege at commit, so a speculative
  event near a mode switch can be counted in the wrong mode. The counter cross-check compares
  exceptions and interrupts exactly, and retirements, branches, loads and stores as lower
  bounds (the events also count wrong-path and replayed work).
* Top-down accounting: the slots rename leaves after it splits a group at a serialising
  instruction are counted front-end bound when rename is ready again; a stall with a load or
  store at the ROB head is memory bound whatever resource stopped rename; the mode filters see
  the slots one cycle late (the increments are registered). A window stops every counter for a
  few tens of cycles at each end, so the C kernels' RESULT lines (mcycle, minstret) read a
  little below the run's cycles and retirements; the assembly perf programs open no window (the
  pipeline-view check compares two of them with mcycle and minstret), so ``make perf`` prints
  no breakdown for them. The kernels' breakdown in the test plan ("Figures measured by make
  perf") was measured with an earlier classification; the current one was not run on the
  kernels.
* Instruction trace port: the encoder's optional stall, halted and ctype inputs are not
  provided. The program-flow checker takes an instruction's size from the commit record where
  the bench memory does not hold it at the virtual address (paged code, the debug program), and
  checks the targets of register jumps, xRETs and traps only through the next PC.
* Triggers differ from Spike in what the register reference documents: ``mcontrol6.hit0`` and
  ``hit1`` read 0 (Spike sets hit0); the negated match types 8, 9, 12 and 13 are not built; data
  match (select 1) does not compare AMOs or instruction opcodes (execute is cleared with select
  1); only tselect 4 is an icount trigger (Spike makes any trigger any type and needs
  ``--triggers=5`` to have a tselect 4); icount counts an xRET with the privilege before it
  (Spike with the one after it). While a load data trigger is enabled, every load completes one
  cycle later (measured by no test). The data-trigger compare paths (wh_lsu_trig, wh_lsu_ldtrig,
  the store queue's per-entry chains) have not been synthesized.
* The debug memory region may sit at any 4 KiB-aligned DebugBase in the device region, but at a
  base other than 0 hartinfo reports dataaccess 0 (the data registers are not reachable
  relative to x0), so a debugger's program buffer cannot use them as scratch memory.
* The JTAG transport's TCK-domain state is initialized only by TRST (or the TAP's
  Test-Logic-Reset once TCK runs): ``jtag_trst_ni`` must be low from power-up, tied low where
  no debugger is attached (integration guide, "Debug"); a board that holds TRST high from
  power-up has an undefined TDO enable until TCK runs.
* Platform: the interrupt lines pass a 2-cycle synchronizer. Resetting the AXI side alone
  (``sys_rst_i``) is safe only while no AXI ID is in flight (the drain rule of the integration
  guide, checked by the assertion ``BiuSysResetIdle_A``): a transaction lost to that reset is
  not completed with an error. A halt request waits behind each memory access at the ROB head
  in turn. Instruction-cache line reads of an executable device region carry the cacheable
  AxCACHE encoding; the reference model does not check the executable attribute of device
  regions; the L2 TLB may hold overlapping entries of different page sizes (the L1 TLBs do
  not). Debug-mode data accesses under mstatus.MPRV with
  dcsr.mprven are not tested.
* The random privileged programs (``random-su.<config>.<seed>``) do not hit
  ``CovFenceiStaleMop``, and do not generate WFI in U or the counter-overflow and bus-error
  interrupts (they make a quarter or more of their retirements loads, stores and AMOs, rewrite
  page-table entries with SFENCE.VMA, and use four PMP regions, MPRV and vectored trap
  vectors). Verilator 5.052 evaluates equal expressions over ``$urandom`` in one block once
  (e.g. ``$urandom % 2`` twice); the random program generators draw through functions, other
  benches were not reviewed for the pattern.
* Also not built: a top-level program of the store-set clear (its 2^20-cycle period is too long
  for a program run; the clear is checked in ``make test-lsu-ssp`` with a short period); a
  longer hashed global history (measured: matrix multiply gained, sort fell from 1.239 to
  0.979); the instruction cache's data array as one RAM per way (measured: it pushed the
  load-chain figure to 3.0005 or starved the next-line prefetch), training records released by
  count, and instructions per FTQ entry in ``make perf``'s front-end lines (no event counts FTQ
  entries). Page walks are not killed by branch mask (a walk serves a translation request, not
  one operation). A pending pair head whose tail does not arrive is not counted as a refusal by
  rename.
* ``make synth CONFIG=bringup-min`` of commit 31e5dd5 took 25 minutes (synthesis and STA, load
  average 6 to 8 from other builds); ``make synth CONFIG=vision-host`` of an earlier commit took
  170 minutes of synthesis and over 25 of STA on a machine shared with eight builds, so the
  "under an hour" aim is not shown for vision-host.
* ``jal_far`` also passes on RTL in which a JAL whose predicted target is not pc + imm takes no
  checkpoint: the top-level program does not reproduce that fault (the rename bench does).
* The register file (128 x 64 bits, 11 reads and 6 writes a cycle) and the scheduler's payload
  (about 22 kbit) are flop arrays, as no macro has those ports.
* Simulation speed misses the specification's 30,000 core cycles a second after two attempts:
  best figure 14,116 (``make run`` on CRC at vision-host, every retirement checked by the model,
  8 cores, machine shared with other builds, load average 4); the bench used 4.8 to 5.3 s of CPU
  time for the 68,630-cycle run (``perf stat -e task-clock``), 12,900 to 14,450 core cycles per
  CPU second. Profile: the RTL model 73 % of the samples, Verilator's eval loop 6.5 %,
  allocation 5 %, environment classes 3 %, string formatting 2.5 %, assertion control 2 %
  (Verilator checks it at each assertion under ``--assert``), reference model 2 %, coroutines
  1.6 %. Causes found and not fixed: the event merge loop in wh_core (60 iterations kept as a
  loop, 5 % of the run), a decode block that is evaluated several times per cycle (2.7 %).
  ``--threads 2`` was 3 to 6 times slower on the shared machine; the MSHR line array stays
  packed (unpacked, its byte writes were slower).
* ``make test`` in ``.ci/run`` meets the requirements' half-hour aim only on a machine it has
  to itself: 1,207 s for 472 checks from a fresh clone at 8 checks at a time (commit 1ae4367),
  against 3,085 s for 441 checks on the same kind of machine shared with a synthesis run. The
  execute unit bench (one random run, about 10 minutes per configuration with its build) and
  the vision-host bench build bound the shortest run.
* Sign-off checks (test plan, "Sign-off checks" and "Mutants"): ``make coverage``, the last
  check of ``make test``, measured over the whole suite of the ``.ci/run`` of commit 1ae4367
  (400 merged runs) 95.3 % of the RTL's line points (2,528 of 2,654) and 95.3 % of its branch
  points (3,154 of 3,310), and all 28 test-plan cover points hit: the goal is met. Below 90 %
  on their own: the MMU's lines and branches (84.5 %, 81.0 %: the L2 TLB's held fence and the
  walker's A/D-update retry are among the lines no top-level run reached), the BIU's branches
  (88.2 %) and the trace port's branches (69.6 %). The previous release's run had counted
  2,283 line points; the cause of the larger count was not analysed. 19 of 122 covergroup
  bins were never hit (debug entries from S and U mode and while stepping, two step kinds, a
  U-mode retirement class, the reserved exception causes 10 and 14 and cause 0); they are
  listed by the check and decide
  nothing. No exclusion is written. The unit benches are not instrumented, and toggle coverage
  of the interfaces is not recorded. The formal proofs cover the FIFO, the round-robin
  arbiter, the dual-clock FIFO and the age-matrix cell (which the scheduler does not
  instantiate: its own age flops are not proved); the free list and a credit counter are not.
  Of the 30 planted faults, 24 are caught, 4 survive (c05, c09, c10, d07, listed in
  ``dv/known_failures.txt`` with their reasons) and 2 are waived (c12 without a proof: the eqy
  run ran out of time; c15 an elaboration-time check); the requirements allow at most two
  waived and want a test or a proof for every survivor. c04 is caught by the BIU bench's
  byte-lane check of every write beat, d08 by a read of the debug ROM through the data side;
  c10's catching program, a machine-mode store to the debug region, takes an access fault
  outside debug mode. c07 (a walk may start in the cycle of an sfence.vma) is caught by the MMU
  bench's check that no walk starts in a fence cycle (``test-mmu-fence-l2.bringup-min``); the
  translations of the mutated copy do not differ, as such a walk reads the L2 TLB, the
  page-walk cache and the page tables only after the fence. These checks were shown to fail on
  planted faults in a scratch copy: a bench-side top-down classifier compared with the counters
  cycle by cycle, exact instret, a JAL that only execute corrects with its cover point, the
  Spike comparison's store, source-register and marking rules, and the AXI checker's stability
  assertions. The asynchronous-reset test of the netlist from X in Icarus is not built.
