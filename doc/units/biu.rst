Bus interface unit
==================

``wh_biu`` connects the two L1 caches and the debug module's system bus access to the core's
AXI4 master port. It arbitrates their requests, gives each request a free AXI ID, carries
every channel across from the core clock (``clk_i``, 400 MHz) to the AXI system clock
(``sys_clk_i``, 250 MHz) through an asynchronous FIFO, and routes read data and write
responses back to the client by ID.

Interfaces
----------

* ``icache_i`` (``wh_mem_if.biu``): client 0, the instruction cache.
* ``dcache_i`` (``wh_mem_if.biu``): client 1, the data cache.
* ``debug_i`` (``wh_mem_if.biu``): client 2, the debug module's system bus access (single
  transfers of 1 to 8 bytes; see "Debug unit").
* ``dcache_err_i`` (``wh_bus_err_if.sink``): the data cache's imprecise bus errors (a
  committed store whose line could not be refilled, a write-back with a B error).
* ``bus_err_o`` (``wh_bus_err_if.source``): every imprecise error, one a cycle, to the CSR
  file's bus-error record: the data cache's, then the BIU's own protocol errors
  (``BUS_ERR_PROTOCOL``).
* ``perf_o`` (``wh_perf_if.source``): ``EV_AXI_READ_BEAT`` (one per R beat delivered to a
  client), ``EV_AXI_WRITE_BEAT`` (one per W beat taken from a client) and ``EV_BUS_ERROR``
  (every error of ``dcache_err_i`` and every protocol error), in the core domain.
* Parameter ``ProtNonSecure`` (default 0): the value of AxPROT[1] on every request;
  ``wh_core`` passes its ``AxiNonSecure`` parameter.
* Flat AXI4 master ports ``axi_*`` in the ``sys_clk_i`` domain: 3-bit IDs, 40-bit addresses,
  128-bit data.

Clock domains and reset
-----------------------

Everything on the client side runs on ``clk_i`` with ``rst_i``; the AXI side runs on
``sys_clk_i`` with ``sys_rst_i``. Both resets are synchronous to their clocks. The crossings
are the five ``wh_async_fifo`` instances and the two resets: each FIFO half is reset by its own
domain's reset and by the other domain's reset, which crosses as a level through a
``wh_sync`` (two flops, held at one during its own domain's reset). A reset of either domain
alone therefore resets both halves of every FIFO, and while a half is held in reset by the
other domain nothing enters or leaves it (its ready and valid are gated on the core side, the
slices and skid buffers are reset on the system side). Each reset must be held for at least eight
cycles of the slower clock (``sys_clk_i``), so that the level crosses and both halves start
empty together (integration guide, "Clocks and resets"). A reset of one domain does not make
the other domain's transactions disappear:

* a core reset alone (``rst_i``, or ndmreset) clears the ID tables and, through the reset of
  the AXI-side FIFO halves, the AXI-side in-flight table: the AXI fabric is reset with it, or
  a response to a request made before the reset is stale and dropped as a protocol error, or,
  if it comes after the ID's next AR or AW was accepted on AXI, is taken for that request
  (see "Errors");
* a system reset alone (``sys_rst_i``) while a transaction is in flight would lose it on the
  AXI side while the core-side ID table waits for its response for ever (the requester
  hangs). The drain rule: ``sys_rst_i`` alone only while no ID is in flight; otherwise hold
  ``rst_i`` with it. ``BiuSysResetIdle_A`` (``wh_biu_chk``) checks it in every cycle in which
  the core side sees the system reset outside a core reset. Completing the lost transactions
  with an error instead is not built.

Structure
---------

``wh_biu`` (top: client signals into arrays, the five FIFOs, the AXI port)
  ``wh_biu_read`` (core domain): AR arbitration, read ID table, R routing.
  ``wh_biu_write`` (core domain): AW arbitration, W ordering, write ID table, B routing.
  ``wh_biu_id_table`` (one per direction): 8 entries of {busy, client, tag, burst length,
  beats received}.
  ``wh_biu_slice`` (three, system domain): a register slice on AR, AW and W, so their valid
  and payload leave from a register.
  ``wh_biu_skid`` (two, system domain): an input skid buffer on R and B whose ``ready`` is a
  register; a beat passes straight to the FIFO unless the FIFO refuses it, so responses gain
  no latency.
  ``wh_biu_inflight`` (system domain): per read and write ID, whether a transaction of it is
  in flight on AXI (with the beats left per read ID), from the AXI handshakes; it marks each
  response stale or not at its handshake (see "Errors").
  ``wh_biu_pkg``: the channel records and the AXI encodings.

Read path
~~~~~~~~~

1. A ``wh_rr_arb`` picks one of the clients with ``ar_valid``. The grant is accepted
   (``ar_ready`` to that client) in the same cycle when the read ID table has a free ID and the
   AR FIFO has room. The lowest free ID is taken, marked busy and records the client and its
   tag. The arbiter's pointer moves only on an accepted grant.
2. The AR record (ID, address, length, size, AxCACHE, AxPROT) enters the AR FIFO; on the AXI
   side the FIFO's output passes a ``wh_biu_slice`` whose output register drives
   ``axi_ar_*`` (``axi_ar_valid_o`` never depends on ``axi_ar_ready_i`` and holds, with the
   payload, until the handshake).
3. R beats enter the R FIFO through a ``wh_biu_skid`` (``axi_r_ready_o`` is its registered
   ready), each with the stale flag that ``wh_biu_inflight`` gives it at its handshake (a
   registered flag selected by ``axi_r_id_i``). On the core side a beat is popped every cycle
   one is present; the ID table names the client and tag, and the beat is registered into
   that client's ``r_valid`` with ``r_data``, ``r_last``, ``r_tag`` and ``r_err``: one cycle
   from the pop to the client.
   The burst length recorded with the ID decides the last beat, and the ID is freed with it.
   Clients always accept R (they reserved space with the request), so nothing stalls on the
   core side.

Beats of different IDs may interleave, as AXI4 allows for reads: each beat carries its tag,
and a client must count beats per tag.

Write path
~~~~~~~~~~

1. AW is arbitrated the same way with the write ID table. An accepted AW also enters a small
   order FIFO (``wh_fifo``, 4 entries) that records the client; AW waits when it is full.
2. W beats are taken only from the client at the head of the order FIFO (``w_ready`` to that
   client while the W FIFO has room), and the head is removed with the beat that has
   ``w_last``. W beats therefore cross in the order of their AWs, as AXI4 requires; a client's
   W beats may be offered before or after its AW is accepted, but are taken after it. A client
   must not wait for ``w_ready`` before offering AW.
3. B responses pass a ``wh_biu_skid`` into the B FIFO with their stale flag; on the core side
   a response is routed and registered like R, and frees the ID. AW and W leave through
   slices like AR.

Read-after-write ordering
~~~~~~~~~~~~~~~~~~~~~~~~~

AXI4 orders neither channel against the other, and a slave need not make a write visible
before its B response. Every transfer of a client lies in one 64-byte line, and each ID table
entry records the line of its transfer. A client's AR is not arbitrated while a write of its
line is in flight (AW accepted, B not yet popped on the core side), and a client's AW is not
arbitrated while a read of its line is in flight (AR accepted, last R beat not yet popped) or
is accepted in the same cycle. A read and a write of one line are therefore never outstanding
together on AXI, whichever client issues them: an instruction fetch that misses while the data
cache writes the line back (FENCE.I writes back the stored code and the front end may fetch
that line speculatively before the clean ends) waits for the B, and a write-back waits for a
fetch of its line already sent. The data cache's own refills already wait for its write-back
buffer; for them the check never fires. ``wh_biu_order_chk`` (bound by module type) checks
the rule at the AXI port: no AR handshake for a line with an AW handshake and no B handshake
yet.

AXI attributes
~~~~~~~~~~~~~~

=============  =======================  ======================================================
Field          Value                    Reason
=============  =======================  ======================================================
AxBURST        ``2'b01`` INCR           lines are 4 beats of 16 bytes from the line base;
                                        a device access is one beat
AxCACHE        ``4'b1111`` cacheable    write-back, read- and write-allocate
               ``4'b0000`` device       device non-bufferable: the response comes from the
                                        end point, no merging, no prefetch
AxPROT         ``{instr, NS, priv}``    [0] privileged access (from the client: the access's
                                        privilege), [1] the ``ProtNonSecure`` parameter (the
                                        same for every access), [2] instruction fetch
AxLOCK         0                        no exclusive accesses: LR/SC and AMOs are performed
                                        in the data cache and are atomic only for this hart
AxLEN, AxSIZE  from the client          ``len`` = beats - 1, ``size`` = log2 bytes per beat
=============  =======================  ======================================================

Errors
~~~~~~

``RRESP`` and ``BRESP`` of SLVERR (``2'b10``) or DECERR (``2'b11``) set ``r_err`` on that beat
or ``b_err`` on the response. A beat with an error is delivered like any other (all beats of
a burst are delivered, and the ID is freed by the last), so an error is never dropped and
never leaves an ID busy. EXOKAY cannot occur, since AxLOCK is 0, and is treated as OKAY.

Whether a response's ID is in flight is decided on the AXI side, at the response's
handshake, from the AXI handshakes alone (``wh_biu_inflight``): a read ID is in flight from
its AR handshake to the end of its burst (the beat with RLAST or the beat that completes
AxLEN + 1, whichever comes first, the rule of the core-side table), a write ID from its AW
handshake to its B handshake. The core-side ID tables cannot decide it: an ID is busy there
from the cycle a client's request is accepted, several cycles before its AR or AW is
accepted on AXI, and an ID freed at the end of a transaction is given out again from the
next cycle. A response for an ID not in flight on AXI is stale, since no slave can answer a
request it has not received, and crosses with a stale flag. Protocol errors of the slave are
acted on in the core domain, where the ID tables are:

* a stale R beat or B response, or one whose ID is not busy in the core-side table, is
  dropped: it reaches no client, counts no beat and frees no ID. A response that comes after
  the core freed its ID and gave it to a new request, before that request's AR or AW was
  accepted on AXI, is therefore dropped, and the new request gets its own response;
* an R beat whose RLAST disagrees with the burst length recorded for its ID (RLAST on an
  earlier beat, or missing on the last) ends the burst at once: the beat is delivered as the
  last one with ``r_err`` set, so the client finishes the transaction with an access fault,
  and the ID is freed; any further beats of that burst are stale and dropped;
* a response of an earlier transaction that comes only after the ID's next AR or AW has been
  accepted on AXI is not stale by this rule and cannot be told from that request's response:
  the core takes it as that request's. Such an R beat is delivered as the request's next
  beat, with its data and RRESP (with RLAST it ends the burst, with ``r_err`` if early); such
  a B completes the write with its BRESP and releases the read-after-write hold on its line.
  The request's own response then comes, wholly or in part, after the end so reached, for an
  ID no longer in flight: it is stale and dropped as a protocol error, unless the ID's next
  request has been accepted on AXI by then, which then takes it in turn. Only these protocol
  errors, and an ``r_err`` where an RLAST disagrees with the burst length, show it; the
  client is not told which data or completion was not its own.

Each dropped response and each RLAST that disagrees is reported on ``bus_err_o`` with kind
``BUS_ERR_PROTOCOL`` and, in ``addr``, the AXI ID with bit 3 set for the write direction. The
data cache's errors go first; a protocol error of the same cycle waits in a register (one for
the read side, one for the write side), and one meeting a full register is counted by
``EV_BUS_ERROR`` but not presented (the record keeps the first error only).

Throughput and FIFO depths
--------------------------

=========  =========== =====  =============================================================
FIFO       Direction   Depth  Sizing
=========  =========== =====  =============================================================
AR         core -> sys  4     one request per core cycle at most, drained at one per sys
                              cycle; 8 IDs bound the requests in flight
AW         core -> sys  4     as AR
W          core -> sys  8     a write-back line (4 beats) per 4 sys cycles at full rate
R          sys -> core  8     one beat per sys cycle sustained (the pointer round trip is
                              about 4 sys plus 4 core cycles, under 8 sys cycles)
B          sys -> core  4     one response per line written
=========  =========== =====  =============================================================

At 250 MHz the R channel carries one 16-byte beat per 4 ns, 10 bytes per core cycle; the R FIFO
of 8 entries sustains that rate (the common-cell bench measures 1.0 transfer per sys cycle at
250 to 400 MHz). Streaming refills need at least 4 bytes per core cycle: with 8 IDs (8 line
reads in flight) and a memory that answers 100 core cycles after the AR handshake, 8 lines
of 64 bytes return every 100 + 7 (4 beats at 250 MHz) + about 8 (the crossings and the
registers) core cycles, about 4.4 bytes per core cycle. The unit bench measures it.

Latency (core cycles, 400 / 250 MHz): a client's AR accepted in cycle T is in the AR FIFO at
T+1 and reaches ``axi_ar_valid_o`` after 3 to 4 sys cycles of synchronization and the output
register (about 8 to 11 core cycles); an R beat accepted on AXI reaches the client 4 to 5
core cycles later.

Flush behaviour
---------------

The BIU has no flush: a request accepted from a client always completes and its response is
delivered. The caches drop responses they no longer need.

Performance events
------------------

``EV_AXI_READ_BEAT``: R beats delivered. ``EV_AXI_WRITE_BEAT``: W beats taken from a client.
``EV_BUS_ERROR``: imprecise errors from the data cache and protocol errors.

Assertions
----------

``dv/assertions/biu/wh_biu_chk.sv``, bound to ``wh_biu``: on the AXI side, AR, AW and W keep
valid and payload stable until ready, AxBURST is INCR and AxLOCK is 0; on the core side, at
most one client's AR and AW is accepted per cycle, an ID is never allocated while busy, every
R and B names a busy ID, a client's R and B never collide, and W beats per AW equal AxLEN + 1;
the reset rule: no read or write ID in flight while the core side sees the system reset
outside a core reset (``BiuSysResetIdle_A``). ``wh_biu_axi_id_chk``, bound to ``wh_biu``,
tracks the IDs in flight on the AXI port from the handshakes: no AR or AW handshake for an ID
in flight (never two transactions of one ID on AXI), and the stale flag of every R beat and
B response is set exactly when its ID is not in flight. ``wh_biu_stale_chk``, bound to
``wh_biu_read`` and ``wh_biu_write``: a stale response reaches no client and raises the
protocol error.

Tests
-----

``dv/unit/biu/`` (target ``test-biu``): two client models issue random line reads, line
writes with random strobes, and single device reads and writes of 1 to 16 bytes, with up to
16 tags each (more than the 8 IDs, so ID exhaustion back-pressures AR and AW). W beats are
offered with random gaps, before or after their AW. An AXI4 slave model applies random
ready on AR, AW and W, a random latency per burst, interleaves the R beats of different IDs
and reorders B, and injects SLVERR and DECERR by address. The clients check every enabled
byte of every R beat against a reference memory, every error flag, tags and beat counts; the
slave checks AxCACHE, AxPROT, AxBURST, AxLOCK, burst shapes, W beats per AW and that no ID
is reused while in flight; at the end the slave's memory is compared with the reference and
the two beat events with the beats seen. Runs: 400 MHz core against 250, 395, 103 and 526
MHz system clocks; a streaming run (one client, line reads, no back-pressure, 100 core cycles
from AR to the first beat) that must reach 4 bytes per core cycle (measured: 4.45 with the
AR register slice); two runs that raise both resets twice under traffic; a run in which
the idle slave sends R beats and B responses with IDs not in flight, each of which must be
reported once as a protocol error and reach no client (``+stray``); runs that reset only the
core or only the system domain once the BIU is idle, then run the traffic again
(``+reset_core``, ``+reset_sys``, the FIFO checkers bound). The data cache's error input gets
random errors during the traffic, which must come out unchanged, and ``EV_BUS_ERROR`` must
count every error. A run (``+bad_last``) in which half of the bursts to lines that answer
SLVERR leave RLAST low on their last beat: the client must still get its last beat (with the
error) and each burst must be one protocol error. Three runs send stale responses in the
window after the BIU has freed an ID and issued it again, before its new request is accepted
on AXI: the slave holds back an AR (AW) whose ID has a stale response to come, sends that
response once the request waits on AXI (or after 200 cycles when none comes), and only then
accepts the request. On the lines whose pool index is 3 modulo 7: ``+late_last``, a line read
leaves RLAST low on its last beat and sends a fifth beat with RLAST; ``+early_last``, a line
read has RLAST on beat 0 and sends its three remaining beats after it (the client must see a
one-beat burst ending with ``r_err``); ``+dup_b``, a write (a device store or a line write)
gets a second B. In each, every client request must get its own data or response, every
RLAST fault and every stale response must be reported once as a protocol error (the count
must equal the slave's), at least one stale response must have been sent while a request of
its ID waited, and the slave checks that no ID is reused on AXI while in flight. Registers
start from random values.

Not built yet
-------------

* No QoS or region signals, no user signals (the port has none).
* A system-domain reset alone under traffic is not made safe (the drain rule above, checked
  by an assertion): the transactions it loses are neither dropped nor completed with an error
  on the core side.
* Imprecise errors: the bus interface counts every error that reaches it, but the data
  cache presents one a cycle and drops a third error of one cycle (a store refill error, a
  write-back error and a held write-back error together) without counting it.
* A read and a write to the same line are not ordered against each other by the BIU; the data
  cache orders them (the write-back buffer's hazard checks).
