L1 instruction cache
====================

Function
--------

The L1 instruction cache returns one naturally aligned 16-byte fetch block per request. It is
physically indexed and physically tagged, set associative with 64-byte lines, and refills a
missing line from the bus interface unit in four 16-byte beats. Alongside the demand refill it
reads the next line into a one-line prefetch buffer; a later miss that finds its line in the
buffer is answered from it without a bus access, and the line is then written into the array.
Such a buffer hit for line N keeps a sequential stream ahead: N + 1 is refilled into the array
(unless the array holds it) and N + 2 read into the buffer. ``fence_i`` invalidates every
line.

Modules
-------

=====================  =======================================================================
``wh_icache``          Request pipeline (S1 array read, S2 hit and way select), arrays,
                       valid bits, pseudo-LRU replacement, replay after a miss, stream
                       prefetch after a buffer hit (tag probe), take-over of orphaned refills,
                       events.
``wh_icache_miss``     Refill engine: demand read (with the drain of a read taken over) and
                       next-line prefetch over ``wh_mem_if``, prefetch buffer, array write
                       requests.
=====================  =======================================================================

Interfaces
----------

* ``wh_icache_if.icache`` (``fetch_i``): request ``req_valid``/``req_ready`` with
  ``req_paddr``; response ``resp_valid`` with ``resp_data`` and ``resp_fault``; ``kill``.
* ``wh_mem_if.client`` (``mem_o``): read channel only (the write channel is tied off).
  ``ar_len`` 3, ``ar_size`` 4, ``ar_cacheable`` 1, ``ar_instr`` 1, ``ar_priv`` 0; tags 0 and 2
  are the demand refill (the tag changes when a refill is taken over, so the old read's beats
  are told apart and dropped), tag 1 the prefetch. Beats may interleave; each is routed by
  ``r_tag``.
* ``wh_ctrl_if.sink`` (``ctrl_i``): ``fence_i``.
* ``wh_perf_if.source`` (``perf_o``): ``EV_ICACHE_MISS``, one per demand refill started (a
  miss answered from the prefetch buffer or waiting for a prefetch is not counted), and
  ``EV_ICACHE_PREFETCH``, one per line read ahead (a next-line prefetch into the buffer, or a
  refill of the line after a buffer hit).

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
progress at a kill is orphaned: it completes into the array unless a miss on another line
takes it over once its AR has been accepted; the new line's read then starts at once with the
other demand tag, and the old read's remaining beats are dropped (its victim way stays
invalid). A second take-over waits until those beats have drained.

Stream prefetch: a hit in the prefetch buffer for line N asks for N + 1 when it is in the same
4 KiB page; so does a demand miss whose own next-line prefetch cannot start because the
prefetch engine is busy. The request first probes the tag RAMs for N + 1 (the probe takes the
tag port from the next lookup for one cycle); a line the array holds is not read. Otherwise,
once the buffer has been copied into the array and the demand engine is idle, N + 1 is
refilled into the array with no request waiting for it (a miss on another line can take that
refill over), and its start sends the next-line prefetch of N + 2 into the buffer. A miss in
the meantime has priority and cancels the request. The requirements' one refill plus one
next-line prefetch outstanding still holds.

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

Arrays and macros. The ASAP7 RAM wrapper (``wh_ram_1p`` in ``rtl/common/asap7/``) tiles each
array from the one-port macro of lowest cost (``wh_asap7_pkg``); the shapes above tile as
follows. An array of 4,096 bits or less takes a macro only when the tiling uses at least 60 %
of the bits it allocates, which every I-cache array does.

.. list-table::
   :header-rows: 1

   * - Array
     - vision-host
     - bringup-min
   * - Data, per way and 16-byte bank
     - 128 x 128 bits: 2 x ``fakeram7_128x64`` (full), 32 macros in all
     - 32 x 128 bits (4,096): 3 x ``fakeram_32x46`` (93 % used)
   * - Tag, per way
     - 128 x 27 bits (3,456): 2 x ``fakeram7_64x28`` (96 % used)
     - 32 x 29 bits (928): 1 x ``fakeram_32x46`` (63 % used)

Replacement: an invalid way if the set has one, else the tree pseudo-LRU way of the set
(``IcacheWays`` - 1 bits a set; a hit, a refill start and a buffer copy each mark their way
used). The victim's valid bit is cleared when its refill starts, so a line partly overwritten
is never hit.

Hazards
-------

* One demand refill and one prefetch are outstanding at most. A miss while the engine is
  busy with another line waits; the S2 request is replayed when the engine becomes idle, so a
  line filled meanwhile (by an orphaned refill after a kill, or by the prefetch) is found.
* The next-line prefetch of a demand is sent only when no prefetch is outstanding and the
  buffer does not already hold the next line; it is not checked against the array (a
  prefetched line that is already cached is never used and is dropped at the next prefetch).
  The stream prefetch after a buffer hit is checked against the array by its tag probe, and is
  not started for a line the buffer holds or is reading, so a line is never in two ways.
* A probe issued in the cycle in which a new line is asked for reads the set of the line asked
  for before; its result is dropped and the new line is probed in the next cycle. (Taken as
  the new line's, that miss started a refill of a line the array held, into a second way; the
  bench's random phase found it with a four-cycle buffer copy, below.)
* A refill beat that reports ``r_err`` keeps the line invalid. A demand refill with an error
  answers its request with ``resp_fault``; a prefetch with an error leaves the buffer empty.
* Every read (demand, drained after a take-over, prefetch) ends at its fourth beat or at an
  earlier beat with ``r_last``: the bus interface unit ends a burst whose RLAST comes early
  there (with ``r_err``) and sends no further beat. A read that ends short is an error as
  above, so a fetch whose refill is cut short takes an access fault and a prefetch cut short
  leaves the buffer empty, after which the line is refilled on demand.
* A take-over in the cycle of the orphaned refill's last beat may pick that refill's way (it
  is still invalid); the clear of the new victim's valid bit wins over the old refill's set,
  so the way being rewritten is never left valid.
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
* Fewer, larger data macros. One RAM per way addressed by set and bank (vision-host 512 x 128
  bits on two ``fakeram_256x128``, 8 macros in all; bringup-min 128 x 128 bits on two
  ``fakeram7_128x64``, 4 in all, against 24 ``fakeram_32x46`` today) makes the prefetch buffer
  copy write one bank a cycle. Built and measured, then removed: with the arrays blocked for
  the four cycles of the copy, ``make perf``'s load chain with the loop overhead removed rose
  from 3.000 to 3.0005 cycles (over its target of 3) and the bench's stream from 1,169 to 1,256
  cycles; with the copy giving way to lookups, the stream prefetch waited behind it and the
  stream needed 23 demand refills instead of 5. A copy that takes two banks a cycle (a
  256-bit word per way) or a way-interleaved layout is not built.
* A sequential stream through the bench's slow memory takes 1,169 cycles for 64 lines against
  1,125 with the demand refill and its prefetch running side by side: the stream prefetch reads
  the line after a buffer hit only once the buffer has been copied.

Verification
------------

``make test-icache`` runs ``tb_icache`` (dv/unit/icache) in both configurations from random
initial state with the checker ``wh_icache_chk`` bound. The checker's end-to-end properties:
every accepted request gets exactly one response unless a kill cancels it (no response without
a live request or in a kill cycle, and a live request is answered within 2,048 cycles). A
memory model behind a ``wh_mem_if``
slave captures each line at AR, answers after a random delay (sometimes long), interleaves the
beats of the demand and prefetch reads, applies random and bursty AR back-pressure and returns a
bus error on a fixed set of lines: SLVERR on beat 2, or (half of them) a burst ended early at
beat 0, 1 or 2 with ``r_last`` and ``r_err`` and no further beat, as the bus interface unit
delivers a burst whose RLAST comes early. Directed phases: a prefetched line copied into the array
while an orphaned refill of the same set arrives slowly, then back-to-back hits (measured: 400
hits in 400 cycles, hit latency 2 cycles), a sequential stream over 64 cold lines, which may
need a demand refill only where the stream starts: its first line, the first after a line it
skips (a bus-error line) and the first of a page (measured: 5 refills for 5 starts, 1,169
cycles), and a miss after a kill that orphaned a refill of another line, answered sooner than
it would be after waiting for the orphan (bound 128 cycles with the slow memory; measured
109). The stream and take-over checks fail on the cache without stream prefetch and
take-over (34 refills, 146 cycles). A directed phase ends reads early at beats 0, 1 and 2: a
demand refill (its request must fault, the next line is answered), a next-line prefetch (the
line's request must then fault), and an orphaned refill drained after a take-over (a later
take-over must again be answered within the bound). On a cache that ends a read only at its
fourth beat the demand and prefetch cases get no response (the bench fails after 2,000
cycles) and the drain case fails the take-over bound (139 cycles). A directed phase takes
over an orphaned refill of a good line with a miss on a failing line of the same set, swept
over the six cycles around the orphan's last beat; every request of the failing line must
fault (with the orphan's last beat setting the valid bit of the way the new refill rewrites,
a later request hit that way in both configurations). A random
phase of 60,000 requests mixes a hot set, sequential streams, far addresses, kills (half of
them followed by a second kill in the next cycle, the first without a request and the second
with one, as fetch makes them for a commit redirect; that request must be answered), code
changes under ``fence_i`` (lines in flight included, requested again afterwards) and one reset;
every
response is checked in order (data, or ``resp_fault`` exactly for the failing lines). The bench
was also run once, outside ``make test``, with the ASAP7 RAM mapping (rtl/common/asap7 and its
macro models) in place of the behavioural RAMs: it passed.
