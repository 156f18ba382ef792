Common cells
============

The common cells are the primitives every unit builds on: FIFOs, clock-domain crossing cells,
arbiters and select logic, clock gates and the RAM technology wrappers. Each lives in
``rtl/common/`` as one module per file; ``rtl/common/common.f`` lists them after the two
packages. All of them use the clock ``clk_i`` and the synchronous active-high reset ``rst_i``
unless stated otherwise.

Cells
-----

``wh_fifo`` (``T``, ``Depth`` >= 2)
  Synchronous FIFO, valid/ready on both sides, no fall-through: an entry pushed in cycle T is
  visible at the pop side in T+1. ``flush_i`` empties it in one cycle. ``count_o`` gives the
  occupancy.

``wh_async_fifo`` (``T``, ``Depth`` a power of two >= 4)
  Dual-clock FIFO. The write pointer and the read pointer are kept in binary and in Gray code
  in their own domains; each Gray pointer crosses to the other domain through a two-stage
  ``wh_sync``. Full is computed in the write domain from the synchronized read pointer, empty
  in the read domain from the synchronized write pointer, so both flags are pessimistic and
  never wrong. The storage is a flop array written in the write domain and read
  combinationally by the read pointer; an entry is read only after its Gray write pointer has
  crossed, so its bits are stable. ``wr_rst_i`` and ``rd_rst_i`` are synchronous to their
  clocks; both must be asserted together (each from a ``wh_rst_sync`` of one source) and held
  until both clocks have seen at least three edges.

  Latency: a push is visible at the read side three to four read-clock edges later (one write
  register, two synchronizer stages). A pop frees its entry for the writer three to four
  write-clock edges later. To keep one transfer per write cycle the FIFO needs more entries
  than the round trip of the pointer in write cycles; ``Depth`` = 8 sustains the full rate of
  the slower clock for every ratio up to 2:1, ``Depth`` = 4 sustains half of it.

``wh_sync`` (``Width``, ``Stages`` >= 2, ``ResetValue``)
  Flop chain synchronizer for a level or a Gray-coded bus. ``q_o`` follows ``d_i`` after
  ``Stages`` edges of ``clk_i``. Only Gray-coded or single-bit signals may cross through it,
  and ``d_i`` comes directly from a flop of the source domain (or a primary input): a bit
  decoded from several flops can pulse between the source's edges. ``make elab`` checks this
  for every synchronizer input and for ``ndmreset_o``.

``wh_rst_sync`` (``Stages`` >= 2)
  Reset synchronizer: ``rst_o`` is asserted asynchronously when ``rst_async_i`` rises and
  released synchronously ``Stages`` edges after ``rst_async_i`` falls. It is the one place in
  the design with an asynchronous set; everything downstream samples ``rst_o`` synchronously.

``wh_fifo_rst``
  Resets of the two halves of a dual-clock FIFO between domains A and B: each half is reset
  by its own domain's reset and by the other domain's, which crosses as a level through a
  two-stage ``wh_sync`` of the half's domain (held one while that domain is in reset), so a
  reset of either domain alone empties both halves. The other domain's reset and its release
  reach a half two edges of its clock later; each reset must last at least eight cycles of
  the slower clock. ``rst_a_i`` and ``rst_b_i`` come directly from a flop of their domain
  (a ``wh_rst_sync`` or a reset register), as every ``wh_sync`` input does. Used by the bus
  interface unit's FIFOs and the platform-time crossing.

``wh_clk_gate``
  Latch-based clock gate: the enable ``en_i | test_en_i`` is captured by a latch transparent
  while ``clk_i`` is low, and ``clk_o = clk_i & latch``, so ``clk_o`` never glitches. The file
  in ``rtl/common/`` is the behavioural model; ``rtl/common/asap7/wh_clk_gate.sv`` maps it to
  the platform's integrated clock-gating cell ``ICGx1_ASAP7_75t_R`` for synthesis.

``wh_rr_arb`` (``N``)
  Round-robin arbiter. ``gnt_o`` is the one-hot grant of the first requester at or after the
  priority pointer (combinational from ``req_i``). When ``advance_i`` is high the grant was
  accepted and the pointer moves to the requester after the granted one, so a requester that
  keeps requesting is granted within ``N`` accepted grants.

``wh_age_matrix`` (``N``)
  Age-ordered select. A matrix of ``N (N-1) / 2`` flops records, for every pair of entries,
  which was allocated first. ``alloc_i`` marks the entries written this cycle: each becomes
  younger than every entry not allocated this cycle, and entries allocated in the same cycle
  are ordered by index (lower is older). ``oldest_o`` is the one-hot of the oldest requesting
  entry (zero without a request), found in one cycle without a search: an entry is selected
  when no older entry requests. The order after reset is the index order.

``wh_prio_enc`` (``N``)
  Priority encoder: the lowest set bit of ``req_i`` as one-hot ``onehot_o`` and index
  ``idx_o``; ``valid_o`` when any bit is set.

``wh_onehot_mux`` (``T``, ``N``)
  AND-OR multiplexer driven by a one-hot select; all-zero select gives zero.

RAM wrappers
------------

``wh_ram_1p`` (one read or write a cycle) and ``wh_ram_2p`` (one read port, one write port)
have a synchronous read: data appear in the cycle after the request and hold until the next
read. Contents are not reset. The behavioural models are in ``rtl/common/``.

For synthesis the file list ``rtl/common/asap7/common_asap7.f`` (used instead of
``rtl/common/common.f``) replaces them by the ASAP7 mappings of the same names, which choose
at elaboration (``wh_asap7_pkg::best_macro``) between flops and a tiling of one of the
platform's memory macros. Candidates: for ``wh_ram_1p`` the single-port ``fakeram7_*`` and
``fakeram_*`` macros and, with one address on both ports (read enabled on reads, write on
writes), the 1R1W ``fakeregfile_*`` macros; for ``wh_ram_2p`` the ``fakeregfile_*`` macros.
The cost of a tiling is the bits it allocates plus 4,096 bits per macro for its periphery
(fewest macros on a tie, then the single-port macro). An array over 4,096 bits always takes
the cheapest tiling; an array of 4,096 bits or less takes the cheapest tiling that uses at
least 60 % of the bits it allocates, and stays in flops when there is none. The array is
``ceil(Depth / MacroDepth)`` rows by ``ceil(Width / MacroWidth)`` columns, the upper
address bits select the row, and ``wh_asap7_read_hold`` steers the read multiplexer by the
row read last and keeps the word in a hold register until the next read
(a macro changes its output on a write and leaves it undefined while disabled). Its two
steering flops have no reset, since the wrappers have no reset port and the read data are
undefined before the first read anyway. The synthesis document, section "Arrays and memory
macros", lists the rules with the shapes that map and every array of both configurations.
Shape tables for the macros (for example a 4096 x 2 predictor table as 128 words of 64
bits): a deep, narrow array tiles badly. The wrappers write whole words (the fakeram macros
have no write mask; the fakeregfile mask is driven all ones).
``rtl/common/asap7/models/`` holds behavioural models of the macros used, for simulation of
a netlist; they read before write, like the wrappers.

Assertions
----------

``dv/assertions/common/`` holds checker modules bound by module type in
``wh_common_bind.sv``:

* ``wh_fifo_chk``: no push when full, no pop when empty, occupancy within ``Depth``,
  ``pop_valid_o`` exactly when the FIFO holds an entry.
* ``wh_async_fifo_chk``: each Gray pointer changes by at most one bit per edge of its clock,
  no push when full, no pop when empty, and the distance between a pointer and the
  synchronized copy of the other never exceeds ``Depth``.
* ``wh_rr_arb_chk``: grant one-hot or zero, grant only to a requester, some grant whenever
  there is a request, and at most ``N - 1`` accepted grants to others while a requester
  keeps requesting.
* ``wh_age_matrix_chk``: ``oldest_o`` one-hot when any entry requests, zero otherwise, and a
  subset of ``req_i``.

Formal
------

``dv/formal/`` proves ``wh_fifo`` and ``wh_rr_arb`` with SymbiYosys (``make formal``): the same
properties as the checkers, written as immediate assertions, plus data ordering for the FIFO
(a value pushed is popped after exactly the entries pushed before it) and, for the arbiter,
the same fairness bound as the checker. The harnesses state inductive invariants over the
cells' pointers and storage so that the proofs are unbounded (``mode prove``).

Tests
-----

``dv/unit/common/`` (target ``test-common``) checks ``wh_fifo`` with random push, pop and
flush against a queue model; ``wh_async_fifo`` with random valid/ready at three unrelated clock
ratios (the data sequence and its order checked, and the throughput at the slower clock);
``wh_rr_arb`` against a pointer model (grant and fairness) and ``wh_age_matrix`` against a
list of allocation order with random allocation and requests. Assertions are on. The ASAP7
RAM mappings are built with the macro models (``tb_ram_asap7``) and checked against an array
model of the wrapper specification under random reads and writes, a ``wh_ram_1p`` and a
``wh_ram_2p`` of each shape: 12 x 143 (flops), 64 x 64 (fakeregfile_64x64; one-port on one
address), 32 x 58 (two columns of fakeram_32x46 or fakeregfile_32x46), and four shapes over
4,096 bits with several rows, several columns and a depth that is not a multiple of the macro
depth. The bench does not check which mapping was chosen; the synthesis document lists the
mapping as Yosys elaborated it.
