# Whistler-CPU

An out-of-order RV64IMAC (Zicsr, Zifencei) application core with M, S and U modes, Sv39
translation, a 128-entry reorder buffer, 32 KiB non-blocking L1 caches, a 128-bit AXI4 master
port and a macro-op scheduler: a dependent pair of single-cycle instructions occupies one
issue-queue entry and issues back to back through a pipelined two-stage wakeup/select loop
(after "Macro-op Scheduling and Execution", Kim, 2004, chapters 6 and 8). Hand-written
SystemVerilog, targeting 400 MHz on ASAP7.

```
            +------------------------------- wh_core --------------------------------+
 boot_addr  | wh_fetch: FTQ, BTB, gshare, RAS  <---- redirects (branch, decode, commit) |
 ---------> |     |            |                                                       |
            | wh_icache ---+   | itlb        +--------+                                |
            |     |        |   +-----------> | wh_mmu | <------ dtlb x2 ------+        |
            | wh_decode: RVC, decode,        +--------+ --- walks ---+      |        |
            |     MOP detector + table                               v      |        |
            |     |                         wh_lsu: LQ, SQ  --->  wh_dcache: 8 MSHR, |
            | wh_rename: maps, free list,      ^     |             WBB, 2 load ports |
            |     checkpoints, pair tags       |     |                   |           |
            |     |            |               |     v                   v           |
            | wh_sched: 48-entry IQ,       wh_rob: commit,          wh_biu: AXI4,    |  AXI4
            |     2-stage wakeup/select,   CSRs, traps, trace       8+8 IDs, async --+------->
            |     payload RAM                  ^                    FIFOs            | 250 MHz
            |     |                            |                                     |
            | wh_exec: PRF, 2 ALU lanes with waiting stations, BRU, MUL, DIV, CSR    |  commit,
            | wh_hpm: mcycle, minstret, 8 hpmcounters over 59 events, top-down slots |  E-Trace
            | wh_etrace: Efficient Trace ingress port, CommitWidth blocks a cycle ---+------->
            +------------------------------------------------------------------------+
```

The documentation starts at `doc/index.rst` (architecture, macro-op scheme, each unit, debug,
registers, integration, ports, synthesis, pipeline view, test plan); the missed targets,
weaknesses and features not built are on its "Known issues" page (`doc/known-issues.rst`).

## Commands

A fresh clone needs Debian's RISC-V bare-metal toolchain, `dtc`, OpenOCD 0.12, gdb-multiarch,
OpenSBI and ccache, and Spike from the PyPI package `spike` (the real Spike binary) in a venv.

- `make deps run`: install what is missing (Spike into `build/venv`), then run the default
  program (a C kernel) on the core, checked against the reference model and Spike.
- `make test JOBS=8`: every check (lint, elab, unit benches, every program and random seed on
  both configurations, formal, mutants, coverage), JOBS at a time; `.ci/run` does the same
  from a fresh clone. Each check's wall time is in `build/checks/times.txt`.
- `make run ELF=<file> [CONFIG=vision-host|bringup-min] [GROUPING=on|off]`: run a bare-metal
  RV64 ELF linked at 0x8000_0000 that ends through `tohost`; one `RESULT` line (pass or fail,
  cycles and instructions from the core's counters, IPC, simulation speed).
  `PIPEVIEW=1` also writes a Kanata `pipeview.log` for the Konata viewer.
- `make perf`: the performance targets at vision-host, MET or MISSED beside each; exits non-zero
  when any is missed.
- `make topdown.vision-host`, `make topdown.bringup-min`: the `sw/` driver's top-down breakdown
  of `dv/tests/cases/sw_topdown.c`; fails unless the categories add up.
- `make lint`, `make elab`: Verilator -Wall, slang and Verible's format check; Yosys reads the
  design. `make test-model`: the reference model alone against Spike.
- `make formal`: SymbiYosys proofs. `make coverage`: line, branch and cover-point coverage
  merged over the suite's runs. `make mutants`: the faults of `dv/mutants/mutants.tsv`.
- `make debug-sim ELF=<program> CONFIG=<config> JTAG_PORT=<n>`: the bench with a remote_bitbang
  JTAG server for OpenOCD and GDB (integration guide, "Debugging in simulation with OpenOCD").
- `make opensbi.vision-host`, `make opensbi.bringup-min`: boot Debian's OpenSBI 1.6 with a
  small S-mode payload on the core, checked by the model and Spike; `make opensbi-model` runs
  the model alone. Not in `make test` (about 6.6 million instructions).
- `make synth CONFIG=vision-host|bringup-min`: synthesis and STA on ASAP7 (below).

## Features (what is built and runs at the top level)

- Fetch (4-wide to commit, 2 in bringup-min): fetch target queue, set-associative BTB, gshare
  with a taken-run count, return stack, RVC alignment across 16-byte fetch blocks.
- L1 instruction cache: physically indexed and tagged, pseudo-LRU, refill and next-line prefetch.
- Decode: RVC expansion, RV64IMAC/Zicsr/Zifencei decode with illegal-instruction detection,
  decode redirects, MOP detector and pointer table over an 8-instruction scope.
- Rename: two stages, free list, checkpoints with one-cycle restore, branch masks, a pair
  renamed into one issue-queue entry with one broadcast tag.
- Scheduler: one issue queue (a pair is one entry), two-stage wakeup/select, age-matrix select
  over 6 ports, payload RAM, speculative wakeup of load consumers with squash and replay.
- Execute: register file (11 reads, 6 writes) with bypass, two ALU lanes and the branch unit
  with waiting stations for pair tails, pipelined multiplier, iterative divider.
- Load-store unit: store-to-load forwarding, ordering-violation detection, store-set
  predictor, LR/SC, AMOs, cache-block operations (Zicbom, Zicboz) and prefetch hints (Zicbop).
- L1 data cache: write-back, banked for two load ports, MSHRs with secondary-miss merging,
  write-back buffer, a committed store a cycle, stream prefetcher.
- MMU: Sv39, I/D TLBs with ASIDs, shared L2 TLB (4 KiB, 2 MiB, 1 GiB pages), page-walk cache,
  hardware A/D update or Svade, Svpbmt, PMP, memory attributes from the `MemMap` parameter.
- ROB, commit and traps: 4 retirements a cycle, each half of a pair retired on its own, M/S/U
  CSRs, delegation, interrupts, WFI, debug mode, Sdtrig triggers, Sstc, bus-error record.
- Bus interface: AXI4 master, 8 read and 8 write IDs, out-of-order completion, SLVERR/DECERR
  as access faults, one asynchronous FIFO per channel to the 250 MHz clock.
- Debug (RISC-V External Debug Support 0.13.2): JTAG transport or flat DMI ports, debug module
  with abstract commands, an 8-word program buffer and system bus access.
- Performance monitor and trace: 8 hpmcounters with Sscofpmf over 59 events, top-down slot
  accounting, commit trace port, "Efficient Trace for RISC-V" ingress port, Kanata pipeline view.

## Configurations

The file list selects the configuration: `rtl/vision_host.f` or `rtl/bringup_min.f`
(`rtl/common/wh_cfg_pkg.sv`).

| | vision-host (main) | bringup-min |
|---|---|---|
| fetch / decode / commit width | 4 / 4 / 4 | 2 / 2 / 2 |
| physical registers / ROB / issue queue | 128 / 128 / 48 | 48 / 24 / 8 |
| load / store queue | 32 / 24 | 4 / 4 |
| branch checkpoints / FTQ | 16 / 64 | 4 / 8 |
| BTB / direction counters / return stack | 512 4-way / 4096 / 16 | 64 2-way / 512 / 8 |
| L1 instruction cache | 32 KiB 4-way | 4 KiB 2-way |
| L1 data cache | 32 KiB 8-way, 8 MSHRs, 4 write-back entries | 4 KiB 2-way, 2 MSHRs, 2 write-back entries |
| I / D TLB, L2 TLB, walkers | 32 / 32, 1024, 2 | 8 / 8, 32, 1 |
| MOP pointer table / PMP entries / store-set SSIT, LFST | 512 / 16 / 1024, 32 | 64 / 8 / 64, 8 |

## Measured results

One `make perf` run at vision-host with the bench's 100-cycle AXI memory, from the core's own
counters read by the programs around their measured region, on the RTL before the top-down
classification's last correction (which changes no cycle): 11 of its 16 target lines met, 5
missed ("Before": the previous release's run, 9 and 7). Its other lines: the test plan,
"Figures measured by make perf".

| Target | Measured | Before | Program |
|---|---|---|---|
| dependent single-cycle adds, grouping on: >= 0.9 IPC per chain (requirements) | 1.032 (one chain): MET | 1.032 | perf_chain1 |
| same, grouping off: 0.5 (requirements, reference) | 0.516 (one chain), 0.508 (four chains) | 0.516, 0.508 | perf_chain1, perf_chains4 |
| four interleaved add chains, grouping on: >= 0.7 IPC per chain (specification) | 0.585: MISSED (three ports now sequence pairs, but a pending head pairs only when its tail's group reaches rename in the next cycle, so about half the pairs form) | 0.502 | perf_chains4 |
| histogram `bins[x[i]]++` over L1-resident data: <= 5 cycles an element (specification) | 2.623: MET | 3.105 | perf_histogram |
| L1-hit load to use: 3 cycles (requirements) | 3.000 cycles per dependent load with the loop overhead removed: MET; the older measure with the loop overhead included reads 3.029 | 3.000, 3.029 | perf_ldchain_delta, perf_ldchain |
| streaming L1-miss loads: >= 4 bytes per cycle from AXI (requirements) | 4.110: MET (one load per line) | 4.097 | perf_stream |
| same, every doubleword loaded: >= 4 B/cycle (specification) | 4.159: MET | 3.911 | perf_stream_dense |
| same, two interleaved streams: >= 4 B/cycle (specification) | 4.110: MET | 3.978 | perf_stream2 |
| memset-like store stream, 256 KiB not in the L1: >= 4 B/cycle (specification) | 4.925: MET | 4.925 | perf_memset |
| memcpy of 64 KiB not in the L1: >= 3 B/cycle each way (specification) | 3.237: MET | 3.127 | perf_memcpy |
| mispredict: <= 14 cycles from resolution to correct-path issue (requirements) | 7.993 cycles on average, exact (EV_MISP_RECOVERY / EV_BR_MISPREDICT; the stage map's path is 8): MET; the older estimate from extra cycles per mispredict reads 14.859 | 8.002, 15.197 | perf_recovery, perf_mispred |
| kernel suite geometric-mean IPC >= 1.5 (requirements) | 1.520: MET (sort 1.234, CRC 1.100, list walk 1.223, matrix multiply 3.218) | 1.485 | sort, crc, list, matmul |

### Synthesis and timing (make synth)

The stock OpenROAD-flow-scripts synthesis on ASAP7 (`FLOW_HOME`; `syn/config.mk`,
`syn/wh_core.sdc`), then OpenSTA before placement at the slow corner (setup) and the fast
corner (hold), and a check of the report. Every run and its paths: `doc/synthesis.rst`.

| `make synth` | bringup-min | vision-host |
|---|---|---|
| RTL and SDC | commit c8e3974 | commit aaba297 |
| core_clk 400 MHz setup WNS | +38.2 ps: met | -767.0 ps: MISSED |
| core_clk setup TNS (endpoints) | 0 (57,417 timed) | -375,955.4 ps (of 144,017 timed) |
| core_clk hold WNS, TNS | -23.1 ps: MISSED, -16,240.9 ps (output ports -16,151.5 ps over 718; flop to flop -89.4 ps) | +7.5 ps (no port hold budget) |
| sys_clk 250 MHz | setup met (+1,982.0 ps), hold -22.8 ps: MISSED (AXI outputs, TNS -6,052.0 ps) | met |
| jtag_tck, clock crossings | met (crossings +1,487.4 ps) | met (max-delay group +1,204.9 ps) |
| cells / flops / macros | 575,880 / 57,069 / 47 | 1,682,514 / 138,559 / 121 |
| run time (shared machine) | 25 min synthesis + 7 min STA | 170 min (synthesis) + over 25 min (STA) |

bringup-min meets setup at 400 MHz before placement; its worst path runs from the ROB's
registered flush into the fetch target queue's fetch PC (49 levels, +38.2 ps). Its outputs
leave flops directly and miss the SDC's 70 ps output hold budget at the fast corner:
synthesis inserts no hold buffers, and `make pnr`, whose hold repair would, does not exist.
Only the paths to the reset synchronizers' asynchronous pins are cut; every other path is
timed. vision-host has not been synthesized since commit aaba297.

### Sign-off checks (details and limits: "Known issues"; the test plan, "Sign-off checks")

- `make coverage` over the `.ci/run` of commit 1ae4367 (400 merged runs): 95.3 % of the RTL's
  line points and 95.3 % of its branch points (goal 90 %), all 28 test-plan cover points hit,
  no exclusion; the MMU (84.5 %, 81.0 %), the BIU's branches (88.2 %) and the trace port's
  branches (69.6 %) are below 90 % on their own.
- `.ci/run` of commit 1ae4367 from a fresh clone, 8 checks at a time: 472 passed, 0 failed in
  1,207 s (6 listed known failures: the surviving and waived mutants).
- `make formal`: the FIFO, the round-robin arbiter, the dual-clock FIFO and the age-matrix cell
  proved by SymbiYosys.
- `make mutants`: of 30 planted faults, 24 caught, 4 survive (c05, c09, c10, d07) and 2 are
  waived (c12, c15).

## Layout

`rtl/` (a folder per unit, `common/` for the packages and cells, `interfaces/`, `top/`, file
lists), `dv/` (reference model, class-based bench, agents, scoreboard, coverage, assertions,
formal, pipeline-view monitor, unit benches, programs in `dv/tests/cases/`), `doc/` (the
reStructuredText pages above), `syn/` (flow settings, SDC, report check), `lint/` (waivers
with reasons, elaboration script), `sw/` (CSR header and a counter driver with the top-down
breakdown).
