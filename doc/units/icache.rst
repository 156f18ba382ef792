L1 instruction cache
====================

Function
--------

The L1 instruction cache returns one naturally aligned 16-byte fetch block per request. It is
physically indexed and physically tagged, set associative with 64-byte lines, and refills a
missing line from the bus interface unit in four 16-byte beats. Alongside the demand refill it
reads the next line into a one-line prefetch buffer; a later miss that finds its line in the
buffer is answered from it without a bus access, and the line is then written into the array.
``fence_i`` invalidates every line.

Modules
-------

=====================  =======================================================================
``wh_icache``          Request pipeline (S1 array read, S2 hit and way select), arrays,
                       valid bits, replacement, replay after a miss, events.
``wh_icache_miss``     Refill engine: demand read and next-line prefetch over ``wh_mem_if``,
                       prefetch buffer, array write requests.
=====================  =======================================================================

Interfaces
----------

* ``wh_icache_if.icache`` (``fetch_i``): request ``req_valid``/``req_ready`` with
  ``req_paddr``; response ``resp_valid`` with ``resp_data`` and ``resp_fault``; ``kill``.
* ``wh_mem_if.client`` (``mem_o``): read channel only (the write channel is tied off).
  ``ar_len`` 3, ``ar_size`` 4, ``ar_cacheable`` 1, ``ar_instr`` 1, ``ar_priv`` 0; tag 0 is the
  demand refill, tag 1 the prefetch. Beats of the two may interleave; each is routed by
  ``r_tag``.
* ``wh_ctrl_if.sink`` (``ctrl_i``): ``fence_i``.
* ``wh_perf_if.source`` (``perf_o``): ``EV_ICACHE_MISS``, one per demand refill started (a
  miss answered from the prefetch buffer or waiting for a prefetch is not counted).

Pipeline and timing
-------------------

============  ===============================================================================
T (F0)        Request accepted when ``req_valid`` and ``req_ready``; address registered.
S1 (F1)       Tag and data RAMs of every way read at the set index; the data RAM of each way
              is banked by 16-byte word, and only the addressed bank is read.
S2 (F2)       Tag compare against the physical tag, valid bits, way select, prefetch buffer
              compare. Hit: ``resp_valid`` in T+2.
============  ===============================================================================

On a miss S2 holds its request and S1 holds the next one (``req_ready`` is low while S1 is
occupied and cannot advance). The refill engine reads the line; each beat is written into its
bank of the victim way as it arrives, and the tag with the last beat. The S2 request is then
replayed: its array read is repeated in the cycle after the last beat and it hits two cycles
later. A miss that finds its line in the prefetch buffer is answered in S2 with no extra cycle;
the buffer's line is written into the array in the next cycle, during which S1 cannot read and
stalls once. When a prefetch of the missing line is still arriving, S2 waits for it instead of
starting a demand refill.

Requests are answered in order. ``kill`` cancels every request accepted before the kill cycle:
S1 and S2 are emptied and no response is given in the kill cycle. A request accepted in the
kill cycle is kept (fetch makes the first request of the new path in that cycle). A refill in
progress at a kill completes into the array.

Structures and sizes
--------------------

.. list-table::
   :header-rows: 1

   * - Structure
     - vision-host
     - bringup-min
   * - Capacity / ways / sets
     - 32 KiB / 4 / 128
     - 4 KiB / 2 / 32
   * - Data RAMs (``wh_ram_1p``, per way and 16-byte bank)
     - 16 x (128 x 128 bits)
     - 8 x (32 x 128 bits)
   * - Tag RAMs (``wh_ram_1p``, per way), tag = paddr[39:13] or [39:11]
     - 4 x (128 x 27 bits)
     - 2 x (32 x 29 bits)
   * - Valid bits (flops)
     - 512
     - 64
   * - Prefetch buffer
     - one line, 64 bytes of flops
     - same

Replacement: an invalid way if the set has one, else a way chosen by a free-running counter
(random replacement). The victim's valid bit is cleared when its refill starts, so a line
partly overwritten is never hit.

Hazards
-------

* One demand refill and one prefetch are outstanding at most. A miss while the engine is
  busy with another line waits; the S2 request is replayed when the engine becomes idle, so a
  line filled meanwhile (by an orphaned refill after a kill, or by the prefetch) is found.
* The prefetch is sent only when no prefetch is outstanding and the buffer does not already
  hold the next line; it is not checked against the array (a prefetched line that is already
  cached is never used and is dropped at the next prefetch).
* A refill beat that reports ``r_err`` keeps the line invalid. A demand refill with an error
  answers its request with ``resp_fault``; a prefetch with an error leaves the buffer empty.
* ``fence_i`` clears every valid bit and the prefetch buffer at the end of its cycle. A refill
  or prefetch in flight during ``fence_i`` finishes without setting its valid bit (its data may
  predate the fence). Requests accepted up to two cycles before the pulse may still be answered
  with the old contents; every later one sees only lines read after it. So ``fence_i`` must
  come no later than the cycle after the commit redirect that restarts fetch behind FENCE.I.
* The prefetch read waits behind a demand read on AR, but once presented it stays on AR until
  accepted.

Not built yet
-------------

* Critical-word-first forwarding: a demand miss is answered by the replay, two cycles after the
  last beat.
* Hit under miss: requests behind a miss wait.

Verification
------------

``make test-icache`` runs ``tb_icache`` (dv/unit/icache) in both configurations from random
initial state with the checker ``wh_icache_chk`` bound. A memory model behind a ``wh_mem_if``
slave captures each line at AR, answers after a random delay (sometimes long), interleaves the
beats of the demand and prefetch reads, applies random and bursty AR back-pressure and returns a
bus error on a fixed set of lines. Directed phases: a prefetched line copied into the array
while an orphaned refill of the same set arrives slowly, then back-to-back hits (measured: 400
hits in 400 cycles, hit latency 2 cycles), and a sequential stream over 64 cold lines, which may
need a demand refill for at most every other line (measured: 34 refills for 64 lines; the extra
ones come after lines with bus errors and at the page end, where no prefetch is sent). A random
phase of 60,000 requests mixes a hot set, sequential streams, far addresses, kills, code changes
under ``fence_i`` (lines in flight included, requested again afterwards) and one reset; every
response is checked in order (data, or ``resp_fault`` exactly for the failing lines). The bench
was also run once, outside ``make test``, with the ASAP7 RAM mapping (rtl/common/asap7 and its
macro models) in place of the behavioural RAMs: it passed.
