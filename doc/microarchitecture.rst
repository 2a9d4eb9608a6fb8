Microarchitecture
=================

The home is one clock domain built from thirteen units. A request enters a
port's REQ buffer, is picked by the ingress arbiter, decoded by the address
map and allocated a tracker entry. The tracker serializes it on its line,
starts the speculative memory read and the probe-filter lookup in the same
cycle, and hands probe work to the probe engine. All data for a transaction
lands in the entry's slot in the data buffer, and the egress unit sends the
response from there. Writes go through the memory path's write buffer, and
partial writes and atomics are merged on their way into it.

=====================  ===================  ==================================================
unit                   module               job
=====================  ===================  ==================================================
ingress                ``vhn_ingress``      REQ and RSP buffers, credit return, request
                                            arbitration, response routing
address map            ``vhn_addr_map``     forward and reverse decode under two map copies
tracker                ``vhn_tracker``      entries and pools, line chains, ordering, entry
                                            state machines, schedulers, retirement
probe filter           ``vhn_pf``           entry RAMs, SECDED, lookup and update pipeline,
                                            pending allocations, victim choice, eviction
                                            room order, clear
probe engine           ``vhn_probe``        probe issue per port, pending-ack vectors
back-invalidation      ``vhn_bie``          victim and sweep queues, reverse decode requests,
                                            eviction entries, release of the waiting
                                            allocation
memory path            ``vhn_mem``          AXI channels, speculative reads, write buffer
data buffer            ``vhn_databuf``      one line slot per tracker entry
atomics and I/O        ``vhn_atomic_io``    byte merge and atomic ALU
egress                 ``vhn_egress``       PRB and RSP queues, credit counters, flit format
reconfiguration        ``vhn_reconfig``     modes, ways, sockets, epoch, flows
RAS                    ``vhn_ras``          error log, counts, timeouts, loss of a socket,
                                            sync flood
registers              ``vhn_regs``,        APB register file, performance counters
                       ``vhn_perf``
=====================  ===================  ==================================================

Common blocks sit behind wrappers: the single-port RAM ``vhn_ram_sp`` (one
cycle read latency, no write mask, macros above 4,096 bits and flops below),
the one-write one-read RAM ``vhn_ram_1r1w`` (the same rules, with the write
mask of its macros tied on),
the synchronous FIFO ``vhn_fifo``, the round-robin arbiter ``vhn_rr_arb``,
the SECDED encoder and decoder, and the reset synchronizer ``vhn_rst_sync``.
The one-hot encoder ``vhn_onehot_enc`` turns a grant into an index, and the
one-hot multiplexer ``vhn_onehot_mux`` selects the fields of the granted
requester. Both OR the selected inputs together, which gives the intended
result only for a select vector with at most one bit set.

Signals carry their unit's prefix, registered signals end in ``_q``, and
pipeline stages end in ``_s1`` to ``_s8`` (request pipeline, loaded at the
end of that cycle of the table below) or ``_p0`` to
``_p3`` (probe-filter pipeline).


Request pipeline
----------------

==========  =====================  ==========================================================
cycle       unit                   work
==========  =====================  ==========================================================
0           ingress                flit presented on ``req_in_valid`` and written into the
                                   port's REQ buffer
1           ingress                round-robin pick among ports whose head fits its pool
2           address map            range compare and interleave check in both copies, MMIO
                                   compare
3           address map            local address under the epoch's copy
4           tracker                line match against the valid entries
5           tracker                entry allocation and chain decision
6           tracker                a line head issues its memory read and its probe-filter
                                   lookup
7           memory path            write-buffer match, AR queue written
8           memory path            ``m_axi_arvalid``
==========  =====================  ==========================================================

Each cycle's work is registered at its end. AR is therefore valid 8 cycles
after the cycle in which the flit was presented, which meets the budget of 8
with no slack. A stage added anywhere must be paid for elsewhere.

The line match in cycle 4 compares the request's local line with all valid
entries and with the request one stage ahead, whose entry is allocated in
that cycle and is not yet in the match array, so it is bypassed. An eviction
allocated in that cycle is bypassed in the same way. A request that matches
becomes the tail of that line's chain and issues nothing until it becomes the
head.

The memory read is issued in cycle 6, before the lookup result, for each
request that may need memory data: ``RD_SHARED``, ``RD_EXCL``, ``NC_READ``,
partial ``NC_WRITE`` and ``ATOMIC``. A full-line write, a write-back and a
clean eviction notice issue none. An upgrade issues none in directed mode
and reads memory only if the lookup finds the requester no longer listed. In
broadcast and warm-up modes an upgrade reads memory in cycle 6 like a read
exclusive.

The address map has no back-pressure and the ingress pick has no ready, so
the tracker must take each request that reaches cycle 5. The ingress picks a
request only when ``trk_gen_ok`` (or ``trk_wb_ok`` for a write-back) says that
the pool has room for it after the requests already picked and not yet
allocated. The pool's room is taken at the pick.


Ingress
-------

Each port has a REQ buffer of 8 flits and an RSP buffer of 7 flits, and
returns a credit two cycles after a flit leaves either one. The initial credits
are pulsed after ``rcfg_home_ready`` rises, as given in the interface
specification.

The arbiter is a round-robin over the eight REQ buffer heads. A port is
eligible when its head is allowed by ``rcfg_port_req_en`` and its pool has
room. A write-back may use the write-back or the general pool, and every
other request only the general pool. ``rcfg_arb_hold`` stops all picks
during an epoch switch and during a removal sweep that runs on after an
uncorrectable filter error (see `Reconfiguration controller`_).
``rcfg_port_req_en`` is low for the ports of a socket being removed, and
``ing_req_empty`` tells the controller which REQ buffers are empty.
Requests of one port leave in arrival order, so a head that cannot be
allocated blocks its own port only.

Responses are routed as they leave the RSP buffer:

* probe acknowledgments go to the probe engine and the tracker, each port on
  its own lane, so eight dataless acknowledgments are taken in one cycle,
* ``RSP_COMP_ACK`` and a cancelled ``RSP_WR_DATA`` go to the tracker,
* probe-ack data and full-line write data are written into the entry's data
  slot (``ing_dw_*``), one line per cycle,
* pulled data of an entry marked in ``trk_merge_vec`` (partial write or
  atomic) goes with its mask to the atomics and I/O unit (``ing_mw_*``),
* ``RSP_FLUSH_DONE`` goes to the reconfiguration controller.

A header is presented on ``ing_rsp_*`` in the cycle its data is written, so
the tracker cannot see an acknowledgment before its data. The data buffer
and the merge unit can stall the data lane, and the RSP buffers absorb the
stall. Dataless responses are not stalled.

Response buffers
~~~~~~~~~~~~~~~~

A port's RSP buffer is two FIFOs in flops that share the port's credits: a
header FIFO of 7 headers of 26 bits and a line FIFO of 7 lines of 576 bits
(data and byte mask). Every header enters the header FIFO, and a header with
the data bit also pushes its line. The line leaves with its header, also when
the buffer is flushed, so the head of the line FIFO always belongs to a data
header at the head of the header FIFO. Both FIFOs can be written and read in
the same cycle, so arriving lines never delay the drain, and a data header at
the head is offered to the data lane in every cycle. The head of the header
FIFO is kept in a register of its own, which is loaded with the header that
the next cycle presents, so headers reach the tracker and the data lane
straight from a flop rather than through the FIFO's read mux.

The depth follows from the 4,096-bit limit below which an array is built from
flops. Eight lines need 4,608 bits, which the RAM wrapper builds as three
mostly empty 64-word macros per port (24 in all), behind one port on which an
arriving line would block the read of the head. Seven lines take 4,032 bits,
and the REQ and RSP credits stay per port. Because a popped flit returns its
credit two cycles later, 7 credits keep a port at one response per cycle while
the link layer's own credit round trip is at most 4 cycles. Data-carrying
responses drain at one line per cycle for all ports together, so a deeper line
buffer would add no bandwidth.

Writing each line straight into its data-buffer slot, whose index the header
carries, was not chosen. Eight ports can deliver eight lines in one cycle,
and the two banks of the data buffer, whose write ports also serve memory
data, take at most one of them per bank. The lines would
still need a buffer in front of the banks, and a shared multi-bank buffer has
the same port limit.

Every write into a slot leaves through the data lane's output register
(``ing_dw_valid``), which is loaded from one port's head in a cycle.

The data lane has a single write enable for both destinations, and a line is
written only if its header is expected. ``trk_wr_open`` (an entry of that
htag waits for pulled data from that port) and ``prb_ack_open`` (an entry of
that htag waits for that port's socket) are decoded from the header alone in
the same cycle. A line leaves the output register when its destination is
ready, whether or not it is expected, so the lane valid on ``ing_rsp_valid``
never depends on that decode. An unexpected line leaves without a write, and
its header still goes to the tracker and probe engine, which report it.
Without the guard a stray line would land in the slot of a live transaction
and win over its memory data.

A lost port (``ras_port_lost``) takes no new work. Its REQ buffer, arriving
request flits included, is drained one flit per cycle without being offered,
an arriving response flit is dropped without entering the RSP buffer, and
every such flit returns its credit as for any other pop, so the link keeps
its full credit count. The responses already in its RSP buffer are
passed on as usual, and ``ing_rsp_idle`` tells the RAS unit when none is left.
Only then do the port's waits end (``ras_port_gone``), so that dirty data
received before the loss is still used.


Address map
-----------

The register file presents both copies on ``reg_amap_cfg`` as two 318-bit
fields (four ranges of ``RANGE_CFG_W`` bits, then two MMIO ranges of
``MMIO_CFG_W`` bits). Cycle 2 compares the request's block number against all
ranges of both copies at once, checks the interleave bits of the lowest
matching range of each copy, and registers both results. Cycle 3 takes the
result of the copy that ``rcfg_epoch`` named in cycle 2, so the epoch never
heads the compares, and forms the local line address by a shift and a 10-bit
add. No divider is needed because the number of ways is a power of two. The
decode result (``DEC_*``) and the epoch travel with the request to the
tracker, which keeps the epoch in the entry. ``amap_busy`` is high while the
s2 or s3 register holds a request, which is in its cycles 3 and 4.

The reverse decode for back-invalidation answers one cycle after
``bie_rev_valid``. It searches the four ranges in parallel for the one whose
local window contains the line and reinserts the home index bits. The fields
of the copy in use, with the masks derived from them, are registered per
range to keep the epoch select off this path, so a reverse decode in the
cycle after a flip still reads the old copy. This is harmless because a range
that sockets cache must decode the same in both copies across a flip (see
`Reconfiguration controller`_).


Tracker
-------

The tracker ``vhn_tracker`` contains the blocks below beside its entries.

=======================  ==============================================================
module                   job
=======================  ==============================================================
``vhn_trk_alloc``        pool room, entry allocation, line match and chain tails,
                         sweep borrows
``vhn_trk_entry``        phase machine and fields of one entry
``vhn_trk_pick``         round-robin scheduler of one kind of work
``vhn_trk_pick_sweep``   lookup and update schedulers with their classes
``vhn_trk_rsp``          the two response lanes
``vhn_trk_lanes``        acknowledgments and pulled data from the ingress lanes,
                         unexpected responses
``vhn_trk_result``       lookup results and probe completions, with the next filter
                         entry and grant from ``vhn_trk_outcome``
``vhn_trk_order``        posted-write, fence, flush and epoch order
=======================  ==============================================================

Entries and pools
~~~~~~~~~~~~~~~~~

========================  =======  =========  ========================================
pool                      shipped  make pnr   used by
========================  =======  =========  ========================================
general                   104      26         all requests
write-back                4        2          ``WRITEBACK`` only, when general is full
eviction                  20       4          evictions only
borrowed by a sweep       32       8          way-disable sweep evictions, from general
========================  =======  =========  ========================================

Requests take the lowest free general entry. A sweep eviction borrows a
free entry among the top ``TRK_SWEEP_N`` of the general pool and keeps it for
later sweep evictions while the sweep runs (``rcfg_sw_hold``), up to
``TRK_SWEEP_N`` entries. A held entry that is free is used before a new one
is borrowed. A new borrow takes one unit of general room and any free entry
of the range except the lowest free general entry while a request is in
cycle 3, because that request takes it in the next cycle. In every other
cycle a waiting sweep eviction goes ahead of the ingress for freed room, and
the ingress then needs one more unit of room to pick. In the other cycles
the sweep borrows only while the room exceeds the picks in cycles 1 to 3 by
at least two, because the ingress pick of that cycle is not yet counted. A
sweep eviction that has waited 8 cycles for a new borrow goes ahead in
every cycle until it is taken, except while a borrow is owed to the
ingress (see `Sweep borrow under load`_). A held entry runs as an eviction
entry. Once the sweep has ended, the held entries return to the general
pool one per cycle as they are free.

The tracker index (``tid``) is 7 bits at all sizes. It is the htag on the
socket ports, the ARID, and the data-buffer slot number. An entry is not
reused until its speculative read has returned, its probe-filter update has
passed P1, and its ``RSP_COMP_ACK`` has arrived. A posted write also keeps
its entry until its write response, and ``FENCE`` and ``FLUSH`` take a
general entry until they are answered.

Each entry holds the request (opcode, port, rtag, attributes, system line
address, local line address, decode epoch), its chain links, its phase, the
probe-filter way and the state read at lookup, and the flags of the work it
still waits for. The ages of its waits on the requester are kept in the RAS
unit.

The entry's phase machine is ``vhn_trk_entry``. It contains
``vhn_trk_fields``, which holds the request and lookup fields and decodes the
request class, and ``vhn_trk_chain``, which holds the predecessor in the line
chain and detects its release.

Line chains
~~~~~~~~~~~

Every line has at most one active entry, the head of its chain. An entry
allocated on a line that already has a valid entry becomes the tail and
records its predecessor. An eviction whose handshake falls in the cycle in
which a request of the same line is decoded is allocated first, and the
request is chained behind it. Evictions are chained in the same way on the
victim line. ``FLUSH`` and ``FENCE`` are not chained. An eviction released
early (see `Back-invalidation engine`_) leaves its chain before its turn. Its
successor then waits for its predecessor instead, or, when it was the tail,
its predecessor becomes the tail again.

The head hands its line to its successor only when all its work on the line
is done: its response, its ``RSP_COMP_ACK`` and its probe-filter update, which
must have passed P1 (``pf_upd_done``). Usually this is when it retires. An
entry whose speculative read is still outstanding at that point hands the line
on at once and retires when the read returns. One such hand-off is made per
cycle. The successor then becomes the head and starts its memory read and
lookup, and the lookup sees the predecessor's update. An entry that has handed
its line on no longer matches the line, so a later request on the line does
not wait for it. Without this rule a
successor in directed mode could miss a line that the predecessor's requester
now holds and grant a second exclusive copy. A request answered before its
eviction is released keeps its line until its own update has passed P1.

Phases
~~~~~~

An entry passes through the phases its request needs, in this order:

1. lookup (directed and warm-up modes), with replay on ``PFR_REPLAY``,
2. eviction wait, when the lookup returned ``PFR_EVICT``, until the
   back-invalidation engine releases it, which gates only the probe-filter
   update of phase 9,
3. probes, until the probe engine reports all acknowledgments,
4. order wait (``S_ORD``), for a posted write held by the posted-write
   order, and for a ``FENCE`` or ``FLUSH`` until it may be answered,
5. memory data, until the read has landed or been dropped,
6. write-buffer reservation and data pull for a write, then the memory write
   of the pulled or merged line, or of dirty probe data that nobody keeps,
7. response to the requester,
8. ``RSP_COMP_ACK`` wait,
9. probe-filter update, written with the state that the probe answers
   established,
10. retirement, after the speculative read has returned and, for a posted
    write, after its write response.

A posted write takes phase 9 between phases 3 and 4, so it has written the
probe-filter entry of its line before it waits for its order. Once its write
is performed it hands its line on and waits in phase 10 for the write
response of the buffer line that carries it.

The phases are the states of ``vhn_trk_entry``, whose encoding is kept in
``rtl/include/vhn_trk_state.vh`` and read by the entry, its bound checkers
and the tracker's formal harness. After the data step an entry takes the
memory write, response, acknowledgment, eviction wait and update states in
that order, and skips each one whose work is not due.

==============  ===============================================================
state           the entry
==============  ===============================================================
``S_IDLE``      is free
``S_CHAIN``     waits for its predecessor on the line
``S_ISSUE``     is the head of its line and asks for a lookup, or in broadcast
                mode takes the broadcast targets at once
``S_LOOK``      waits for its lookup result, and returns to ``S_ISSUE`` on a
                replay
``S_PRB``       offers its probe job to the probe engine
``S_PRBW``      waits for the probe answers
``S_DATA``      waits for memory data, or for dirty probe data once its read has
                been issued
``S_RSV``       waits for a write-buffer line for a merge
``S_PULL``      offers its ``RSP_PULL`` to the pull lane
``S_PULLW``     waits for the pulled data, and for a merge until the atomics
                unit is done
``S_MWR``       offers its memory write
``S_MWRW``      waits until the write has entered the write buffer
``S_RSP``       offers its final response to the completion lane
``S_ACK``       waits for ``RSP_COMP_ACK``
``S_EVW``       waits for the victim's eviction to release its reserved way
``S_UPD``       offers its probe-filter update
``S_UPDW``      waits until the update has passed P1
``S_ORD``       waits for its turn in the posted-write order, or as a
                ``FENCE`` or ``FLUSH`` until it may be answered
``S_FIN``       has handed its line on and waits for its speculative read or,
                for a posted write, its write response
``S_DONE``      has finished and is freed by the tracker
==============  ===============================================================

Phases 3 and 5 overlap, and phase 2 runs beside phases 3 to 8. The
response may therefore reach the requester before the victim's holders are
invalidated. This is safe because the new line keeps its reserved way and its
chain until its own update has been written, so no later request on it can
look it up first. A response from dirty probe data waits until the entry's
memory read has been issued, so that the read never follows the hand-off of
the line. A posted write in the order wait has already done its
lookup, probes and, if it invalidated all holders, its probe-filter update,
so a chained eviction on its line is released early (see `Deadlock
freedom`_). Its reservation and pull wait for the order.

Schedulers
~~~~~~~~~~

Separate round-robin schedulers pick, each cycle, one entry for a probe-filter
lookup, one for a probe-filter update, one for a memory read, one for a memory
write, one for a write-buffer reservation, one for probe issue, and two for
responses. Each picks among entries whose phase asks for that work, so no unit
waits on another unit's queue. A directed-mode read needs a lookup and an
update, and the two probe-filter schedulers let one of each leave per cycle.

The lookup and update schedulers (``vhn_trk_pick_sweep``) split their entries
into three classes: borrowed sweep entries, eviction-pool entries (lookup
only) and the other entries. Each class keeps its own round-robin pointer, so
a pick of one class never moves the pointer of another. The turn alternates
between the sweep and the rest while a sweep entry waits, so sweep evictions
get half of both filter ports. Within the rest, eviction-pool lookups and
request lookups take turns. Eviction lookups must not fall behind, because on
a full filter a request completes only after its eviction has been looked up,
probed and written invalid. With one pointer over requests and evictions, the
eviction pool at the top of the index range would be served once per turn of
the pointer over the waiting requests, so an eviction could wait over 100
cycles for its lookup during a sweep and acceptance would stop between bursts
of completions. Evictions cannot starve requests, because each eviction-pool
entry is created by a request lookup that took a victim.

An op that is offered must be held until the filter takes it, so a
scheduler offers an op only while its filter bank has room
(``pf_bank_room``). An op held for a bank that the sweep keeps full would
otherwise stop the port for every bank. The lookup scheduler also skips
requests that wait for eviction room (``pf_room_wait``, see `Free way and
victim`_).

The turn and each class pointer stay on the next waiting entry, the head,
whether or not its bank has room, and move only when that entry is taken.
A head whose bank is without room is owed the next room of its bank. It is
registered, its class arbiter sees only that entry until it is taken, and
the slot goes meanwhile to a spare round-robin pick among the entries whose
bank has room. The spare pick moves no class pointer. After one spare offer
has had to be held while a head is owed, no further spare offer is made
until the owed head is taken, because repeated held offers could fill every
cycle in which the owed bank has room. The port stays busy whenever an op
with room waits, so the rule costs no throughput.

An owed head on the update port is therefore taken within G + 1 cycles,
where G is the longest run of cycles in which its bank has no room, not
counting the cycles in which the filter refuses the offer on the port. On
the lookup port a held spare offer can take the owed bank's first room once,
so an owed head there is taken within 2(G + 1) cycles. An op waits at most
for the heads of the entries ahead of it in its class and for the turns of
the other classes between them: 2N(G + 1) cycles on the update port and
8(N - E)(G + 1) cycles on the lookup port, with N entries of which E are in
the eviction pool. Outside a filter clear G is at most 12. The formal
verification document, under filter port waits, gives the proofs of both
limits and of G.

Response issue
~~~~~~~~~~~~~~

The response issue (``vhn_trk_rsp``) sends up to two responses per cycle to
the egress on two lanes, each with its own round-robin scheduler:

=================  ==========================================  =============================
lane               carries                                     ports
=================  ==========================================  =============================
completion         ``RSP_DATA``, ``RSP_UPG_GRANT``,            ``trk_rsp_valid``,
                   ``RSP_DONE``                                ``trk_rsp_port``, ``trk_rsp_hdr``
pull               ``RSP_PULL``                                ``trk_pull_valid``,
                                                               ``trk_pull_port``, ``trk_pull_hdr``
=================  ==========================================  =============================

A transaction sends at most one pull and one final response, and the ingress
allocates at most one request per cycle, so neither lane is asked for more
than one response per cycle on average. A write-back stream at one line per
cycle fills both lanes. Splitting the lanes by tid instead would leave a lane
idle whenever all waiting responses fall on the other one, and every lost
cycle is lost for good at full load.

A response is offered only to a port that has room for it, so the egress
takes every offer. The lane that goes first alternates every cycle. It needs
``egr_rsp_ready`` of its port. The other lane needs ``egr_rsp_ready_both``,
or ``egr_rsp_ready`` when the first lane has no response waiting for that
port. The egress therefore never gets two responses for a port with one free
entry, and because the first lane alternates, a port that is short of room
is shared fairly between the lanes.

Ordering
~~~~~~~~

The order unit ``vhn_trk_order`` keeps the posted-write order beside the
entries. It sees each allocation in cycle 5, each performed write
(``mem_wr_done``), each write response by write-buffer line, and the
retirements of the previous cycle, and it gives every entry a hold
(``ord_hold``) and a write-response wait (``ord_resp_wait``). Its state is
built at allocation and cleared by decoded indices. The only compare across
the entries is the stream-tail match in the allocation cycle, a 7-bit compare
per entry.

A posted write is counted from its allocation until its retirement, and is
unperformed until ``mem_wr_done`` names it. A posted write that retires
without having been performed leaves the order as if it had been, so a
terminated write holds nothing. A decode error or a disabled socket drops
the write at allocation, and it is not counted.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - state
     - use
   * - stream tail, per write
     - Marks the youngest unperformed non-relaxed posted write of its source
       and stream. A new non-relaxed write compares its source and stream
       with the marked entries, takes the one that matches as its
       predecessor and the mark from it, and waits until it is performed
       (``stream_wait``). Performing clears the mark.
   * - last fence and last flush, per source
     - A new posted write waits for the last fence of its source while that
       is open (``fence_wait``). A new fence or flush waits for the previous
       one of its kind from the same source (``barrier_wait``). The stored
       index is checked against its entry, so a stale index of a reused
       entry is ignored.
   * - fence and flush tags, per write
     - A new fence tags every unperformed posted write of its source that no
       earlier fence has tagged, and a new flush every counted one that no
       earlier flush has tagged. The barrier starts a count of its tagged
       writes from the per-source count of untagged ones.
   * - barrier count, per fence or flush entry
     - Decremented when a tagged write is performed (fence) or retires
       (flush). A barrier is done when its count is zero and the previous one
       of its kind is done. Every barrier that is ready is done in the same
       cycle, so a barrier never waits for those of other sources. A source
       has at most one ready barrier of each kind, and its done index clears
       the waits of its own entries that name it.
   * - epoch counts, per source and epoch
     - Unperformed posted writes by decode epoch. A write of the current
       epoch waits while its source has unperformed writes of the other one.
       ``trk_flip_ok`` is high when no source has unperformed writes of the
       epoch before the current one.
   * - buffer line, per write
     - Taken from ``mem_wr_done_line``, moved with ``mem_wr_done_from`` when
       a newer write of the same line replaces an unsent buffer line, and
       matched against ``mem_wr_resp_line``.

A posted write may pull its data when none of ``stream_wait``, ``fence_wait``
and the epoch wait is set. A ``FENCE`` is answered when it is done, which is
when every earlier posted write of its source has been performed. A ``FLUSH``
is answered when it is done, which is when every earlier posted write of its
source has retired, and a posted write retires only after its write response.
A flush holds no later write, so a write sent after the flush may be
performed, and even reach memory, first. A flip of the epoch holds the later
posted writes of every source, relaxed ones included, until the earlier ones
of the same source are performed. The epoch bit cannot tell a third epoch from
the first, so the reconfiguration controller flips only while ``trk_flip_ok``
is high.

Every wait names an older write or barrier of the same source, and older
writes wait only for still older ones, so the order waits close no cycle.
Because the stream tail is matched on source and stream, writes of other
sources and streams never wait for each other.

Snapshot
~~~~~~~~

``rcfg_snap`` marks the valid entries and the entries allocated in the same
cycle, and ``trk_snap_empty`` rises when the last marked entry has retired.
The reconfiguration controller uses it to wait for the transactions allocated
up to a point in time.

A flow that stops requests before its snapshot must take the snapshot no
earlier than the allocation of the last request that the stop let through,
because an entry allocated after the snapshot is not waited for. The table
counts cycles from the first cycle of the stop (cycle 0).

=====================  ====================  ===========  =========  ===========  =====
stop                   acts on               last pick    allocated  waited from  spare
                                             let through
=====================  ====================  ===========  =========  ===========  =====
``rcfg_grant_refuse``  request in the s3     -4           0          3            3
                       register (cycle 4)
``rcfg_port_req_en``   pick (cycle 1)        -1           3          3            0
``rcfg_arb_hold``      pick (cycle 1)        -1           3          4            1
=====================  ====================  ===========  =========  ===========  =====

The last column but one is the cycle in which the snapshot marks the entries,
or for the epoch switch the first cycle that sees the flipped epoch.

The refusal is sampled with the request in the s3 register and turns its
allocation in the next cycle into the error response, so a cache request
picked in cycle -3 or later is refused. The controller waits two cycles, so
the snapshot marks in cycle 3.

The port hold of a removal stops the pick of the departing socket's ports
only. The controller waits two cycles and takes the snapshot, which marks in
cycle 3. A request of the socket picked in cycle -1 is in the s1, s2 and s3
registers in cycles 0 to 2 and is allocated in cycle 3, so the snapshot
covers it. The controller does not wait for ``amap_busy``, because the other
sockets keep sending during the hold. Their requests can keep the s2 or s3
register full in every cycle under steady load, and the snapshot would then
never be taken. After a flush the REQ buffers must be empty before the hold,
so the last request of the socket is picked in cycle -2 and allocated in
cycle 2.

The epoch switch takes no snapshot. It holds every port, waits one cycle for
the s1 register and then until ``amap_busy`` is low, which covers the s2 and
s3 registers. Every request decoded under the old epoch is allocated by
cycle 3, the flipped epoch is seen from cycle 4, and the hold lasts 4 cycles.

The warm-up and the way disable stop nothing. Their snapshot is taken in the
cycle in which the mode or the enabled ways change. The tracker reads the mode
no earlier than at allocation and the filter reads the enabled ways at lookup,
so an entry allocated after the snapshot already works under the new setting.


Probe filter
------------

Organization
~~~~~~~~~~~~

The filter has 8,192 sets of 16 ways in 4 banks, selected by the two low set
bits. Each way of each bank is a single-port macro of 2,048 words. A word is
the entry (tag, state, owner and sharers) with 7 SECDED check bits:

===========  =========================  ==================================
bits         field                      width at full size
===========  =========================  ==================================
7:0          sharer vector              8
10:8         owner                      3
12:11        state (``PFS_*``)          2
29:13        tag                        17 (``LOCAL_LINE_W`` - log2 sets)
36:30        SECDED check bits          7
===========  =========================  ==================================

The local line address splits into the set (bits 12:0, bank in 1:0, row in
12:2) and the tag (bits 29:13). At the make pnr size the set has 9 bits and
the tag 21.

Pipeline
~~~~~~~~

=====  ================================================================
stage  work
=====  ================================================================
P0     the op enters its bank's queue, and ops of one bank stay in order
P1     RAM access, in which a lookup reads all 16 ways of the set and an
       update writes one way
P2     SECDED correction of the 16 ways, match of the set against the
       pending-allocation table
P3     tag match over all valid ways, free-way or victim choice, result
       to the tracker, and a new allocation enters the pending table
=====  ================================================================

The filter takes lookups on ``trk_pf_*`` and updates on ``trk_pf_upd_*``, one
of each per cycle. Each op enters the queue of its bank, which keeps the ops of
both ports in acceptance order. An update accepted in the same cycle as a
lookup of the same bank is queued first, so the lookup sees it. Each port is
ready while the queue of its own op's bank has room for two ops, so neither
ready depends on the other port's op, and ``pf_bank_room`` gives the banks
with room to the tracker. Each bank queue holds four ops, enough for 0.9
requests per cycle when each request needs one lookup and one update.

Sweep reads come from the reconfiguration controller on their own input
(``rcfg_sw_*``) and enter the bank queue through the lookup port. A waiting
sweep read takes the port in every other cycle if its bank has room, and in
any cycle in which the tracker offers no lookup. It produces no tracker
result.

Each bank performs one access per cycle. Issue in P1 takes at most one lookup
and one update per cycle, from different banks, which carries one request per
cycle and its completion write. A lookup waits in its queue while an older
lookup of the same set is in P2 or P3, and so does an update of that set,
which keeps every way of a set unchanged between a lookup's read and its
victim choice. These are the only stalls, and there is no bypass. Lines with
an active transaction are not looked up by another one, because the chain
holds the later transaction back.

=====================  ===========  ==========================================
op                     port         behaviour
=====================  ===========  ==========================================
``PFOP_LOOKUP``        lookup       returns hit or miss, allocates nothing
``PFOP_LOOKUP_ALLOC``  lookup       on a miss, reserves a free way, or a
                                    victim when ``bie_ev_ok`` is high, or
                                    returns ``PFR_REPLAY``
``PFOP_SWEEP``         sweep        reads a set, and reports at P3 the
                                    valid ways that are disabled, or for a
                                    removal (``rcfg_sw_remove``) those that
                                    list ``rcfg_sw_socket`` (only as owner
                                    while ``rcfg_sw_owned`` is high), with
                                    the tags of all ways (``pf_sw_*_p3``)
``PFOP_UPDATE``        update       writes one way with the given state,
                                    owner and sharers and clears the entry's
                                    pending row, with ``pf_upd_done`` when
                                    the write has passed P1
=====================  ===========  ==========================================

Free way and victim
~~~~~~~~~~~~~~~~~~~

The choice is made in P3 by ``vhn_bie_victim``, which the filter contains. A
way is usable when it is enabled, not reserved in the pending table, and has
no uncorrectable error. Among usable ways the lowest invalid one is taken.
If there is none, the victim is the usable way with the fewest holders (the
owner counts as one holder), the lowest way on a tie. If no way is usable, the
result is ``PFR_REPLAY``.

A victim is taken only when ``bie_ev_ok`` is high and the transaction may
have the room, and otherwise the lookup replays. Eviction room is given out
in the order in which transactions were refused it (``vhn_pf_room``):

* A lookup that wants a victim and is refused enters the room order, and its
  tracker index is reported on ``pf_room_wait``. The tracker does not offer
  its lookup again until the index leaves the order.
* While a unit of room is spare, that is while the units promised are fewer
  than ``bie_ev_free``, the oldest waiting transaction is granted one and
  leaves the order, one per cycle.
* A granted transaction takes a victim at its next lookup that wants one,
  whatever the other lookups do. It keeps its unit through a lookup that
  replays because ``bie_ev_ok`` is low. A lookup that needs no victim (a free
  way, or no usable way) gives the unit back.
* Any other lookup takes a victim only while nobody waits and a unit is
  spare.
* A clear empties the order and drops every grant.

Without an order, fixed eviction and probe latencies let the same
transactions win the room round after round while others wait for thousands
of cycles, and waiting transactions that replay take lookup slots that the
evictions need. Only lookups of requests enter the order, because evictions
never want room. The tag match covers all valid ways, reserved and
disabled ones included, so that an eviction finds its victim in a reserved
way and a lookup finds an entry in a disabled way that has not yet been
swept.

Pending allocations
~~~~~~~~~~~~~~~~~~~

The table (``vhn_pf_pend``) has one row per tracker entry holding the set
and way it reserved.
A row is entered at P3 and cleared once that entry's update has passed P1. A
reserved way is excluded from free-way and victim choice. The entry is
written only at completion, with the exact state its probe answers
established. A victim whose way is written invalid after P3 is released
without an eviction (see `Back-invalidation engine`_). Without that, its
eviction would chain behind the transaction that wrote the way, which can
wait on the waiter's own transaction.

ECC
~~~

Every word is checked in P2. A single-bit error is corrected and counted
(``pf_ecc_cerr``). The corrected value is what the transaction uses, and the
corrected word is written back with the transaction's update of that way. A
double-bit error anywhere in the set raises ``pf_rsp_uerr_p3`` and
``pf_ecc_uerr``. The tracker then probes that transaction by broadcast, and
the reconfiguration controller switches the home to broadcast mode at once.
A way with an uncorrectable error is not chosen as a victim.

Clear
~~~~~

``rcfg_pf_clear`` starts a sweep that writes all ways of one row in all four
banks per cycle, taking 2,048 cycles. ``pf_clear_busy`` is high meanwhile and
no op is issued. The clear runs after reset and at the start of warm-up.

A transaction whose lookup result came before the latest clear writes nothing
with its update, which only clears its pending row, because its entry
describes the filter as it was before the clear. The filter keeps one bit per
tracker index, set by a lookup result and reset by a clear.


Probe-filter use by mode
------------------------

The next-state rule and the directed-mode transitions are given in the
interface specification (section "Probe-filter entries"). The table below
gives the operations each mode uses.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - request
     - broadcast
     - warm-up
     - directed
   * - ``RD_SHARED``, ``RD_EXCL``
     - no lookup, no update
     - ``PFOP_LOOKUP_ALLOC``, broadcast probes, update from the answers
     - ``PFOP_LOOKUP_ALLOC``, probes from the entry, update
   * - ``UPGRADE``
     - no lookup, memory read, data response
     - as ``RD_EXCL``
     - ``PFOP_LOOKUP_ALLOC``, with a grant without data if listed, else as
       ``RD_EXCL``
   * - ``WRITEBACK``, ``EVICT_CLEAN``
     - no lookup
     - ``PFOP_LOOKUP``, socket removed if the entry exists
     - ``PFOP_LOOKUP``, socket removed
   * - ``NC_READ``, ``NC_WRITE``, ``ATOMIC``
     - no lookup
     - ``PFOP_LOOKUP``, broadcast probes, update on a hit
     - ``PFOP_LOOKUP``, probes from the entry, update on a hit
   * - eviction
     - ``PFOP_LOOKUP``, broadcast invalidation, update to invalid
     - as broadcast
     - ``PFOP_LOOKUP``, invalidation of the holders, update to invalid

An eviction is created only in warm-up or directed mode, but it may run after
a switch to broadcast, which is why it has a broadcast form. A lookup that
reports an uncorrectable error is probed by broadcast, and at completion it
only writes invalid into a way it had reserved.

A transaction allocated before the warm-up clear (marked by the warm-up
snapshot) writes no entry after the clear, and its update, if it had reserved
a way, only clears its pending row. Its way may by then hold or be reserved
for another line. The lines it leaves cached are flushed, because the
flush-cache probes wait for the snapshot.


Probe engine
------------

The tracker passes a probe opcode, the system line address and a socket target
vector. The probe engine maps sockets to ports through ``reg_port_socket`` and
holds up to four accepted jobs, taking a flush-cache probe of the
reconfiguration controller ahead of a tracker job. In each cycle the oldest
job that has a target port with room in its egress queue sends its flit on
every such port. A port whose queue is full is served in a later cycle without
holding back the others. A target whose port is gone (``ras_port_gone``) is
counted as answered at once, and a pending bit of a socket whose port goes is
cleared in the same way. Such bits are also recorded per entry and reported
with the completion (``prb_done_lost``), so that the tracker can poison a line
whose listed owner was lost. ``prb_done_dropped`` is the OR of these bits. It
is set whether the socket had gone before the probe was accepted or went while
its answer was owed, because in both cases a target that may hold the line
dirty did not answer. A socket whose ports are all absent (``ras_port_absent``)
is answered for without a bit here, because its link has not come up since
reset or since its removal.

Each entry keeps a 4-bit age that counts ``ras_tick`` while it waits. On
every tick that finds it at or past the probe limit minus one, the entry's
pending sockets are reported on ``prb_timeout_sockets``, except the sockets
with a probe held by a sync flood. A port holds a probe when its egress
queue is stopped by the flood with a flit in it (``egr_prb_held``), or when
a job in the issue window still has the port as a lane while
``sync_flood_req`` is high. The entries do not record which of their probes
have left, so the mask is applied per socket to the OR of all entries, one
gate after the existing reduction. The age runs on, and only the report is
suppressed. A held flit never leaves before reset, so the mask does not
fall while the wait lasts. All lanes that
carry an unexpected acknowledgment in one cycle are counted
(``prb_unexp_count``), and the lowest is logged. The lanes and their headers
are registered before the lowest is chosen, so the report follows the
acknowledgment by two cycles.

Each entry has an 8-bit pending vector. Each ingress lane clears only its own
socket's bit, so eight acknowledgments to one entry land in one cycle. The
engine records which sockets still hold the line after the probe and in what
state, which socket is the owner, and whether dirty data arrived. When the
vector is empty the entry is marked done, and a round-robin pick over the
marked entries reports one of them per cycle on ``prb_done_*``, two cycles
after the pick. An empty target vector completes at once.

Flush-cache probes come from the reconfiguration controller with their own
target vector, carry htag zero, and expect ``RSP_FLUSH_DONE``, which goes to
the controller. Their timeout is kept by the RAS unit, not by the engine.

In broadcast mode, and for a transaction that falls back to broadcast after
an uncorrectable error, the tracker builds the target vector from
``rcfg_bcast_en`` rather than ``SOCKET_EN``. The two differ only while a
socket is removed and its ports are held, and the departing socket is then
left out (see `Reconfiguration controller`_).


Back-invalidation engine
------------------------

A ``PFR_EVICT`` result carries the victim's local line, its way and the
waiting entry (``pf_ev_*_p3``). The engine holds the victim in a queue of
four, asks the address map for its system line address, and asks the tracker
for an eviction-pool entry (``bie_ev_valid``, ``trk_ev_ready``,
``trk_ev_tid``). It records which entry waits for each eviction.
``bie_ev_free`` gives the number of eviction entries not yet claimed by a
queued victim or a running eviction, from which the filter grants room to
waiting transactions. ``bie_ev_ok`` tells the filter that a victim can be
accepted, and is low when the queue is full or no eviction entry is left
unclaimed, so a victim is not taken unless it can be given an entry.

The eviction entry is chained on the victim line like any request. At its turn
it looks the victim up, taking turns with request lookups (see
`Schedulers`_), with a tag match that covers the reserved way. It then
invalidates the holders, writes dirty data to memory, writes the way invalid
and retires. ``trk_ev_retire`` is pulsed in the cycle after the entry is freed,
and on it the engine pulses ``bie_release`` for the
waiting entry, which may then complete and write its reserved way.

An eviction is also released early, when a transaction ahead of it on the
victim line writes the victim's entry invalid, or looks the victim line up and
does not find it. The second case covers a victim written invalid after the
waiter's lookup read it but before the eviction was chained, which the update
alone cannot release. Each entry that has found its line absent, or written
it invalid, keeps a flag until its own update writes the line back, and an
eviction allocated on a line where such an entry is still linked is released
at its allocation. This covers a victim line whose head will not look it up
again, such as a posted write held for its order. In broadcast mode every
chained eviction is released, because the filter is not read and is cleared
before directed mode returns. The eviction entry then leaves
its chain at once (see `Line chains`_), sends nothing and is freed, and the
tracker reports it retired to the engine. Because its entry is not held until
it would have reached the head of its chain, evictions released early cannot
fill the pool while they wait behind transactions that need an eviction
entry themselves.

An update that writes the victim's way invalid after the waiter's P3
releases the eviction also while it is still queued in the engine, because
a transaction that has done its update may hold the victim line for a long
time (a posted write in the order wait) and need not look the line up again.
Such an eviction is dropped from the queue and its waiter is released as
when the eviction retires.

A reverse decode that fails is logged as ``ERR_DECODE``, and the eviction is
handed to the tracker with ``bie_ev_noprobe`` set, because the victim's system
address is unknown. At its turn the eviction entry looks the victim up and
writes the way invalid without sending probes.

The engine watches the update port. A queued victim whose way is written
invalid is dropped when it reaches the head of the queue, and its waiter is
released in the next cycle, unless a retirement takes that cycle, in which
case the drop waits. An update in the cycle in which the victim is handed to
the tracker is compared by the tracker one cycle later, once the eviction is
chained, and releases it as above.

Sweep victims (``rcfg_sv_*``) enter a second queue of four. They are reverse
decoded in cycles in which no miss victim waits for the decode, and are
offered to the tracker on ``bie_sw_*`` for a borrowed general entry. They
have no waiting entry, so nothing is released when they retire. The tracker
takes one eviction per cycle, and an eviction-pool allocation goes first.
A sweep eviction runs like any other. It is chained on its line, looks the
line up, invalidates the holders, writes dirty data to memory and writes the
way invalid. It does not leave its chain early, because nothing waits for it.

An eviction whose lookup names a lost socket as owner gets that socket's probe
answered by the loss (``prb_done_lost``) without data. The tracker then treats
the completion as dirty and poisoned (see `Termination`_), so the eviction
writes the slot to memory with ``m_axi_wuser`` high. This is how the removal
sweep poisons the lines that a lost socket still owns. No socket or memory
read has written the slot at that point, so the data buffer reads it as zero
and the W beat carries zeros (see `Data buffer`_). After an uncorrectable
error has ended directed mode, the same eviction is looked up in broadcast
mode and is poisoned because the lost socket is one of its broadcast targets
(see `Reconfiguration controller`_).


Memory path
-----------

Reads
~~~~~

A read from the tracker is matched against the write buffer in cycle 7. On a
match the newest buffered data is forwarded to the slot. Otherwise the read
enters the AR queue and is presented on AR in cycle 8 with ARID equal to the
tid. R data goes to the
data buffer (``mem_dw_*``), which drops it if socket data has already landed
in the slot. ``mem_mrd_done`` reports the read as landed or dropped, with
poison when RRESP is an error or RUSER is set. R is accepted as fast as the
data buffer takes it.

Write buffer
~~~~~~~~~~~~

The write buffer holds 64 lines in 4 single-port banks of 16, with a line
address, state and poison bit per line in flops. A line is written once
(whole-slot write from the tracker through ``mem_dr_*``, or merged line from
the atomics and I/O unit into a line reserved by ``trk_rsv_*``) and read at
most once for the W beat, so each line costs one write and at most one read.
New lines are steered to a bank that the W read and the forwarding reads leave
free in that cycle, which keeps one line per cycle in each direction.

A whole-slot write is also pushed straight into the AW and W queues, with the
fill data, when no filled line is sent in that cycle or the cycle before, the
queues have room, no sync flood is active and no older write of its address
is on AXI. The line then goes from free to sent without a bank read. This
takes two cycles off the time from fill to free, which must stay below 64
cycles for one line per cycle against 60-cycle write responses. In a
write-back stream the line is busy for 62 cycles. Lines that were held back
are sent from the bank as before, and direct sends resume once they have
drained.

=============  ==============================================================
state          meaning
=============  ==============================================================
free           available
reserved       held for a merge whose data has not arrived
filled         holds a performed write, not yet sent
sent           AW issued, waiting for B
=============  ==============================================================

A newer write of a line that is filled and not yet sent takes a new buffer
line and frees the older one, so that bank steering still applies. A write of
a line that is sent takes a new buffer line, which is not sent until the
older one's B has returned, so at most one write per line is on AXI. A write
of a line that still has a read waiting for AR is held until that read has
issued, because no read may reach DRAM while a write of its line is
buffered. Forwarding always takes the newest line of an address, and at most
two forwarded reads are in flight, so reads that all hit the buffer run at
one in three cycles. ``mem_wr_done`` pulses when a
write has entered the buffer, which is when it is performed. A line is freed
on its B response. Poisoned lines are written with WUSER set.

The buffer holds no line back to combine it with later writes. A filled
line is sent as soon as the AW and W queues and its bank allow, unless an
older write of its address is on AXI, in which case it is sent after that
write's B response. A flush therefore never waits on a parked line, and the
lines it waits for are forced out by the normal send order. The bound
checker of the buffer asserts that such a line is sent within 256 cycles in
which the AXI write queues have room.

The tracker learns when a posted write has reached memory from three
reports, each a cycle after the event:

=======================  ==============================================================
signal                   meaning
=======================  ==============================================================
``mem_wr_done_line``     with ``mem_wr_done``, the buffer line the write entered
``mem_wr_done_moved``    with ``mem_wr_done``, the write replaced an unsent line of its
                         address, whose writes it now carries
``mem_wr_done_from``     the replaced line
``mem_wr_resp_valid``    a B response arrived
``mem_wr_resp_line``     its line (the BID), which completes every write the line carries
=======================  ==============================================================

A replaced line was filled and not sent, and a line with a B response was
sent, so a move and a response never name the same line in one cycle.


Data buffer
-----------

The data buffer holds one 512-bit slot per tracker entry in two banks
selected by the low tid bit. Each bank is a one-write one-read RAM
(``vhn_ram_1r1w``) of ``TRK_N``/2 rows, 64 rows at full size and 16 in the
reduced build. Both sizes are over 4,096 bits, so each bank is built from
eight ``fakeregfile_64x64`` macros side by side with the write mask tied on.
Read data follows an accepted read by ``DBUF_RD_LAT`` = 2 cycles.

===========  ============================================  ========================
bank port    users                                         arbitration
===========  ============================================  ========================
write        ingress data (``ing_dw_*``), memory data      alternate when both wait
             (``mem_dw_*``)
read         egress, memory path, atomics and I/O          round robin
             (``egr_dr_*``, ``mem_dr_*``, ``aio_dr_*``)
===========  ============================================  ========================

A reader never holds up a writer of another row, so memory data can land at
one line per cycle while the egress reads one line per cycle, in whatever
order the tracker frees its slots. Memory data is refused only when socket
data for the same bank wins the write port, and never twice in a row for
one slot, because the two writers then alternate.

The ingress must be told whether its write is taken before its own request
is known, because ``ing_dw_valid`` comes late through the tracker's and the
probe engine's expectation decode. ``dbuf_ing_ready`` is therefore formed
from the memory data as it would stand if the ingress asked, from the
bank's turn flag and from the readers, never from ``ing_dw_valid``.

Each slot has a landed bit, cleared when the entry is allocated and set when
socket data is written. Memory data for a slot whose landed bit is set, or
for the slot that the ingress presents in the same cycle, is dropped and
reported through ``dbuf_mem_wdropped``. This implements the rule that dirty
data from a probe wins over the speculative read, in either arrival order.

A second bit per slot, the filled bit, is cleared on allocation and set by
either writer. A read of a slot whose filled bit is clear returns zeros,
because the row still holds the line of an earlier transaction. The bit is
sampled when the read is accepted and masks the read data as it enters the
output register, so the read latency is unchanged.

The macros do not define the data of a read of a row that is written in the
same cycle, so a read and a write of one row never meet. A read waits while
memory data for its slot is presented and not yet landed, and socket data
waits while a reader presents its slot. A read therefore returns every
write accepted before it, and the memory data is never refused because of
a read. The wrapper's simulation model returns unknown bits for such a read,
and the bound checker asserts that none is accepted.


Atomics and I/O
---------------

Pulled data of a partial write or atomic arrives on ``ing_mw_*``. The unit
reads the entry's fields from the tracker (``aio_query_tid``), reads the old
line from the slot, merges the masked bytes or computes the atomic, and writes
the new line to the reserved write-buffer line (``aio_mwr_*``). The slot keeps
the old line, which is the atomic's response. ``aio_done`` then tells the
tracker that the write is complete. The operands of an atomic are registered
as the old line arrives, and the result is written into the merge entry one
cycle later. An entry therefore lives six cycles, and six entries keep the
pipeline at one line per cycle. The tracker also returns the poison of the old
line and of the pulled data (``trk_aio_poison``), and the merged line is
written with it.

A merge whose requester is lost before its data arrived is sent by the
tracker as a cancelled merge (``trk_mw_cancel_*``), taken only in a cycle
without pulled data. It takes an entry with an empty mask and no operation,
so the old line is written back unchanged into the reserved write-buffer
line, and the tracker completes as usual. This avoids a second way of
releasing a write-buffer reservation.


Egress
------

Each port has a PRB queue of four flits and an RSP queue of two responses,
each with a 6-bit credit counter, which holds the at most 31 credits that a
link may grant per channel. A response with the data bit set reads its slot
from the data buffer on the way out, and the flit leaves when the data
returns. An error response carries a zero line and reads no slot. Each
port sends at most one flit per channel per cycle and only against a credit.
A port out of credits holds only its own queues.
``egr_prb_ready`` and ``egr_rsp_ready`` tell the probe engine and the tracker
which ports can take another flit. Nothing is sent before
``rcfg_home_ready``.

The RSP queue of a port takes a response from each
tracker lane in the same cycle when both are free (``egr_rsp_ready_both``).
The completion lane's response is then placed first. Responses leave a port
in the order they were placed, so the order in which the tracker issued them
is kept per port. Only the completion lane reads data slots, one per cycle,
in the order the responses were accepted.

The queues of a lost port drain without credits, and their flits are
dropped. A data response still reads its slot first, so the slot reads keep
their order. ``egr_credit_wait`` flags a port whose ready probe or response
has no credit, for the credit timeout. While ``sync_flood_req`` is high no
probe leaves, a queued probe does not count toward ``egr_credit_wait``, and
``egr_prb_held`` is high for every port whose probe queue is not empty.


Reconfiguration controller
--------------------------

The controller holds the mode, the enabled ways and sockets, the epoch, the
port holds of a removal, and ``rcfg_home_ready``. After reset it starts the
probe-filter clear and raises ``rcfg_home_ready`` when the clear has
finished. It accepts commands from the register file, refuses those listed
in the interface specification, and runs one flow at a time.

The flow sequencer ``vhn_reconfig`` holds the state listed above and
contains four blocks. The command decoder ``vhn_rcfg_cmd`` applies the
refusal rules, picks the lowest lost socket whose removal is due, and keeps
``rcfg_refused`` and ``rcfg_last_op``. The socket view ``vhn_rcfg_socket``
maps ports to sockets, tracks falling links and the flush answers still
owed, and flags unexpected ``RSP_FLUSH_DONE`` answers. The error reporter
``vhn_rcfg_err`` sends one refusal, link loss or unexpected answer per cycle
to the error log, in that order of priority. The sweep engine
``vhn_rcfg_sweep`` is described below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - flow
     - steps
   * - broadcast
     - Set the mode. Lookups issued from the next cycle use broadcast mode.
   * - warm-up
     - Clear the filter. Set the mode to warm-up and take a snapshot. Wait for
       ``trk_snap_empty``. Send flush-cache probes to the enabled sockets.
       Wait for all ``RSP_FLUSH_DONE`` answers. Set the mode to directed.
   * - way disable
     - Update the enabled ways. In directed mode, when a way was disabled,
       take a snapshot and wait for it. Sweep all sets. Wait until the sweep
       engine, the sweep queue of the back-invalidation engine and the
       borrowed entries are empty.
   * - socket removal
     - Unless the socket's link is down or it was lost, refuse its cache
       requests (``rcfg_grant_refuse``), wait two cycles, take a snapshot
       and wait for it and for any flush answer the socket still owes, and
       send a flush-cache probe to the socket alone. Keep its ports'
       requests enabled until
       ``RSP_FLUSH_DONE`` has arrived (or the socket is lost) and the ports' REQ
       buffers are empty (``ing_req_empty``). Hold the ports
       (``rcfg_port_req_en``) and drop the socket from the broadcast targets
       (``rcfg_bcast_en``). Wait two cycles, so that the snapshot taken
       next marks the last request that the ports had picked before the
       hold, and wait for the snapshot. In directed mode, or for a socket
       lost in directed mode, sweep all sets and evict each entry that lists
       the socket. Clear the socket's enable and broadcast target and the
       refusal, and release the ports, whose waiting and later requests then
       get error responses.
   * - epoch switch
     - Wait for ``trk_flip_ok``, so that no posted write of the previous
       epoch is left unperformed. Raise ``rcfg_arb_hold``. Wait for
       ``amap_busy`` to fall. Flip the epoch, which the tracker treats as a
       fence for all sources. Release the arbiter.

The flows run in the states below. The broadcast command and a socket add
take effect from ``ST_IDLE`` without leaving it.

==============  ================================================================
flow            states of ``vhn_reconfig``
==============  ================================================================
reset           ``ST_INIT``, ``ST_INIT_WAIT``
warm-up         ``ST_WARM_CLEAR``, ``ST_WARM_SNAP``, ``ST_WARM_PREP``,
                ``ST_WARM_FLUSH``, ``ST_WARM_WAIT``
way disable     ``ST_WAYS_SNAP``, ``ST_WAYS_SWEEP``
socket removal  ``ST_RM_GATE``, ``ST_RM_DRAIN``, ``ST_RM_FLUSH`` and ``ST_RM_DONE``
                for the flush, then ``ST_RM_HOLD``, ``ST_RM_SNAP`` and, when
                the filter is swept, ``ST_RM_SWEEP``
epoch switch    ``ST_EPOCH_WAIT``, ``ST_EPOCH_HOLD``
==============  ================================================================

The sweep engine (``vhn_rcfg_sweep``) reads one set at a time. It holds the
P3 report of the set, hands the victims to the back-invalidation engine one
per cycle, lowest way first, and reads the next set when the last victim has
been taken. A read costs four to six cycles from acceptance to the next
read, so a sweep of a filter with few entries in the disabled ways takes
about 46,000 cycles at the shipped size.

A double-bit ECC error (``pf_ecc_uerr``) sets broadcast mode at once and ends
a warm-up or a sweep, except the removal sweep of a socket lost in directed
mode (below). A sweep that ends this way reads no further set, and the
victims already taken still run. A sweep read that finds the error logs the
set with a zero tag, because the line is not known.

Broadcast targets come from ``rcfg_bcast_en``, which equals
``rcfg_socket_en`` except that it drops the departing socket when its ports
are held. The alternative, a flow that waits for every transaction allocated
before its end, cannot finish while other ports keep sending requests,
because every new transaction would still take the socket as a target.
Dropping the socket at the hold is safe because by then it holds no line of
this home, or it is lost and a probe to it would only be counted as
answered. Every transaction that chose its targets before the hold was
allocated before it and is waited for by the snapshot, and no probe reaches
the socket once ``BUSY`` clears.

A line granted to a socket after its flush-cache probe arrived need not be
flushed. In broadcast mode nothing records it, and in directed mode only the
filter does, which an uncorrectable error can take out of use before the sweep
reaches the line. The controller therefore refuses the socket's ``RD_SHARED``,
``RD_EXCL`` and ``UPGRADE`` from the start of every removal with a flush, and
sends the probe only when the snapshot taken after the refusal has drained.
Every grant made before the refusal has then had its ``RSP_COMP_ACK``, and the
line is in the socket's cache before the probe leaves. The tracker answers a
refused request as one from a disabled socket, by masking ``rcfg_socket_en``
for the allocation stage when the request in the s3 register is a cache
request. Write-backs and clean evictions pass, because the flush needs them. A
second flush after the first answer was not chosen, because a request that
crosses the first answer on the link could again be granted after the second
probe. A flush answer owed from an aborted warm-up covers only the lines held
when that probe arrived. The removal waits for it and then sends its own
probe.

An uncorrectable error during a removal in directed mode switches to
broadcast mode. After a flush the socket holds no line of this home, so the
sweep ends and nothing is lost. A socket lost in directed mode may still own
lines that only the filter records, so its sweep goes on. The controller
keeps one bit per socket (``lost_directed_q``) for a loss taken while the
mode was directed, and while such a socket is removed with the mode no
longer directed (``rescue_q``, from the hold of its ports to the end of the
sweep):

* the sweep is started, or is not stopped, and reads every set,
* ``rcfg_arb_hold`` is high, so no request is picked,
* the socket is added back to ``rcfg_bcast_en``, and
* ``rcfg_sw_owned`` limits the sweep's report to entries that the socket
  owns (``PFS_EM`` or ``PFS_O``).

A sweep eviction looked up in broadcast mode probes every broadcast target.
The lost socket among them is answered by its loss, which makes the
eviction poisoned (``prb_done_dropped``) unless another socket gives dirty
data, so the line is written to memory with ``m_axi_wuser`` high. A sharer
entry is not reported, because a clean line would be poisoned for nothing.
A set with the error still reports its readable ways, because the ECC
decode marks only the failing way invalid. The failing way itself is left
to the fatal error.

The hold and the broadcast target work together. Without the target, a read of
a line in a set not yet swept would be probed by broadcast without the held
socket and would return stale memory with good status. With the target alone,
every transaction allocated until the sweep ends would be poisoned, whether
the socket owned its line or not. With both, only the transactions already in
the tracker at the error can be poisoned, and only when they probe. The hold
lasts for the rest of the sweep, whose length is given above.

A socket is lost when the link of a port mapped to it falls, or when the RAS
unit reports it (``ras_lost_valid`` with ``ras_lost_socket``). The loss is
kept in a pending vector until a removal without flush of that socket
starts, which happens as soon as the controller is idle, ahead of any
command. While a loss is pending the controller reads busy and refuses
commands. A loss during warm-up also ends the warm-up in broadcast mode.


Sweep borrow under load
~~~~~~~~~~~~~~~~~~~~~~~

A sweep eviction runs in a general tracker entry that the sweep borrows
(see `Entries and pools`_). Every borrowed entry is held until the sweep
ends and is reused as soon as its eviction retires, so a sweep that holds
one entry always progresses at the rate at which its evictions retire. Only
a new borrow competes with the ingress, which under full load keeps the
general pool at no free entry or one.

Turns in alternate cycles do not bound that competition. When entries free
one at a time, each freed entry that arrives in an ingress cycle is picked
before the sweep can take it, and entries whose lives are equal keep
freeing in the same cycle parity. A freed entry is also often the only free
one, and so the lowest, which is why the sweep leaves the lowest free entry
only to a request that is already in cycle 3.

A sweep eviction that has waited ``SWEEP_WAIT`` = 8 cycles for a new borrow,
below the borrow limit and with no held entry free, therefore goes ahead of
the ingress in every cycle, also in cycles in which the eviction pool takes
the allocation fields, until it is taken. The ingress then picks only while
the room exceeds its picks in flight by two.

A waited borrow that always went first would take every entry that frees
while requests wait. Under a memory that takes one read in 8 cycles an entry
frees about once in 8 cycles, so no request would be accepted until the
sweep reached its borrow limit. A new borrow made in a cycle in which
``trk_gen_ok`` is low therefore sets ``ingress_owed_q``. While it is set the
sweep does not go first and borrows only room beyond the pick that the
ingress may still make. It clears in the cycle after ``trk_gen_ok`` is
asserted, whether or not the ingress picks. While both sides wait, freed
room thus alternates between them.

A request that waits for general room loses at most one unit of room to a
new borrow before ``trk_gen_ok`` is asserted again. Without a sweep the
first unit of room that frees is offered to the ingress, and with one it is
the second at the latest. Cycles in which the eviction pool takes the
allocation fields while a waited borrow goes first come on top, because the
ingress is refused in them. Held entries never return to the general pool
while the sweep runs, so they take no part. The rule is asserted in the
tracker checker (``a_sweep_share``) and proved on the allocation unit (B4 and
B5 in the formal verification document).

While no borrow is owed to the ingress, the bound on the sweep's wait
follows from the room count (T8 in the formal verification document):

* In the cycle in which an entry of the sweep's range that the sweep does
  not hold is free after its retirement, the free general entries outnumber
  the picks in cycles 2 and 3 by at least one. The highest of them is in the
  range, and it is not the entry left to a request in cycle 3, so the sweep
  has a candidate in the next cycle.
* In that next cycle the room exceeds the ingress pick of the cycle by at
  least one, because the retirement has not yet been counted when the
  ingress decided.
* The eviction is taken then, or in the first later cycle in which the
  eviction pool leaves the allocation fields free. Until then the ingress
  cannot use the last unit of room, and requests take the lowest entries,
  so both conditions persist.

Below the borrow limit at least one entry of the range is not held. If it
is busy it retires within the longest life R of an entry (interface
specification, Timeouts), and if it is free it is either borrowed at once
or taken by a request within 3 cycles and then retires. A sweep eviction
that waits for a new borrow therefore gets an entry within 8 + R + 3
cycles, not counting the cycles in which the eviction pool takes the
allocation fields. A borrow owed to the ingress does not lengthen this
wait. Only a new borrow sets ``ingress_owed_q``, after which the sweep holds
an entry until it ends, and a sweep eviction that waits while the sweep
holds an entry is given that entry once its eviction retires, within R
cycles. Between sweeps any retirement or returned entry raises
``trk_gen_ok`` and clears the flag. The event form of the bound (after 8
cycles of waiting, an entry of the range freed while no borrow is owed to
the ingress means an entry in the next free cycle) is asserted in the
tracker checker (``a_sweep_borrow_wait``). Both forms are proved on the
allocation unit alone, the cycle form with entries that live at most 6
cycles, where 8 + R + 3 is exact (B2 and B3 in the formal verification
document). At the shipped size the composition with R is argued here, as
the retirement bound itself is.


RAS
---

The RAS unit collects error events from the tracker, probe filter, memory
path, probe engine, back-invalidation engine and reconfiguration controller,
and its own timeouts. It holds the first error (code, address field, port,
tracker index, fatal bit) until software clears it, lets a fatal error
replace a non-fatal one, sets an overflow bit for every error it does not
keep, and counts all errors, corrected ECC errors and each code in
saturating 16-bit counters. The tracker and the probe engine give the number
of unexpected responses of each cycle (``trk_unexp_count``,
``prb_unexp_count``) beside the one they log, so several in one cycle are
all counted. The reconfiguration controller does the same for unexpected
``RSP_FLUSH_DONE`` answers (``rcfg_unexp_count``), because it reports one
port per cycle and an answer on a port whose report is still pending is
merged into that report. Its count is delayed by two cycles, so that it
reaches the RAS unit with the first report of its cycle. The unit drives ``irq_error`` and, on a fatal error with the
enable set, ``sync_flood_req`` until reset. Fatal codes are
``ERR_PF_UNCORRECTED``, ``ERR_PROBE_TIMEOUT``, and ``ERR_LINK_DOWN`` outside
directed mode.

``ras_port_lost`` is the per-port loss state. A port leaves reset absent
(``absent_q``), and stays absent until its ``link_up`` is first sampled high.
It becomes lost when its ``link_up`` falls while its socket is enabled, or
when its socket times out, and stays lost until its socket is no longer
enabled. It is then absent while its link stays down, as is a port of a
disabled socket whose link falls. ``ras_port_lost`` is high for lost and for
absent ports. Ingress and egress read it directly, so the flits of an absent
port are dropped as a lost port's are, and the reconfiguration controller
ends a flush wait on it. The probe engine and the tracker read
``ras_port_gone``, which follows for a lost port once its RSP buffer has
passed on what it held, and is high for an absent port. The probe engine
also reads ``ras_port_absent``, and counts a target whose ports are all
absent as answered with state I without recording it in
``prb_done_lost``, so such a target poisons nothing. The reconfiguration controller sees a
falling ``link_up`` itself. A socket that times out while enabled is named to
it once on ``ras_lost_valid`` and ``ras_lost_socket``, one socket per cycle,
for the removal.

``vhn_ras_timer`` divides the clock into the shared tick and keeps a 4-bit age
for each tracker entry that waits on its requester (``trk_sock_wait``, pulled
data or ``RSP_COMP_ACK``) and for each port whose egress waits on a credit
(``egr_credit_wait``). It keeps one more age for each socket that owes
``RSP_FLUSH_DONE`` (``rcfg_flush_wait``, set by the controller when the probe
engine takes the flush-cache probe). It counts a coarse tick that pulses once
every 256 shared ticks, against the probe limit. The coarse tick does not
reach the flush ages while ``sync_flood_req`` is high, because a flushing
socket waits for write-backs that the flood can hold. Probe ages are kept in
the probe engine. Every age saturates at 15 and expires on a tick at which it is
at or past its limit minus one, so a limit lowered below an age in progress
still ends its wait. An expired age names a port or a socket, and each
port of that socket is logged as ``ERR_PROBE_TIMEOUT``, one per cycle through
a pending vector.

Termination
~~~~~~~~~~~

The tracker gives each entry the loss state of its requester's port. An
entry in the acknowledgment wait takes the loss as its ``RSP_COMP_ACK``. An
entry in the pull wait takes it as a cancelled ``RSP_WR_DATA``, as follows.

* A write-back writes its line poisoned, because the dirty data went with
  the socket, when its socket may still have held the data. That is when it
  was looked up outside directed mode or after an uncorrectable error, or
  when its directed lookup named the socket as owner (``wb_owned``). A
  write-back whose directed lookup did not name it had already given its
  data to a probe, which wrote it, so it writes nothing (design review R82).
* A full-line write writes back the dirty data that its probes collected.
  Without such data it writes the line poisoned when its probe completion
  was poisoned for a lost owner or an unanswered lost target, because its own
  probe of the lost socket may have been the only copy (design review R66),
  and otherwise skips its memory write.
* A merge asks for a cancelled merge.

The pull wait of a merge closes in the cycle after the loss,
and the entry keeps the cancel it owes in ``cancel_due_q`` until the atomics
unit takes it. That unit takes one cancel per cycle, and only while it has a
free entry and no pulled data. Several merges of one lost port can
therefore owe their cancels for many cycles. They wait on the atomics unit,
which drains at its fixed rate, and not on the socket, and their ages in the
RAS unit are cleared. An entry whose requester is lost with
dirty data collected, or with a completion poisoned for a lost owner, and
its memory-write step not yet passed writes the data back. A poisoned
``RD_SHARED`` or ``NC_READ`` is the exception (``op_read_kept``). It keeps
the outcome's decision, as for a live requester, so it writes nothing when
a probed socket kept the line in E, M or O (design review R100). Responses
to the lost port are dropped by egress, so an entry never waits for a
credit of a lost port.

An entry granted M from such data makes no memory write, because the
requester takes the line. Its response can still be dropped by egress if the
requester is lost after the response issue. The acknowledgment wait
therefore sends an entry whose requester is lost, and which was granted M
from dirty or poisoned probe data without a memory write, back to the
memory-write step (``late_mwr_q`` set, see the upgrade below). When the
response did reach the socket, the write is harmless, because that copy went
with the socket. In directed mode the removal then poisons the line, and in
the other modes the loss is fatal.

A probe completion whose lost sockets include the owner named by the lookup
(``q_poison`` in ``vhn_trk_result``), with no dirty data from another
socket, marks the entry's data poisoned. The completion is treated as dirty
for the memory-write decision, so a read that leaves nobody as owner writes
the memory line back poisoned. An entry looked up in broadcast or warm-up
mode has no listed owner, and is poisoned in the same way when
``prb_done_dropped`` is set, that is, when a target was answered by its
loss. So is an entry whose lookup reported an uncorrectable error. The
result stage keeps one bit per entry for this (``look_uerr_q``), written by
every lookup result, because ``bcast`` of the entry must keep its meaning
for the probe counters.

An ``UPGRADE`` looked up outside directed mode, or after an uncorrectable
error, reads memory, because the requester's copy cannot be confirmed. If
its requester is lost by the time the data step ends, the entry writes the
line back, poisoned unless dirty data arrived, because the requester may
have held it in O. A loss after the data step and before ``RSP_COMP_ACK``
is caught in the acknowledgment wait. The entry then goes back to the
memory-write step (``late_mwr_q`` set) and, once the write is done, goes on
past the response and acknowledgment steps it has already passed.

Under sync flood the write buffer stops sending lines to the AW and W
queues. A count of accepted addresses less accepted data beats decides what
may still be presented: an address whose data went first, and data whose
address was accepted, besides a transfer already presented. The probe
queues in egress stop.


Registers
---------

The register file decodes APB accesses in the setup phase, so that PRDATA,
PSLVERR and PREADY leave flops. It holds ``CTRL``, ``PORT_SOCKET``,
``TIMEOUT``, ``PERF_CTRL`` and both address-map copies, refuses writes to the
copy that ``rcfg_epoch`` selects, and turns a ``CMD`` write into a one-cycle
``reg_cmd_valid`` with the opcode and argument. ``ERR_CLEAR`` becomes a
one-cycle ``reg_err_clear`` and ``PERF_CTRL.CLEAR`` a one-cycle
``reg_perf_clear``. These pulses are registered, so the units act on them
a cycle after the write is performed. A write to ``CMD``, ``ERR_CLEAR`` or
``PERF_CTRL`` is therefore performed in a wait state (``wait_q``), and the
pulse is high in the last access-phase cycle, which lets a read set up in
the next cycle see the command decided and the clear done. Handing the
command over combinationally instead would put PWDATA and the write decode
in front of the controller's decision. Status fields are read directly from
the reconfiguration controller and the RAS unit.

The performance counters are kept in ``vhn_perf`` beside the register file.
Every event is taken into a flop in the cycle in which it occurs, and the
counters add these registered increments one cycle later. The probe targets
are counted before their flop, so that the 48-bit add has the second cycle to
itself. Apart from that count of eight bits, no path of the unit that raises
the event grows. Most events are existing signals at the
top (``ing_req_valid_s1`` with the opcode, ``trk_prb_valid``,
``pf_rsp_valid_p3``, ``bie_ev_valid``, ``dbuf_mem_wdropped``, the AR and AW
handshakes, ``trk_gen_ok``). Three units have one output each for events
that are internal to them: ``ing_req_stall`` (a REQ buffer holds a request
and none is picked), ``trk_prb_bcast`` (the picked probe job belongs to a
transaction issued outside directed mode) and ``mem_perf_event`` (a write
that supersedes an unsent write-buffer line, and a forwarded read). The
register file presents the counter index and half in the setup phase, and
``vhn_perf`` returns the selected half through a 21-way multiplexer. A read
of a low half loads a 16-bit holding register with the high half of the same
counter in that cycle.

Each copy of the address map is driven on ``reg_amap_cfg`` as
``AMAP_CFG_W`` bits, copy 0 in the low half. Range i occupies bits
``i*RANGE_CFG_W`` upward and MMIO range j bits ``4*RANGE_CFG_W +
j*MMIO_CFG_W`` upward, with the register fields placed as follows.

================  ==========================  ==========================
bus field         bits within the range       register field
================  ==========================  ==========================
``RCFG_EN``       0                           range CTRL bit 0
``RCFG_WAYS``     2:1                         range CTRL bits 2:1
``RCFG_GRAN``     5:3                         range CTRL bits 5:3
``RCFG_INDEX``    8:6                         range CTRL bits 8:6
``RCFG_BASE``     28:9                        range BASE bits 19:0
``RCFG_LIMIT``    48:29                       range LIMIT bits 19:0
``RCFG_LOCAL``    58:49                       range LOCAL bits 9:0
``MCFG_EN``       0                           MMIO BASE bit 31
``MCFG_BASE``     20:1                        MMIO BASE bits 19:0
``MCFG_LIMIT``    40:21                       MMIO LIMIT bits 19:0
================  ==========================  ==========================


Deadlock freedom
----------------

A transaction waits only for the following:

* the transaction ahead of it on its line,
* a probe-filter bank, which serves its queue in order,
* an eviction, when its lookup chose a victim,
* probe answers, pulled data and ``RSP_COMP_ACK`` from sockets, which answer
  without waiting for a REQ credit or for their own requests,
* memory read data and write responses, which the DDR5 controller always
  returns,
* a write-buffer line, which frees on a write response,
* its turn in the posted-write order, which names only older posted writes
  and barriers of its source,
* a write response, for a posted write and a flush, and
* room in an egress queue, which frees as the socket returns credits.

Responses do not wait. An acknowledgment only clears a bit, and data goes to a
slot or write-buffer line reserved before the data was asked for. A general
entry does not wait for a request that has not been allocated, and a socket's
probe answer does not need its write-back to be allocated, so the general pool
always drains. Write-backs may also use their own pool, and evictions have
their own, so neither can be starved by reads.

Two waits could close a cycle, and both are broken by rule:

* An eviction waits for the transactions ahead of it on the victim line. A
  transaction on a line that has an entry hits, needs no eviction of its own,
  and finishes. If one of them writes the victim's entry invalid (a clean-up
  by a write-back, a non-coherent write or an atomic), a later transaction on
  the victim line could miss, need the reserved way and replay forever. The
  eviction is therefore released as soon as the victim's entry is invalid,
  that is on the invalidating update or on a lookup of the victim line that
  misses. A victim whose way was written while the waiter's lookup was in P2
  or P3 is never chosen (the lookup replays), so every invalidating update
  that the eviction needs comes after the waiter's P3 and releases it.
* A posted write in the order wait would otherwise hold its line, and an
  eviction chained behind it, while its predecessor waits on a transaction
  that waits for that eviction (a read T of line N, then posted writes P1 to
  N and P2 to V from one source and stream, and T's lookup picks V as its
  victim). A posted write therefore does its lookup, probes and probe-filter
  update before its order wait, and only its reservation, pull and write wait
  for the order. Its update writes V invalid, which releases the eviction, or
  it found V absent, and an eviction allocated later on V is released at its
  allocation. The eviction is counted as done once its victim's way is
  invalid. In broadcast mode the posted write writes no entry, and the
  eviction is released because the mode is broadcast. A held write reserves
  no write-buffer line, so waiting writes cannot fill the buffer.

A lookup that replays because every usable way of its set is reserved waits
for a reservation to clear. Reservations belong to transactions that wait
only for evictions, probes and memory, so they clear.

A transaction in the room order waits for a unit of eviction room. Units
come back as evictions retire or are released, and evictions never enter
the order, so they run. Every unit that is free and not promised goes to
the head of the order within a cycle, and a granted transaction is offered
to the lookup port like any other, so the order moves. A granted unit is
held only until the transaction's next lookup, which takes a victim, needs
none, or replays while ``bie_ev_ok`` is low, which it is only while the
engine's queue or pool is full and therefore draining. A transaction that
leaves for broadcast probes after a switch to broadcast mode does no further
lookup and can stay in the order, but no lookup wants room until the
warm-up clear, which empties the order. Eviction entries and borrowed sweep
entries are never held back by ``pf_room_wait``.

The filter schedulers offer only ops whose bank has room. A bank queue
drains at least one op in three cycles (the same-set wait), so every bank
has room again within a few cycles. The sweep and the other entries take
turns, and so do eviction-pool lookups and request lookups. A class head
whose bank has no room is owed that bank's next room, so an op that other
ops would refill its bank ahead of is not passed over, and it is taken
within the limits given under `Schedulers`_.

The way-disable sweep borrows general entries only as they free, up to 32,
and returns them when it ends. Normal evictions keep all 20
eviction entries, so the sweep and normal back-invalidation cannot starve
each other, and request acceptance is not stopped. A sweep eviction waits
only for the transactions ahead of it on its line, which hit the entry in
the disabled way or allocate an enabled way, and nothing waits for a sweep
eviction except later transactions on its line, so it adds no cycle. Its
share of the filter ports cannot be taken by requests, and the requests'
share cannot be taken by the sweep. Because the two classes keep separate
round-robin pointers, a sweep pick never moves the pointer of the other
entries.


Timing
------

Every unit is built for 2,500 ps at the slow corner with 100 ps of each
setup check held back. The paths below are the longest by construction, and
each is cut as given.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - path
     - how it is kept inside the period
   * - ingress data lane to the probe engine's and tracker's response match
     - The lane valid is formed from the output register and the
       destination's ready alone (see `Ingress`_). The expectation decode
       gates only the slot write.
   * - probe engine, unexpected acknowledgments
     - The lanes are registered before the reported lane is chosen, and the
       headers are captured on every acknowledgment, so the capture does
       not wait for the entry match.
   * - tracker response lanes into the egress
     - Acceptance is decoded per port and per queue entry from the lane
       valid and port, without an index into the ready vector.
   * - atomic result
     - The 64-bit add and compare run in a stage of their own between
       the arrival of the old line and the head of the merge entries.
   * - ingress data lane into the data buffer
     - The data buffer tells the ingress whether its write would win the
       bank before the ingress request is known.

Registers are cleared by the released reset of ``vhn_rst_sync`` through a
tree that is built only during placement, because the floorplan removes the
buffers of synthesis. The clear pins are therefore left out of timing until
clock tree synthesis, and a hook of the layout flow (``syn/reset_timing.tcl``)
restores their recovery and removal checks before the tree is built, so the
tree, the repair steps, routing and the final report all time them.


Layout
------

The layout flow takes the reduced build of the interface specification (Clock,
reset and build parameters). Synthesis keeps the units listed in ``PNR_UNITS``
of the Makefile as modules of their own, and the router keeps them too, so the
netlist can be proved against the RTL unit by unit. The floorplan is square,
40% of the core is filled with cells, and placement runs at a density of 0.55.
The RAM macros are placed with a halo of 2 um. Timing is signed off at two
corners, WC (the slow libraries) and BC (the fast libraries), from the
extracted routes.

After extraction, ``syn/signoff.tcl`` writes one line per check to
``6_signoff.rpt``, and ``make pnr`` fails unless every line passes. A check
that finds no path fails, because it could not run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - check, at each corner
     - passes when
   * - setup and hold
     - the worst slack is not negative
   * - setup and hold of the paths from the inputs and to the outputs
     - the worst slack against the port budget of the interface
       specification (Port timing) is not negative
   * - recovery and removal of the clear pins
     - the worst slack is not negative
   * - unrouted nets
     - every signal net with two or more pins carries wire
   * - design rules
     - the routed database has no violation when checked again apart from
       the router's own report

The routed netlist is then proved equal to the RTL in two steps. The
synthesized netlist is proved against the RTL unit by unit, and the routed
netlist against the synthesized one, flat and register by register, because
the router adds ports to the units where it moves buffers across their
borders. A check counts as passed only when the checker decides that the two
are equal.


RAMs
----

=======================  ============  ======================  ==========  =====  ===================
RAM                      organization  ports                   bits each   count  built as
=======================  ============  ======================  ==========  =====  ===================
probe-filter way         2,048 x 37    single                  75,776      64     one 2,048 x 39 macro
data-buffer bank         64 x 512      one read, one write     32,768      2      eight 64 x 64 macros
write-buffer bank        16 x 512      single                  8,192       4      two 64 x 256 macros
RSP line buffer          7 x 576       one read, one write     4,032       8      flops
=======================  ============  ======================  ==========  =====  ===================

The REQ buffers, RSP header buffers, egress queues, tracker state,
pending-allocation table and write-buffer tags are flops as well. In the
reduced build of make pnr a probe-filter way of a bank is 128 words of 41
bits, built as one 128 x 64 macro (64 in all). A data-buffer bank is 16
words there, still built from eight 64 x 64 macros (16 in all), and the
write-buffer banks fall to 4,096 bits or less and are built from flops.


Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - target
     - how it is met
   * - idle miss in 8 cycles
     - the request pipeline above raises ``m_axi_arvalid`` in cycle 8
   * - 0.9 requests per cycle, directed, 4 sockets, uncached reads, 60-cycle
       memory
     - one allocation, one lookup and one AXI read per cycle. An entry lives
       about 60 cycles of memory latency plus the pipeline, the response and
       the completion acknowledgment and its probe-filter write, up to 115
       cycles, which 104 general entries cover at 0.9 per cycle.
   * - write bandwidth of one line per cycle
     - A write-back needs a pull and a done, which the tracker sends on its
       two response lanes in the same cycle. 64 write-buffer lines in 4
       banks, each busy for 62 cycles from fill to free against 60 cycles of
       write response when it is sent straight from the fill.
   * - directed probes at most 10% of broadcast on an 80% private mix
     - no probe for a line that only the requester holds or that nobody holds
   * - 8 ways disabled within 300,000 cycles under load
     - 8,192 sweep reads of four to six cycles each, and up to 65,536
       evictions. Sweep evictions have half of both filter ports, one lookup
       and one update each, so at most 0.5 per cycle. With 32 borrowed entries
       and about 55 cycles per eviction the entries allow 0.58 per cycle. The
       sweep therefore needs at least about 131,000 cycles for the evictions,
       and more where the reads of sets that hold few victims are not hidden
       behind them. The measured time is given with the results in the README.
   * - no acceptance stall over 64 cycles
     - acceptance is not stopped. On a full filter each miss needs eviction
       room. Its first lookup is refused and enters the room order, a second
       lookup takes the victim once room is granted, and the eviction needs a
       lookup of its own, so a request costs three lookups and two updates.
       The requests' half of the ports then carries about 0.17 requests per
       cycle, a request about every 6 cycles. Their 20 eviction entries at
       about 55 cycles each allow 0.36 evictions per cycle, which is more
       than that. Waiting requests take no lookup slots, and every bank keeps
       taking ops while the sweep keeps one bank full, so completions are
       spread out and not bunched. While the sweep builds up its 32 entries
       it takes freed general room only in every other cycle, so the ingress
       keeps picking. Eviction lookups take every other turn of the
       requests' half, more than the one in three that they need, so an
       eviction does not wait for a turn of the pointer over all waiting
       requests. The measured gaps
       are given with the results in the README.
