Design review
=============

The plan was reviewed before design work by working concrete cases through
it: operations meeting on the same state, full queues, errors and resets in
mid-operation, and the budgets. Each row is a case that broke the plan as
first written, with the change that the design now carries. Rows R1 to R13
were found on the architecture, rows R14 to R19 on the plan once the
protocol rules had been added, rows R20 and R21 on the two-port probe
filter and the early release of evictions, rows R22 to R25 while the
posted-write order and the epoch fence were designed, R26 by the tests of
the protocol model's cases, rows R27 to R31 by the protocol and pipeline
models (see the protocol model check), rows R32 to R41 while the RAS unit
was built, rows R42 to R47 on the design of the way-disable sweep and
of socket removal, rows R48 and R49 on the flush-cache answer and on the
refusal of a departing socket's cache requests, rows R50 to R53 on poison
for a socket lost outside directed mode or beside an uncorrectable error,
row R54 by a test of a lost writer, row R55 by the random loss test, row
R56 on the sweep that R53 now continues after the error, rows R57 to R60,
R63 to R74 and R77 to R82 by the random loss stress and its tests, row R61
by a proof of the probe-filter port schedulers, row R62 by a test of a
socket lost during a way-disable sweep, row R75 by the induction proof of
the lookup scheduler, row R76 by a test of a socket lost in warm-up
with atomics pending, row R83 by the memory check of ``sync_flood_off``
on the coverage build, row R84 by a reading of the interface
specification against the RTL, rows R85 and R86 by a test of sweeps
under a full tracker and the proof of the sweep's borrow wait, row
R87 by a review of the reference model's rules after a loss against the
interface specification, row R88 by a test of socket removal under
full load from the other sockets, rows R89 to R94 by further
seeds of the loss stress, rows R97 to R100 by its seeds from 201 on, rows
R101 to R104 by its seeds from 301 on in the coverage build, rows
R105 and R106 by ``stress_ras_1`` on the coverage build and by seeds of
the loss stress, rows R107 and R108 by a review of the reference model's
rules after a loss against the interface specification, row R109 by
further seeds of the loss stress, rows R112 to R115 by a reading of the
RTL against the interface specification, rows R119 and R120 by seeds
of the loss stress from 201 on, rows R121 to R123 by a trace of the
seeds that still failed after those fixes, row R124 by a test of a sync
flood that held probes, row R125 by a measurement of throughput with the
tracker's entries freed out of order, row R126 by a test of the unlisted
bits of a register, row R127 by a measurement of the way-disable sweep
under a memory that takes one read in 8 cycles, rows R128 to R130 by
tests of sequences that the interface specification allows and that a
bound checker stopped, row R131 by a trace of a seed of the loss
stress on the coverage build, and rows R132 to R136 by traces of the
seeds of the loss stress that failed in one of the two simulators.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 35 15

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - A miss reserves the victim's way. The victim's eviction then looks the
       victim up, the reservation hides the way from the tag match, nothing is
       invalidated, and the owner keeps an M copy with no entry.
     - high
     - A reservation excludes the way from free-way and victim choice only.
       The tag match covers every valid way.
     - ``pf_evict`` (a reserved way still matches), ``evict_full_set``
   * - R2
     - An O owner writes back while a read shared probes the line. The owner
       answers with the data, the reader gets it in S, the pulled write-back
       is cancelled, and memory never receives the dirty data.
     - high
     - A probe that finds a pending write-back is answered as state I with
       data. The probing transaction writes the data to memory unless its
       requester is granted M, and removes the socket from the entry.
     - ``wb_cross`` (read shared, read exclusive and non-coherent read crossing a held write-back)
   * - R3
     - An upgrade chained behind a read exclusive that invalidated its copy
       reaches the head with no memory read and no data to return.
     - high
     - In directed mode an upgrade whose requester is no longer listed reads
       memory and completes as a read exclusive. In broadcast and warm-up
       modes an upgrade always reads memory and returns data.
     - ``upgrade_chain`` in broadcast and directed modes
   * - R4
     - An atomic's pulled operands and the old line share one data slot, so
       one overwrites the other and the response loses the old value.
     - high
     - Partial writes and atomics pull only when the old line is in the slot
       and a write-buffer line is reserved. The result goes to the write
       buffer, and the slot keeps the old line as the response.
     - ``atomics`` (uncached, after a store by another socket, back to back on one line), ``nc``
   * - R5
     - Two writes of one line are on AXI at once with different IDs. The
       memory completes the younger first and keeps the older data.
     - high
     - At most one write per line is on AXI. A newer write waits for the
       older one's B response, and reads forward the newest buffered data.
     - ``axi_reorder``
   * - R6
     - A departing socket has a write-back queued behind an atomic. The home
       stops taking its requests before the flush, so the write-back is never
       pulled, flush done never comes, and the dirty line is lost.
     - high
     - The departing socket's requests are accepted until flush done has
       arrived and its REQ buffer is empty. Later requests get error
       responses.
     - not yet covered: socket removal is not built
   * - R7
     - A double-bit error in the tag of a live entry in directed mode. The way
       is written invalid, the line is cached with no entry, and a later read
       gets stale data and makes a second writer.
     - high
     - The home switches to broadcast at once (a warm-up ends in broadcast)
       and returns to directed mode only through warm-up. Logged as fatal,
       sync flood if enabled.
     - ``pf_ecc`` (detection in the probe filter), ``pf_double_error_directed``
       and ``pf_double_error_warmup`` (two tag bits of a live entry flipped in
       the filter's RAM model, then the switch to broadcast, the error log
       and reads of the lost line)
   * - R8
     - A socket's link goes down during warm-up before it answers flush done.
       Its answer is counted and the home enters directed mode while that
       socket's dirty lines have no entries.
     - high
     - Warm-up ends in broadcast mode and the loss is handled as a removal
       without flush, which is a fatal error.
     - not yet covered: link-down termination is not built (``link_down`` is a known issue)
   * - R9
     - Under full load on a full filter every miss needs an eviction. Normal
       evictions win every freed eviction entry and the way-disable sweep
       never finishes.
     - high
     - The sweep borrows up to 32 general entries as they free. Normal
       evictions keep the 20 eviction entries.
     - ``way_disable_full`` (filter full under read load, 8 ways disabled),
       tracker checker assertions ``a_sweep_limit`` and ``a_ev_pool_count``.
       The shipped-size figure against 300,000 cycles is not yet measured.
   * - R10
     - The home is reset in mid-traffic while sockets hold lines, leaves reset
       in directed mode with a cleared filter, and grants a stale line
       exclusive.
     - high
     - The home leaves reset in broadcast mode. Directed mode is reached only
       through warm-up.
     - ``reset_mid`` (reset in mid-traffic in directed mode, then reads of the lines held before it)
   * - R11
     - A 32-line single-port write buffer needs a write and a read per line,
       so it moves at most half a line per cycle.
     - medium
     - 64 lines in 4 single-port banks, with new lines steered away from busy
       banks. A write-back also needs a pull and a done, so the tracker sends
       pulls on a lane of their own beside the other responses, and a line
       filled while nothing else is sent goes straight to AW and W, which
       keeps it within 64 cycles from fill to free.
     - ``writeback_stream`` in ``make perf`` (1.000 lines per cycle)
   * - R12
     - An epoch switch that drains the tracker stops acceptance for over 100
       cycles, and a request decoded under the old epoch can still be
       allocated after the flip.
     - medium
     - The arbiter is held only until the decode stages are empty. Entries
       keep their decode epoch, and the flip acts as a fence on every
       source's posted writes.
     - ``epoch_switch`` (acceptance gap), ``epoch_fence`` and ``epoch_move`` (order with the reference model)
   * - R13
     - Warm-up is accepted with every way disabled, after which every miss
       replays its lookup forever.
     - medium
     - Warm-up is refused unless at least one way is enabled, and the last
       way cannot be disabled in directed mode.
     - ``apb`` (warm-up refused with no way enabled)
   * - R14
     - Directed mode, full set. A read T of line N is allocated, then posted
       writes P1 to N and P2 to V of one source and stream. T picks V as
       victim, and the eviction is chained behind P2, which waits for P1,
       which waits for T. A second route needs one enabled way: a read of V
       chained behind V's write-back misses after the write-back clears the
       way, and replays forever because the way is reserved. Both hang.
     - high
     - A posted write does its lookup, probes and probe-filter update before
       its order wait, and only its pull and write wait. An eviction is
       released as soon as a transaction ahead of it writes the victim's
       entry invalid, and then completes without probing.
     - ``trk_evict_pool_hang``, ``one_way`` (random traffic with one enabled way), ``order_evict_deadlock``, ``trk_posted_evict`` and ``trk_posted_evict_late`` (the posted-write route, with the eviction chained before and after P2's update)
   * - R15
     - Broadcast mode. A holds X modified with v1, B reads it shared, so A is
       O with v1 and memory has v0. A upgrades, the home reads memory and
       answers with v0 in M, and A's data is lost if it installs it.
     - high
     - A requester whose copy is still valid when the upgrade's data arrives
       keeps its own data and takes only the M state. It installs the data
       only if a probe invalidated its copy meanwhile.
     - ``upgrade_chain`` (upgrade by a dirty owner)
   * - R16
     - Broadcast mode. A's dirty write-back of X waits for a REQ credit. A
       read exclusive by B takes A's data and B writes v2. A read by C probes
       A and B, A answers again with its old v1 as dirty data, and if it lands
       last C reads v1.
     - high
     - A socket that has given its write-back data to a probe or a pull
       answers later probes of the line as state I without data.
     - ``wb_cross``
   * - R17
     - Flush done travels on RSP and write-backs on REQ. A socket sends flush
       done while a write-back still waits for a credit. Warm-up enters
       directed mode and a later read misses and returns stale memory, or a
       removal refuses the late write-back and the line is lost.
     - high
     - A socket sends flush done only after the home has answered every
       write-back and clean eviction notice of the flush with done.
     - ``flush_order``
   * - R18
     - Socket 1's core holds X modified and its host bridge writes X. The
       requester is not probed, the bytes merge into stale memory, and the
       core later writes back over them. Non-coherent reads and atomics by
       the same bridge see stale data too.
     - high
     - Non-coherent reads, writes and atomics probe the requesting socket as
       well, in every mode. Only cache requests exclude the requester.
     - ``nc`` (the requester's own cache is probed)
   * - R19
     - After a reset of the home alone, a socket that still holds 8 credits
       receives 8 more and overflows the REQ buffer, and an acknowledgment
       of a probe sent before the reset clears the pending bit of a new
       transaction that reuses the tracker index.
     - high
     - ``home_ready`` is a restart handshake. While it is low the sockets zero
       their credits toward the home and discard every message of the old
       transactions. Credits are exchanged again after it rises, and no flit
       is accepted before.
     - ``reset_mid`` (restart handshake and an access in the first cycle after reset)
   * - R20
     - At the make pnr size (4 eviction entries), four evictions are each
       released early by a posted write or write-back ahead of them that
       wrote the victim's way invalid. Each keeps its entry until it reaches
       the head of its chain, behind a transaction that waits for a read on
       another line. That read misses in a full set and replays for ever
       because no eviction entry is free, and the home hangs.
     - high
     - An eviction released early leaves its chain at once. Its successor
       takes its predecessor, or the tail moves back to the predecessor. Its
       entry is freed without sending anything, and ``trk_ev_retire`` follows
       in the next cycle.
     - tracker checker assertions (``a_ev_pool_count``,
       ``a_pred_holds_line``, ``a_pred_not_handed``), ``trk_evict_pool_hang``
   * - R21
     - On a full filter under load, each accepted request costs two lookups
       and two updates (its own and its eviction's), each sweep eviction one
       of each and each sweep read one lookup. At the budget's rates the
       demand is 1.37 lookups and 1.30 updates per cycle against one of each,
       so the sweep of 8 ways needs at least 263,000 cycles, too close to
       300,000.
     - medium
     - Sweep evictions get every other slot of the lookup and update
       schedulers while one of them waits, and sweep reads every other slot
       of the lookup port. The budget rows are recomputed from this share.
     - ``pf_sweep`` (sweep reads wait at most two cycles beside a lookup in
       every cycle), ``way_disable_full``. The shipped-size figure is not yet
       measured.
   * - R22
     - Directed mode. P2, a posted write of V held for its order, has
       written V invalid before T's eviction of V is chained behind it. The
       update came too early to release the eviction, and no lookup of V
       follows while P2 holds the line, so T, P1, P2 and the eviction wait
       for each other.
     - high
     - An entry that has found its line absent or written it invalid keeps
       a flag while it holds the line, and an eviction allocated on such a
       line is released at its allocation. The flag also closes the
       one-cycle gap in which an update or a missing lookup lands in the
       eviction's allocation cycle.
     - ``trk_posted_evict_late``
   * - R23
     - The home goes from directed to broadcast mode between T's lookup and
       P2's issue. P2 then probes by broadcast and writes no filter entry,
       so the eviction of V chained behind it is never released.
     - high
     - In broadcast mode every chained eviction is released. The filter is
       not read in that mode and is cleared before directed mode returns.
     - ``trk_posted_evict_bcast``
   * - R24
     - An epoch switch, then another before the posted writes decoded under
       the first epoch are performed. With one epoch bit per entry the
       writes of the first and third epochs look alike, so the ordering
       either merges them or makes old writes wait for new ones.
     - high
     - The flip waits until no posted write of the epoch before the current
       one is unperformed (``trk_flip_ok``). Requests are accepted meanwhile.
     - ``trk_posted_random_3`` (flips every 97 cycles under posted writes,
       with the posted-write checker); not yet covered at the top level
   * - R25
     - A write decoded under the old epoch waits while its source has
       unperformed writes of the new epoch, which wait for it, and the
       source's posted writes hang (found by ``epoch_switch`` on the first
       version of the order unit).
     - high
     - Only a write decoded under the current epoch waits for the other
       epoch's writes.
     - ``epoch_switch``, ``trk_posted_random_1`` and ``trk_posted_random_3``
       (epoch flips with the posted-write checker)
   * - R26
     - With one eviction entry, as the protocol model has it, the tracker
       offered a victim only while two eviction entries were free. No victim
       was ever accepted, and a read that missed in a full set after an
       eviction had been released early replayed for ever.
     - medium
     - The tracker offers victims while one eviction entry is free. The
       back-invalidation engine already counts every accepted victim against
       the pool, so each one still finds an entry.
     - ``model_finished_eviction`` (built with one eviction entry)
   * - R27
     - Directed mode, one enabled way holding A. A read of C, then a posted
       write to C and a posted write to A of one source and stream, are
       allocated in this order. The write to A writes A's way invalid while the read's
       lookup is in P2. The read evicts A from the ways it read, and the
       eviction is chained behind the write to A, which waits for the write
       to C, which waits for the read. No lookup of A follows, so nothing
       releases the eviction and the four wait for each other.
     - high
     - An update waits in its bank queue while a lookup of its set is in P2
       or P3, so no way of a set changes between a lookup's read and its
       victim choice. The pipeline model closes the case by a replay of the
       lookup instead, and both rules remove the cycle.
     - ``make model-vhn_pf_pipe``, ``model_update_in_lookup_window``, in
       which updates wait behind a lookup of their set. The test also passes
       with the wait taken out, because the release of R28 then frees the
       eviction. ``model_stale_victim`` does not reach the window.
   * - R28
     - As R27, but the write to A passes P1 after the read's P3 and before
       the back-invalidation engine has handed the eviction to the tracker.
       The eviction is then chained behind the write to A with nothing left
       to release it.
     - high
     - An update that writes the victim's way invalid after the waiter's P3
       releases the eviction whether it is chained yet or still queued in
       the engine.
     - ``make model-vhn_pf_pipe``, ``model_update_in_lookup_window``
       (victims released in the engine and when they are chained, and a
       deadlock when either release is taken out), ``model_queued_eviction``
       (victims released once chained)
   * - R29
     - A read that looked up in directed mode completes after the switch to
       broadcast and the warm-up clear, and writes its old way, which a read
       of another line looked up in warm-up has reserved meanwhile. A write-back
       then hits the stale entry and writes the way invalid after the new
       line's update, so directed mode begins with a cached line that no
       entry lists.
     - high
     - A transaction allocated before the warm-up clear writes no entry
       after the clear and only frees the way it reserved. The flush-cache
       probes wait for it, so the lines it leaves cached are flushed.
     - ``make model-vhn_protocol-mode_return``,
       ``model_warmup_old_update_writeback`` (the old read's entry would be
       hit by a write-back), ``model_warmup_old_update``
   * - R30
     - A read exclusive that began in warm-up probes by broadcast, and the
       socket holding the line modified has not answered when directed mode
       begins. That socket's link goes down with its answer. The filter was
       cleared at warm-up and names no owner, so the answer counts as state
       I and the reader gets stale memory with status OK.
     - high
     - A transaction looked up in broadcast or warm-up mode poisons its line
       for a probe answer lost with a link, and for a lost requester of an
       ``UPGRADE`` or ``WRITEBACK``, unless another socket answered with the
       dirty data.
     - ``make model-vhn_protocol-warm_up``, ``model_link_down_warmup``,
       ``ras_upgrade_lost`` (upgrader lost before its data step),
       ``model_upgrade_lost_at_ack`` (lost at its acknowledgment)
   * - R31
     - A socket's write-back waits for a REQ credit when the flush-cache
       probe arrives. The socket no longer holds the line, so the flush
       issues nothing for it and flush done is sent at once. Directed mode
       begins, and a read of the line misses and returns stale memory before
       the write-back arrives. The rule of R17 covers only the requests that
       the flush itself caused.
     - high
     - Flush done also waits for the done of every write-back and clean
       eviction notice that was outstanding when the probe arrived.
     - ``make model-vhn_protocol-warm_up``, ``model_flush_done_writeback``
   * - R32
     - A socket sends a data response with an htag that expects no data from
       it, while a read at that index waits for memory. The line is written
       into the index's slot and sets its landed bit, the memory data is then
       dropped, and the read returns the stray line.
     - high
     - The ingress data lane has one write enable, gated by ``trk_wr_open``
       or ``prb_ack_open`` decoded from the header. An unexpected line is
       dropped and reported.
     - ``ras_unexpected``
   * - R33
     - A partial write or atomic on a line read poisoned writes the merged
       line with ``m_axi_wuser`` low, and later reads take it as good data.
     - high
     - The tracker returns the poison of the old line and of the pulled data
       with the entry fields, and the merge unit writes it with the line.
     - ``ras_poison_merge``, ``a_merged_poison`` in the merge-unit checker
   * - R34
     - Unexpected responses on several lanes in one cycle: only the lowest is
       logged and the others are not counted.
     - low
     - The tracker and the probe engine give the number of each cycle, which
       the RAS unit adds to the total and to the code's count.
     - ``ras_unexpected``, ``a_class_counts_match`` in the RAS checker
   * - R35
     - A partial write or atomic whose requester is lost after the write
       buffer reserved its line waits for ever for its pulled data. It keeps
       the reservation and its chain, and the removal's snapshot never
       empties.
     - high
     - The tracker sends such an entry to the merge unit as a cancelled
       merge, which writes the old line back unchanged and completes as
       usual.
     - ``ras_timeout_pull`` (it hangs without the cancelled merge)
   * - R36
     - A lost port with queued responses and no credits holds its egress
       queue, so the tracker's entries that answer it never leave the
       response step.
     - high
     - Egress drops the flits of a lost port without a credit. A port that
       waits on a credit times out.
     - ``ras_timeout_credit``
   * - R37
     - Under sync flood, stopping new lines at the write buffer alone is not
       enough. An address already presented cannot be withdrawn, and write
       data may be presented before its address, so the slave could take a
       beat whose address never follows.
     - medium
     - A write whose address or data was already presented is completed,
       and no other write address or data is presented.
     - ``ras_sync_flood`` checks that no write address follows. The write
       data rule is not checked by a test.
   * - R38
     - In directed mode a link falls while a transaction's probe to the owner
       named by the filter is outstanding. The answer counts as state I
       without data, and the requester gets the stale memory line as good
       data.
     - high
     - The probe engine reports the targets answered by a loss. If they
       include the listed owner and no other socket gave dirty data, the line
       is returned poisoned and written back poisoned unless the requester
       takes M.
     - not yet covered: the testbench's coherence checks do not yet take a
       lost socket's cache out of the system
   * - R39
     - After a sync flood a command is accepted and can start a flow, which
       changes the state that the flood must hold.
     - medium
     - The reconfiguration controller refuses every command while
       ``sync_flood_req`` is high.
     - ``ras_sync_flood``, ``a_flood_refuses`` in the reconfiguration checker
   * - R40
     - A link falls while a dirty probe answer from its socket waits in the
       home's RSP buffer. Draining the buffer drops the answer, the probe
       counts as answered without data, and in broadcast mode the requester
       gets stale memory data as good data.
     - high
     - The responses received before the loss are passed on as usual. Only
       flits that arrive after it are dropped, and the waits on the socket
       end once its RSP buffer is empty.
     - ``sync_flood_off``
   * - R41
     - A read exclusive whose requester's link has fallen collects the
       owner's dirty data. Its response is dropped, the data goes nowhere,
       and a later read gets stale memory data as good data.
     - high
     - An entry whose requester is lost writes the dirty data it collected
       to memory, if it has not yet passed its memory-write step.
     - ``sync_flood_off``
   * - R42
     - A sweep eviction borrows a general entry in the same cycle as the
       ingress picks a request against the last unit of general room. The
       pick was allowed on room that did not yet count the borrowed entry,
       so the request finds the general pool empty at allocation.
     - high
     - A sweep eviction borrows only while the room exceeds the picks in
       flight by at least two, leaving one for the pick of the same cycle. In
       the cycles in which the sweep goes first, the ingress needs one more
       unit of room instead.
     - tracker checker ``a_alloc_idle``, ``way_disable_full``
   * - R43
     - In broadcast or warm-up mode a socket is removed with a flush. A line
       granted to it after the flush-cache probe arrived and before its
       ``RSP_FLUSH_DONE`` need not be flushed, and no filter entry records
       it, so the removed socket can keep the line, dirty or not, and is never
       probed for it again.
     - high
     - In broadcast mode the removal refuses the socket's ``RD_SHARED``,
       ``RD_EXCL`` and ``UPGRADE`` with the error response from its start,
       and sends the flush-cache probe only after every transaction
       allocated before the refusal has completed and any flush answer still
       owed from an earlier flow has arrived. In directed mode the removal
       sweep evicts such lines.
     - ``removal_grant_during_flush_broadcast``,
       ``removal_grant_during_flush_warmup``, reconfiguration checker
       ``a_refused_flush_drained``
   * - R44
     - A socket is lost in directed mode while it owns dirty lines. The
       removal sweep evicts their entries, the probe of the lost owner counts
       as answered without data, and memory keeps the old data unpoisoned.
     - high
     - The probe of a lost owner completes with the owner among the lost
       sockets, and the tracker treats it as poisoned dirty data, so the
       eviction writes the line with ``m_axi_wuser`` high. The filter does
       not tell E from M, so clean lines held in E are poisoned too.
     - ``removal_lost_directed``; an eviction of a miss victim whose owner
       is lost takes the same path but has no test of its own
   * - R45
     - On a full filter under full load every miss needs eviction room, which
       goes to whichever allocating lookup is in P3 when an eviction entry
       frees. With fixed eviction and probe latencies the same transactions
       win round after round, and others replay for over 4,096 cycles. With
       a way-disable sweep beside the load, the lookup scheduler's one
       round-robin pointer was moved into the borrowed range by every sweep
       pick, so requests just below that range got no lookup. Once such a
       request counted as refused three times, room went to nobody else,
       the general pool filled with replaying requests, and acceptance
       stopped for most of the sweep. A lookup held for the bank that the
       sweep kept full also stopped both filter ports for every bank. With
       these fixed, acceptance still stopped for 84 cycles at the shipped
       size. Requests and eviction-pool entries shared one round-robin
       pointer for lookups, so the eviction pool, at the top of the index
       range, was served once per turn over the waiting requests. An
       eviction waited over 100 cycles for its lookup, and the requests
       behind such evictions completed in bursts.
     - high
     - Room is given out in the order in which transactions were refused.
       A refused request does not look up again until a unit of room is
       granted to it, so waiting requests take no lookup slots. Sweep and
       other entries keep separate round-robin pointers. Each filter port
       needs room only in its own op's bank, and the tracker offers only
       ops whose bank has room. Eviction-pool lookups take turns with
       request lookups, with a round-robin pointer of their own.
     - ``pf_room``, ``way_disable_full_load``, ``perf_reconfig`` (longest
       acceptance gap 41 cycles at the shipped size)
   * - R46
     - A sweep eviction's borrowed entry went back to the general pool when
       it retired. Under full load the ingress won nearly every freed entry,
       the sweep ran with about one entry, and 8 ways of a 512-set filter
       were not disabled within 400,000 cycles.
     - high
     - The sweep keeps its borrowed entries until it ends and goes ahead of
       the ingress for freed room in every other cycle.
     - the way-disable full-load test
   * - R47
     - A socket is removed in broadcast mode while other ports send traffic.
       Transactions allocated after its ports were held take their
       broadcast targets from ``SOCKET_EN``, which still holds the socket
       until the end of the flow, and the flow does not wait for them, so
       they probe the socket after ``BUSY`` has cleared. A socket taken away
       at that point leaves them waiting.
     - high
     - Broadcast targets drop the socket when its ports are held, and the
       snapshot after the hold covers the transactions that chose their
       targets before it. Waiting instead for every transaction allocated
       before the end of the flow would not end under traffic from other
       ports.
     - ``removal_broadcast``, ``remove_broadcast``,
       ``removal_dirty_atomics_broadcast``, ``add_socket``, reconfiguration
       checker ``a_bcast_drop_held``
   * - R48
     - A socket never sends ``RSP_FLUSH_DONE`` for a flush-cache probe. The
       warm-up or removal waits for it for ever, ``BUSY`` stays high and
       every later command is refused.
     - high
     - The wait is bounded by ``TIMEOUT.PROBE``, counted in units of 256
       ticks because a whole cache is written back first. On the timeout
       the socket is logged and treated as lost, which ends a warm-up in
       broadcast mode and lets a removal go on without the answer.
     - ``ras_flush_timeout``, ``flush_done_timeout_warmup``,
       ``flush_done_timeout_removal_broadcast``,
       ``flush_done_timeout_removal_directed``
   * - R49
     - A socket is removed with a flush in directed mode, and a line is
       granted to it after its flush-cache probe arrived. An uncorrectable
       probe-filter error before the sweep has reached the line's set
       switches to broadcast mode and ends the sweep, so the socket leaves
       with the line.
     - medium
     - A removal with a flush refuses the socket's cache requests and drains
       the grants made before the refusal in every mode, as in broadcast
       mode (R43), so the flush covers every line granted to the socket. A
       fall to broadcast mode that requested sync flood instead was not
       chosen, because it would stop the machine for a case that the
       refusal avoids at the cost of a few refused requests.
     - ``removal_grant_during_flush_broadcast``,
       ``removal_grant_during_flush_warmup``, reconfiguration checker
       ``a_refused_flush_drained``, ``ras2_removal_grant_uerr``
   * - R50
     - In broadcast mode a socket's link falls. A read of another socket is
       allocated before the removal holds the lost socket's ports, so its
       broadcast probe names the lost socket, which had the line in M. The
       probe engine counts the target as answered at once, but records no
       lost answer because the socket was already gone when the probe was
       accepted, and the read returns stale memory with status OK.
     - high
     - A target that is already lost when the probe is accepted counts as
       lost as well. The lost socket stays a broadcast target until the
       hold, so every transaction that chose its targets before then is
       poisoned. The interface specification states which of them the ports
       see poisoned and where the outcome is free.
     - ``ras2_probe_after_loss``
   * - R51
     - In directed mode a lookup reports an uncorrectable error, so the
       transaction probes by broadcast with no listed owner. The socket that
       owned the line is lost before it answers, and the read returns stale
       memory with status OK, because only transactions looked up outside
       directed mode were poisoned for a lost answer.
     - high
     - The result stage keeps per entry whether its lookup reported the
       error, and such an entry is poisoned like one looked up outside
       directed mode. An ``UPGRADE`` of such an entry also writes its line
       poisoned when its requester is lost.
     - ``ras2_uerr_broadcast_lost``
   * - R52
     - In broadcast mode an ``UPGRADE`` from a socket holding the line in O
       reads memory, and the requester is lost after its data response and
       before ``RSP_COMP_ACK``. Memory still holds the value from before the
       O copy, and the next read of the line gets it with status OK.
     - high
     - The acknowledgment wait catches the loss. The entry goes back to the
       memory-write step, writes the line poisoned (or the dirty data of
       another socket unpoisoned), and then goes on to its update.
     - ``ras2_upgrade_lost_after_data``
   * - R53
     - A socket is lost in directed mode while it owns lines, and its
       removal sweep is ended by an uncorrectable probe-filter error before
       it reached every set. The owned lines in the unswept sets are never
       poisoned, and later broadcast reads return stale memory.
     - medium
     - The removal sweep of a socket lost in directed mode reads every set
       after the error, the set with the error included, and evicts each
       readable entry that the socket owns. The eviction is looked up in
       broadcast mode with the lost socket among its targets, so it writes
       the line poisoned unless another socket gives dirty data. Only the
       entry with the error is left to the fatal error. Acceptance is held
       and the lost socket is a broadcast target until the removal ends
       (R56).
     - ``ras2_loss_sweep_uerr``, ``ras2_loss_uerr_before_sweep``
   * - R54
     - The invalidating probe of a full-line ``NC_WRITE`` takes the only,
       dirty copy of the line from its owner, and the writer is lost before
       it sends its pulled data. The entry skips its memory write, so the
       dirty data is dropped and memory keeps the stale line.
     - high
     - A full-line write whose requester is lost in the pull wait writes
       back the dirty data its probes collected, with its poison, as a
       cancelled merge already does for a partial write.
     - ``lost_writer_full_owner_link_directed``,
       ``lost_writer_full_pull_link_broadcast``,
       ``lost_writer_full_pull_timeout_directed``
   * - R55
     - In broadcast mode a socket's ``RD_EXCL`` collects the only, dirty
       copy of its line from another socket, and its data response is taken
       by egress. The requester's link falls before the response leaves, so
       egress drops it with the port's queue, and the acknowledgment wait
       takes the loss as ``RSP_COMP_ACK``. Nothing is written to memory, and
       a later read from another port returns the stale line with status OK
       (``stress_ras_1``, line 0x100009).
     - high
     - An entry granted M from dirty or poisoned probe data whose requester
       is lost in the acknowledgment wait goes back to the memory-write step
       and writes the line, as R52 does for an upgrade. A requester lost
       before its completion or data step now writes back a completion
       poisoned for a lost owner as well as dirty data.
     - ``ras_lost_dirty_excl_response_link_broadcast``,
       ``ras_lost_dirty_excl_response_timeout_broadcast``,
       ``ras_lost_dirty_upgrade_response_link_broadcast``,
       ``ras_lost_dirty_excl_response_link_owner_lost``
   * - R56
     - The removal sweep of R53 goes on in broadcast mode after the error.
       A read of a line that the lost socket owns in a set not yet swept is
       looked up in broadcast mode, leaves out the held socket, and returns
       stale memory with good status before the sweep reaches it.
     - high
     - From the error to the end of the removal no request is accepted and
       the lost socket is a broadcast target again. A transaction already in
       the tracker that chooses its targets after the error is therefore
       poisoned, and no new one is allocated. Sharer entries are not
       evicted in this phase (``rcfg_sw_owned``), so a line the lost socket
       held clean is not poisoned by the sweep.
     - ``ras2_loss_sweep_uerr``, ``ras2_loss_uerr_before_sweep``,
       reconfiguration checker ``a_rescue_hold``, ``a_rescue_sweep_whole``
   * - R57
     - In directed mode a socket sends ``RD_EXCL`` and its link falls after
       the request has left its REQ buffer. The read still completes behind
       an ``UPGRADE`` of another socket, takes that socket's dirty data and
       lists the lost socket as owner, so the next read of the line is
       poisoned. The specification did not say what a lost socket's own
       cache read leaves in the filter, and the reference model took the
       ``UPGRADE`` answered before it as proof that the line was clean.
     - low
     - The specification states that such a read completes and names the
       lost socket as it was granted. The model leaves the line's poison free
       for every transaction picked before the loss, and settles it only with
       a read picked after the loss.
     - ``stress_ras_3``
   * - R58
     - In broadcast mode a socket that holds back its ``RSP_COMP_ACK`` times
       out while an ``NC_READ`` of another socket waits for its probe answer.
       The answer arrives in the cycle in which ``irq_error`` is first sampled
       high, so the home drops it and returns the line poisoned. The
       reference model had taken the answer before the test reported the
       timeout, and predicted OK.
     - low
     - The model records when each answer was taken. When a timeout is
       reported it drops the answers of that socket from the edge before
       ``irq_error`` was first sampled high, and until then leaves the status
       of a read that took such an answer free.
     - ``stress_ras_4``
   * - R59
     - A socket sends ``WRITEBACK`` or ``EVICT_CLEAN`` and is lost by a
       timeout before the home takes the request from its REQ buffer. The
       request is dropped and its credit returned, so the write-back writes
       nothing, and in directed mode the entry still names the socket as
       owner of a line it held in E, which poisons the next read ordered
       before the eviction. The reference model counted every credit
       returned by the time the test reported the timeout as a pick, and
       knew nothing of the eviction.
     - low
     - A request counts as picked only if its credit came back before the
       loss, and one just after it leaves the line's poison free. An
       unserved clean eviction of a socket lost in directed mode leaves the
       line's poison free too.
     - ``stress_ras_6``, ``stress_ras_7``
   * - R60
     - A socket's own ``NC_READ`` probes the socket, which times out in an
       acknowledgment wait just before it answers. No response shows the
       poison, because the requester is lost, and the model did not know
       whose transaction it was. In other runs a timeout entered an error
       log that already held an error, so ``irq_error`` gave no edge and the
       model dropped every answer since an older error, and the dirty data
       collected by a lost socket's unperformed write was written to memory
       unpoisoned while the model kept the line poisoned.
     - low
     - A transaction probing the line of a lost socket's outstanding read,
       whose requester is unknown, is taken as that read. With no
       ``irq_error`` edge, answers since the earliest cycle at which the wait
       could time out are left free. Dirty data collected for a lost
       socket's write leaves the line's poison free.
     - ``stress_ras_5``, ``stress_ras_7``
   * - R61
     - The lookup and update schedulers offer only ops whose filter bank
       has room, and a class pointer passes over an entry whose bank is
       without room in the cycle of its turn. With 4 entries and 2 banks,
       bank 1 refuses in step with the pointer for at most 3 cycles at a
       time while bank 0 keeps the port busy, and an op of bank 1 waits
       past 24 cycles without being taken. A sweep entry is held back in
       the same way when its bank is full in the sweep turns. The wait of
       an eviction, and of any op, for a filter port has no bound.
     - medium
     - Each class pointer and the turn stay on the head of the class until
       it is taken. A head whose bank has no room is owed the next room of
       its bank, and a spare pick that moves no pointer serves the entries
       with room meanwhile. The sweep and the rest alternate by head.
     - ``pick-update`` proof (an update is taken within 2N(G + 1)
       cycles), ``pick-lookup`` proof (see R75), ``hammer_bank``
   * - R62
     - A socket that owns lines is lost in directed mode, and its removal
       sweep evicts the entries that name it as owner. Each eviction writes
       its line with ``m_axi_wuser`` high, but the data it sends comes from
       a data-buffer slot that no transaction has written. The W beat is
       unknown in the simulator, and in silicon it would carry whatever the
       slot last held. A later read of the line returns that data with
       ``STS_POISON``, and the data buffer's checker flags the read.
     - low
     - Each data-buffer slot has a filled bit, cleared on allocation and
       set by a socket or memory write. A read of an unfilled slot returns
       zeros, so the sweep's poisoned write carries zero data. The port
       checker requires known W data and user while WVALID is high.
     - ``way_disable_link_down`` (``a_w_payload_known``, ``a_mem_data``),
       ``ras_lost_owner_merge`` (``a_old_line_known``)
   * - R63
     - In directed mode a socket times out on a pull while tracker entries
       hold its partial ``NC_WRITE`` or ``ATOMIC`` requests in the pull
       wait. Each of them leaves the wait only when the atomics unit takes
       its cancelled merge, one per cycle and only in a cycle with a free
       entry and no pulled data. An entry keeps waiting on the lost socket
       past the 3 cycles that the interface specification allows (Timeouts),
       and its age in the RAS unit keeps counting.
     - medium
     - A merge closes its pull wait in the cycle after the loss and keeps
       the cancel it owes in ``cancel_due_q``, which is offered to the
       atomics unit from that flop until it is taken.
     - ``a_lost_terminated`` in ``stress_ras_12``, which reached the case
       until the filter port pickers changed its timing. No test reaches
       it now.
   * - R64
     - In directed mode a socket that holds a line in S stops answering
       probes and its probe wait times out. The home gives it up one cycle
       before ``irq_error`` rises and drops it from the line's entry, but the
       test reports the loss only after it has read the error log. In
       between, the global checker found the socket's copy with no entry
       listing it (``stress_ras_1``, seed 11, cycle 7,576, line 0x10003a).
     - low
     - The inclusion check leaves out a socket that a test is silencing
       until its wait times out, from the rise of ``irq_error``, or at once
       when the log already held an error.
     - ``stress_ras_1``
   * - R65
     - In directed mode socket 6's ``RD_EXCL`` takes socket 3's dirty copy,
       and socket 6's link falls before the response. The read completes
       and names socket 6 as owner, so an ``NC_READ`` of port 1 ordered
       after it is returned with ``STS_POISON``, as the interface
       specification requires. The ``NC_READ`` reused the htag of an
       earlier ``RD_EXCL`` of the same line that had collected dirty data,
       and made no memory read or probe of its own, so the reference model
       took that earlier dirty answer as the read's own and predicted OK
       (``stress_ras_1``, seed 11, cycle 106,684, line 0x100037).
       In ``stress_ras_7`` (seed 113, cycle 18,354, line 0x100013), whose
       run took another course after the fix of R66, a ``WRITEBACK`` of
       socket 1 was still on the link when the link fell,
       and the model took the arrival record that an earlier request with
       the same rtag had left as proof that the home had picked it, and
       expected the line poisoned.
     - low
     - When a request other than the one it answered takes over an htag's
       record in the model, the dirty answers taken before that answer are
       dropped, as poisoned answers already were. A request counts as
       picked before a loss only if it reached the home.
     - ``stress_ras_1``, ``stress_ras_7``
   * - R66
     - In broadcast mode a socket holds a line in M and sends an
       ``NC_WRITE`` of it, which probes the socket itself. The socket's link
       falls before it answers, so the transaction is poisoned for a lost
       target and the write is not performed. A full-line write left its
       pull wait without a memory write, because only dirty data collected
       by its probes was written back, and a later read returned the stale
       line with ``STS_OK``. Directed mode, with the lost socket as listed
       owner, did the same. The event simulator's ``stress_ras_8`` (seed
       103) passed this case at cycle 5,009 on line 0x100037, because the
       reference model did not expect the poison either. On the coverage
       build the same test lost a partial writer, whose cancelled merge
       wrote the line poisoned, and the model, which did not know whose
       transaction it was, predicted OK for a later ``UPGRADE`` (cycle 10,081,
       line 0x10002f).
     - high
     - A full-line write whose requester is lost in the pull wait writes its
       line poisoned when the transaction is poisoned for a lost target or
       owner. The interface specification states it (Loss of a socket). The
       model takes a transaction outside directed mode that probes the line
       of a lost socket's unperformed write as that write, poisons the line
       when the socket's probe was seen unanswered, and leaves the poison
       free when no probe was seen.
     - ``ras2_lost_writer_owed_full_broadcast``,
       ``ras2_lost_writer_owed_full_directed``,
       ``ras2_lost_writer_owed_partial_broadcast``, ``stress_ras_8``
   * - R67
     - In directed mode a socket is granted a line in E, holds back its
       ``RSP_COMP_ACK``, sends ``EVICT_CLEAN`` for the line and then times
       out. The owed acknowledgment counts as received, so the read's
       update names the socket as owner, and the clean eviction, taken from
       the REQ buffer before the loss and ordered behind the read, then
       clears the entry. A later ``RD_EXCL`` of another socket reads the
       line from memory with ``STS_OK``, which is correct because the
       socket held the line clean. The reference model poisoned the line
       outright from the unacknowledged E grant (``stress_ras_6``, seed 112,
       cycle 7,959). In another run a socket's ``RD_EXCL`` took dirty data
       and its link fell, so the line names the lost socket as owner, and the
       ``NC_READ`` of another socket ordered behind it was answered with
       ``STS_POISON``, as the specification requires. That read reused an
       htag without a memory read or probe of its own, and the model
       predicted it from the earlier transaction's dirty answer on that htag
       (``stress_ras_1``, seed 11, cycle 106,684).
     - low
     - The interface specification (Loss of a socket) now states that such
       an eviction is performed. The model leaves the line's poison free
       when the lost socket has a clean eviction of the line that the home
       took before the loss, and poisons it only when the eviction was
       dropped. It predicts a read only from the record of memory reads and
       probes begun after the read's request arrived.
     - ``stress_ras_6``, ``stress_ras_1``
   * - R68
     - The loss stress cleared the error log and took the next error as its
       own. A partial write of a line that a lost socket left poisoned read
       memory with ``m_axi_ruser`` high between the clear and a refused
       ``CMD_DIRECTED``, so the log kept ``ERR_POISON`` (``stress_ras_4``,
       seed 14, cycle 6,759). In a later ack timeout a poisoned read raised
       ``irq_error`` just before the timeout was logged, and the reference model
       took that edge as the loss and dropped the socket's probe answers that
       the home still took (cycle 40,290). The global checker also held a
       silenced socket to probe-filter inclusion until the test reported its
       timeout, while the home had already removed its entries (cycle
       61,880, and ``stress_ras_1``, seed 11, cycle 7,576).
     - low
     - The test accepts a poisoned read logged ahead of the refusal when a
       poisoned beat came after the clear and ``ERR_STATUS.OVERFLOW`` is set.
       It tells the model when a poisoned read came before the rise of
       ``irq_error``, and the model then leaves the status of answers in the
       last tick period free. Inclusion is not checked for a silenced
       socket once ``irq_error`` has risen.
     - ``stress_ras_4``, ``stress_ras_1`` (now past cycle 7,576)
   * - R69
     - In directed mode a socket holding a line in E takes an invalidating
       probe of another socket's partial ``NC_WRITE`` and loses its link
       before its answer is sent. The home merges onto the line of the lost
       owner and writes it with ``m_axi_wuser`` high, as the interface
       specification requires, and the next reads return ``STS_POISON``.
       The reference model judged a partial write's poison only outside
       directed mode and predicted OK (``stress_ras_3`` on the coverage
       build, cycle 11,544). In the same run a read that took the lost
       owner's dirty answer before the loss returned it with ``STS_OK``,
       which is correct, and the loss stress flagged it as a lost owner's
       line returned unpoisoned (cycle 11,379).
     - low
     - The model poisons the line when a partial write's probe of the
       line's owner in directed mode is left unanswered by the loss. The
       loss stress skips a response whose transaction took dirty probe data
       and keeps the line watched.
     - ``stress_ras_3``
   * - R70
     - In directed mode a socket holding a line in O answers the probe of
       another socket's ``UPGRADE`` with dirty data, the upgrader is granted
       M, stores, and then times out before its ``RSP_COMP_ACK``. The
       collected dirty data is written to memory, and the entry names the
       lost upgrader as owner. A ``RD_EXCL`` that waited on the line takes
       the same tracker entry, finds the lost owner and gets
       ``STS_POISON``, which is correct because the store went with the
       socket. The reference model kept the dirty answer of the earlier
       transaction in its record of the reused htag and predicted
       ``STS_OK`` (``stress_ras_7``, seed 113, on the coverage build at
       cycle 47,986).
     - low
     - When a data response shows that a record belongs to a new
       requester, the model drops the dirty answers that arrived before the
       earlier transaction's response, as it already did for poisoned ones.
     - ``stress_ras_7`` on the coverage build
   * - R71
     - In directed mode a socket that holds a line in M answers a
       downgrade probe with dirty data and keeps the line in O, and its link
       falls a few cycles later, before the home has sent the data response
       to the reader. The reader gets the owner's data with ``STS_OK``,
       because its transaction was no longer waiting on the socket. The
       loss test's watch of the lines that the lost socket owned took this
       response as the first read after the loss and required
       ``STS_POISON`` (``stress_ras_3``, seed 13, on the coverage build at
       cycle 11,379).
     - low
     - The interface specification (Loss of a socket) now states the case.
       The watch passes over a response whose transaction took the lost
       socket's dirty answer before the loss, and keeps the line watched for
       the next read, which the entry still naming the socket poisons.
     - ``stress_ras_3`` on the coverage build
   * - R72
     - In broadcast mode a socket sends an ``NC_WRITE`` and its link falls
       after the home has picked the request but before it has chosen the
       probe targets. The write probes its own socket, which is now
       lost, so the home writes the line poisoned, and a later ``RD_EXCL``
       of another socket gets ``STS_POISON``. The reference model took the
       lost socket's unperformed write as leaving memory unchanged and
       predicted OK. In a second case, in directed mode, the owner of a line
       answers the probe of another socket's partial ``NC_WRITE`` with dirty
       data and its link falls before the answer leaves it. The home merges
       the write onto the line poisoned, but the model had marked only the
       write's response as poisoned, and a write has no data response.
     - low
     - When a socket is lost outside directed mode, the model leaves the
       poison free for each of its picked writes and atomics that had no
       answer from the socket itself. The interface specification (Loss of
       a socket) poisons a line whose lost probe target did not answer, but
       keeps the value of a line that a lost socket's own write did not
       perform. The home poisoned such a line in ``stress_ras_13`` and left
       the full-line write of ``link_down_pending_broadcast`` unpoisoned. A
       partial ``NC_WRITE`` whose probe of a lost owner went unanswered
       leaves the home's copy poisoned in the model.
     - ``stress_ras_13``, ``stress_ras_14``
   * - R73
     - A socket is muted until one of its waits times out, and a read beat
       with ``m_axi_ruser`` high enters the cleared error log a few cycles
       before the timeout. ``irq_error`` rises for the poisoned read, so the
       loss is not seen at the ports. The reference model took the rise of
       ``irq_error`` as the loss and dropped the socket's later answers, and
       it kept an answer taken in the cycle in which the test reported the
       timeout, although the home had already given the socket up.
     - low
     - The model records the last poisoned or failed read beat. A rise of
       ``irq_error`` within 8 cycles of such a beat no longer dates the
       loss, so the socket's answers from the earliest cycle at which the
       wait could time out, up to and including the cycle of the report,
       leave the status free.
     - ``stress_ras_15``, ``stress_ras_16``
   * - R74
     - After a reset of the home some bytes of a line are unknown, and a
       partial ``NC_WRITE`` makes the others known again. An 8-byte
       ``AOP_ADD`` on the line then carries from an unknown byte into a
       known one, and the reference model compared that byte as known when
       the line was read, reporting wrong data.
     - low
     - An add or compare-and-swap whose operand covers an unknown byte
       leaves every byte of the operand unknown in the model.
     - ``stress_ras_15``
   * - R75
     - With 4 entries and 2 banks, the head of the lookup scheduler is owed
       the next room of its bank, and a spare offer made meanwhile is
       refused for a sweep read and held. The owed bank has room for one
       cycle, in which the held spare offer is taken, and then none for 3
       cycles. The owed head waits 7 counted cycles instead of the G + 1 = 4
       that the lookup limit assumed, and a request lookup waits past the
       stated 4(N - E)(G + 1) = 48 counted cycles (step 51 of a bounded
       check of 80 cycles).
     - low
     - None in the scheduler, because a refused offer must be held and the
       spare pick keeps the port busy. A held spare offer can take the owed
       bank's room once per owed head, so the lookup limit is
       8(N - E)(G + 1) cycles, not counting refused cycles.
     - ``pick-lookup`` proof (k-induction of depth 6 at the new limit)
   * - R76
     - A socket's link falls in warm-up while its own ``ATOMIC`` waits for
       its pull. The broadcast probes of the atomic include the requester,
       whose answer never came. The interface specification (Loss of a
       socket) poisons the line of a transaction whose lost probe target did
       not answer, and also says that a lost socket's ``ATOMIC`` is not
       performed and leaves the line in memory with its value. The design
       writes the line poisoned, and the reference model expects it clean.
     - medium
     - The interface specification (Loss of a socket) now says that a
       transaction poisoned by an unanswered lost probe target writes its
       line poisoned, and that outside directed mode this includes a write
       or atomic whose probe to the lost socket itself was not answered
       (R66). The design already did so, and the reference model poisons
       the line when it saw that probe unanswered and leaves the status
       free when it saw no probe.
     - ``link_down_warmup_atomics``
   * - R77
     - In broadcast mode port 3's ``NC_READ`` is looked up and probes
       socket 1, whose link falls before it answers, so the read is
       returned with ``STS_POISON``. Socket 5 answers the probe keeping the
       line in E, so the home writes nothing, and later reads return
       ``STS_OK``. Socket 1 had sent a ``RD_SHARED`` of the line after that
       lookup, and the reference model took the ``NC_READ``'s transaction
       for the lost socket's own read (R60), saw its probe of socket 1
       unanswered and poisoned the home's copy (``stress_ras_10``, seed 107,
       cycle 3,369, line 0x100019). The test passed before the loss stress
       changes were merged only because the merged stress draws other
       stimulus from the seed, and the earlier run met no such case. The
       model rule dates from R60.
     - low
     - The model takes a transaction for a lost socket's read only when the
       read was sent no later than the transaction's lookup, as it already
       did for a lost writer. The interface specification (Loss of a
       socket) now states that a read whose probe another socket answered
       keeping the line in E, M or O writes nothing.
     - ``stress_ras_10``
   * - R78
     - In directed mode socket 4's ``RD_EXCL`` takes socket 0's dirty data
       and socket 4 times out on its acknowledgment, so the home drops the
       response and writes the data (R55). Socket 2's ``RD_EXCL`` then finds
       the lost owner and is granted M with ``STS_POISON``, and port 1's
       ``RD_EXCL`` takes socket 4's htag over, probes socket 2 alone and
       gets its poisoned data with ``STS_POISON``, which is correct. The
       first transaction's response never showed at the ports, so the
       reference model knew no requester for the record and kept socket 0's
       dirty answer as port 1's, predicting OK (``stress_ras_1``, seed 11,
       cycle 32,698, line 0x10000c). Later in the run socket 3 gave its
       pending ``WRITEBACK``'s data to a probe of socket 1's ``RD_SHARED`` and
       its link fell. The read wrote the dirty data, and the write-back
       behind it wrote the line poisoned, but the model took the write-back
       as cancelled, as it is for a live socket, and expected a later read
       clean (cycle 38,628, line 0x100034). The same case, with socket 7
       lost by a credit timeout, failed ``stress_ras_19`` (seed 132, cycle
       6,983, line 0x100025).
     - low
     - At the loss, the model makes a lost socket's cache read that was
       picked before the loss the requester of the latest lookup record on
       its line, so a later request that takes the htag over drops the
       answers that the lost read took. A picked write-back of a lost
       socket poisons its line even when a probe took its data, and the
       dirty write of the transaction ahead of it no longer clears that
       poison. The interface
       specification (Loss of a socket) now states the write-back case.
     - ``stress_ras_1``, ``stress_ras_19``
   * - R79
     - In directed mode a socket holds a line in E and answers the
       non-invalidating probe of another socket's ``NC_READ`` with
       ``RSP_PRB_ACK``, keeping the line. Its link falls 16 cycles later,
       before the home has sent the read's data response. The read returns
       the line from memory with ``STS_OK``, which is correct because it no
       longer waited on the socket. The reference model poisoned the home's
       copy at the loss and expected ``STS_POISON``, and the loss stress's
       watch of the lost socket's lines took the response as the first read
       after the loss (``stress_ras_17``, seed 122, cycle 10,251, line
       0x100018). The specification spoke only of a dirty answer taken
       before the loss.
     - low
     - The interface specification (Loss of a socket) now states that a
       read whose probe the lost socket answered before the loss returns
       the line without the poison of the loss. The model predicts such a
       directed read from its own memory read, and the watch passes over
       its response and keeps the line watched for the next read, which
       the home poisons.
     - ``stress_ras_17``
   * - R80
     - In broadcast mode a socket's ``NC_WRITE`` takes the only, dirty copy
       of its line from another socket, and the writer times out on the
       pull. The home writes the collected data to memory unpoisoned, as
       the interface specification requires (Loss of a socket), and a
       later ``RD_EXCL`` that reads memory gets ``STS_OK``. The reference
       model took a dirty answer for a lost writer's transaction only when
       it arrived after the loss. It kept the poison that an earlier loss
       had left on the line and expected ``STS_POISON`` (``stress_ras_18``,
       seed 123, cycle 12,104, line 0x10001a).
     - low
     - At the loss the model finds the transaction of each unperformed
       write of the socket by its pull, and marks the line unpoisoned when
       that transaction's probes collected dirty data that no socket kept.
     - ``stress_ras_18``
   * - R81
     - In directed mode socket 6 holds line 0x10001a in S, sends
       ``EVICT_CLEAN`` and goes to I, and its link falls before the home
       has surely taken the request from its REQ buffer. The request is
       dropped, the entry still lists socket 6 as a sharer until the removal
       sweep, and a ``RD_SHARED`` of port 1 is granted S. The reference model
       took the lost socket as listed only for lines it held or was reading,
       and expected E (``stress_ras_3``, seed 13, cycle 38,145).
     - low
     - The interface specification (Loss of a socket) now states that such
       an eviction is dropped and that a ``RD_SHARED`` of the line may be
       granted S until the sweep. The model counts the line of a clean
       eviction not surely picked before the loss as still listing the
       socket.
     - ``stress_ras_3``
   * - R82
     - In directed mode socket 7 holds line 0x100025 in M and sends
       ``WRITEBACK``. A ``RD_SHARED`` of port 2 ordered ahead of it probes
       socket 7, which answers I with the data, and the read writes the data
       to memory and removes socket 7 from the entry. An ``ATOMIC`` of port
       0 then writes the line. Socket 7 is lost by a credit timeout before
       its pull is delivered, and the write-back, whose lookup found the
       line uncached, wrote the line poisoned over the atomic's result. A
       ``RD_EXCL`` of port 4 got ``STS_POISON`` (``stress_ras_19``, seed 132,
       cycle 6,983).
     - medium
     - In directed mode a lost write-back writes its line poisoned only
       when its lookup named the socket as owner. Otherwise its data was
       given to a probe, and it writes nothing, as a cancelled write-back
       does. Outside directed mode the home cannot tell, and the line is
       still written poisoned, which the interface specification (Loss of a
       socket) now states and the reference model expects.
     - ``stress_ras_19``, ``ras_lost_given_writeback_directed`` (fails on
       the design before the fix), ``ras_lost_given_writeback_broadcast``
   * - R83
     - In broadcast mode socket 7 writes line 0x1003f5 back and then
       writes it with a partial ``NC_WRITE``, so memory holds the line's
       value and no socket holds the line. It then sends a full-line
       ``NC_WRITE`` of the line (cycle 2,088), and its link falls
       (``irq_error`` rises at cycle 2,193) before the first probe of the
       write leaves at cycle 2,199. Socket 7 is an unanswered target of the
       transaction, so the home writes the line poisoned at cycle 2,251,
       and with zero data because no memory read and no socket supplied
       any, as the interface specification requires (Loss of a socket,
       Poison). The memory check of the reference model at the end of the
       test compared that line with its last written value and reported a
       stale value (``sync_flood_off`` on the coverage build, cycle 6,609).
       The event simulator showed the same with seeds 23, 35, 37 and 44 of
       the test. The sync flood setting plays no part.
     - low
     - No design change. The memory check does not compare the data of a
       line that memory holds poisoned where the model expected the poison
       or left it free, because every later read of such a line returns
       ``STS_POISON``. It prints both values of a stale line.
     - ``sync_flood_off``, ``sync_flood_off_2`` (seed 23 in the event
       simulator, the same case on line 0x1003e8),
       ``ras2_lost_writer_owed_unheld_broadcast``
       (fails on the model before the fix)
   * - R84
     - The interface specification (Reconfiguration commands, and Limits and
       targets) held the request arbiter for at most 3 cycles in an epoch
       switch. A request picked in the cycle in which the controller raises
       ``rcfg_arb_hold`` sits in the ingress s1 register, which
       ``amap_busy`` does not cover, so the controller skips the first hold
       cycle and then waits for the two decode stages. The hold lasts 4
       cycles, and no REQ credit is returned for a pick in that time.
     - low
     - The specification states 4 cycles. No requirement moves, since
       acceptance may stop for 64 cycles. Flipping after the s1 and s2
       stages alone would let an old-epoch request be allocated after the
       flip, so the extra cycle stays.
     - ``epoch_hold_limit`` (assertion ``a_epoch_hold_limit`` and cover
       ``c_epoch_hold_limit`` of the reconfiguration checker). It keeps
       acceptance saturated across 48 switches, so that most of them hold
       the arbiter for the full 4 cycles (40 in the event simulator at
       seed 1), and it fails on the assertion with a limit of 3. Each read of
       a block that the two copies place apart is checked against the copy
       that decoded it. ``epoch_switch`` and ``epoch_fence`` reach the 4-cycle
       hold only as their random traffic allows.
   * - R85
     - Four ports keep the general pool full at the reduced size while the
       memory takes one read in 8 cycles, so entries retire one at a time.
       Each freed entry is the only free general entry and so the lowest,
       which the allocation unit kept from the sweep for the ingress, and
       the ingress picks it. The way-disable sweep never gets its first
       entry and had evicted nothing 40,000 cycles after the command
       (``sweep_tracker_full_trickle``, seed 1).
     - high
     - The lowest free general entry is kept from the sweep only while a
       request in cycle 3 will take it in the next cycle.
     - ``sweep_tracker_full_trickle`` (fails on the design before the fix),
       ``sweep_tracker_full``, ``alloc-borrow``
   * - R86
     - With the lowest free entry offered, a sweep still gets a freed entry
       only in its own turn, every other cycle. Entries that free one at a
       time in the ingress's cycles, as entries of equal lives keep doing,
       all go to the ingress, and a waiting sweep eviction has no bound. The
       bounded check of the allocation unit finds such a wait at step 13.
     - medium
     - A new borrow that has waited 8 cycles goes ahead of the ingress in
       every cycle until it is taken, which bounds its wait by 8 cycles plus
       the retirement of one entry of the sweep's range (microarchitecture,
       Sweep borrow under load).
     - ``alloc-borrow`` (B2), ``alloc-bound`` (B3), ``a_sweep_borrow_wait``
       in every simulation
   * - R87
     - The reference model accepted either status for reads after a loss
       that the interface specification decides. A lost writer's
       transaction that took dirty data from another socket after the loss
       writes that data unpoisoned, but the next read was left free
       (``ras_lost_dirty`` with a partial write, an atomic or a full write).
       A lost socket's own ``NC_WRITE`` outside directed mode whose
       transaction was seen before the loss, with its probe of the writer
       still unsent, was left free on the grounds that the home had been
       seen doing either. A clean eviction that the home took before the
       loss left every later read of its line free, and so did one of a
       line the socket held in S. A broadcast transaction that reached the
       head of its line before the loss was left free when no probe to the
       lost socket had been seen.
     - low
     - The model expects ``STS_OK`` after the dirty-data write when no other
       port has a request on the line, poisons the lost writer's line when
       no other request can own the transaction's record, leaves a clean
       eviction of a line held in E that its credit shows taken before the
       loss free only for transactions allocated before the loss, and
       expects the poison of a broadcast transaction whose first memory read
       or probe came before the loss. The interface specification (Loss of a
       socket) now states that the order of such a transaction against the
       lost socket's read or eviction is free.
     - ``ras_lost_dirty_partial_probe_link_warmup``,
       ``ras_lost_dirty_atomic_probe_timeout_directed``,
       ``ras_lost_dirty_full_probe_timeout_warmup``, ``stress_ras_1`` to
       ``stress_ras_20``
   * - R88
     - The port hold of a removal holds the departing socket's ports only,
       and the controller then waited for ``amap_busy`` to fall before the
       snapshot. ``amap_busy`` covers the requests of every port, and the
       other sockets keep sending during the hold. With seven sockets
       reading fresh lines and socket 5 losing its link, the snapshot came
       5,446 cycles after the hold in directed mode (1,000 picks in 1,000
       cycles) and 22 cycles after it in broadcast mode. A removal by
       command waited 273 and 32 cycles. A load that never leaves both
       decode stages empty in the same cycle would keep the removal from
       ending.
     - high
     - The controller takes the snapshot two cycles into the hold without
       waiting for ``amap_busy``. The last request of the held ports is
       picked in the cycle before the hold and allocated in cycle 3 of it,
       in which the snapshot marks. The epoch switch keeps its wait, because
       it holds every port.
     - ``remove_load_broadcast``, ``remove_load_directed``,
       ``remove_load_lost_broadcast``, ``remove_load_lost_directed``
       (snapshot 3 cycles after the hold), assertion ``a_hold_snap_covers``
       of the tracker snapshot checker
   * - R89
     - In broadcast mode socket 2 holds line 0x100025 in O, sends
       ``WRITEBACK`` and goes to I, and its link falls 115 cycles later.
       The write-back's REQ credit comes back one cycle after the loss, close
       enough for a pick before the loss, and the home writes the line
       poisoned. A partial ``NC_WRITE`` of port 3 merges onto the poisoned
       line and a ``RD_SHARED`` of port 4 gets ``STS_POISON``, which is
       correct. The reference model decides at the loss which requests had
       left the REQ buffer, from the credits that had come back by then, so
       it took the write-back as dropped and expected ``STS_OK``
       (``stress_ras_21``, seed 150, cycle 35,690).
     - low
     - A request whose credit has not come back when a link loss is
       reported, and may still come back within the two cycles that the
       model already allows for a pick close to the loss, is taken as
       possibly picked. Its line's poison is then left free.
     - ``stress_ras_21``
   * - R90
     - In warm-up socket 1's ``NC_READ`` of line 0x100012 probes every
       socket, and socket 1's link falls before it has answered its own
       probe. Socket 6, which had sent ``WRITEBACK`` for the line, answers
       a probe sent after the loss with its dirty data, and the home writes
       that data to memory unpoisoned, as the interface specification
       requires (Loss of a socket). A later ``RD_SHARED`` of port 2 and
       ``RD_EXCL`` of port 5 get ``STS_OK``. The reference model poisons the
       home's copy at the loss for a transaction whose requester is lost,
       and only a dirty answer taken by then kept it clean, so it expected
       ``STS_POISON`` (``stress_ras_22``, seed 151, cycle 5,653).
     - low
     - The model marks such a transaction as one whose requester is lost,
       as it already did for an upgrade, so that a dirty answer of a live
       socket that comes after the loss clears the poison. A lost writer's
       transaction keeps its own rule.
     - ``stress_ras_22``
   * - R91
     - In directed mode socket 7 holds line 0x10001a in O and socket 3
       holds it in S when socket 7's link falls. Socket 3's ``UPGRADE`` is
       granted with ``RSP_UPG_GRANT``, and socket 3 writes the line in M. A
       ``RD_EXCL`` of port 5 then takes socket 3's dirty answer and gets
       ``STS_OK``, which the reference model predicts. The loss stress
       watches every line that a lost socket owned and expects the first
       data response after the loss to carry ``STS_POISON``, so it took the
       ``RD_EXCL`` for that response and failed (``stress_ras_23``, seed
       145, cycle 45,220).
     - low
     - The watch of a lost owner's line ends at an ``RSP_UPG_GRANT`` of the
       line, as it does at a full-line ``NC_WRITE``, because the sharer's
       copy holds the value that the owner held.
     - ``stress_ras_23``
   * - R92
     - In warm-up a socket's ``WRITEBACK`` of line 0x10000b is picked, and
       its data has already gone to a probe of a ``RD_EXCL``, when the
       socket is lost. The read is ordered ahead of the write-back, takes the
       dirty data and gets ``STS_OK`` at cycle 4,588, which is correct. The
       reference model poisoned its copy of the line at the loss, because
       the lost write-back writes the line poisoned, and expected
       ``STS_POISON`` (``stress_ras_24``, seed 143).
     - low
     - The model records the pick of a lost write-back that writes its line
       poisoned, and a read picked no later than one cycle after it may
       take either status.
     - ``stress_ras_24``
   * - R93
     - In cycle 945 the last posted write of port 1 retires, which leaves
       the ``FLUSH`` of port 1 (entry 5) free of its source. The flushes of
       ports 0 and 7 become ready at the same time. The order unit picked
       one flush as done per cycle, so the flush of port 1 came third and its
       hold fell in cycle 950, 5 cycles after its order was free, one more
       than the bound (``a_order_lag``, ``stress_ras_8``, seed 103). The
       order proof used two sources, where the single pick stays within the
       bound.
     - medium
     - Every ready fence and flush is done in the same cycle. Each source
       has at most one ready barrier of each kind, so the order unit forms a
       done index per source, and an entry's fence and barrier waits compare
       against the done index of their own source. The order harness now
       takes requests from every source and stream, and its induction step
       fails on O2 with the single pick.
     - ``stress_ras_8``, ``order_random_mixed_1``, ``epoch_fence``, order
       proof
   * - R94
     - In broadcast mode port 4's ``NC_READ`` of line 0x10000d probes every
       socket. Socket 5 answers keeping the line in E, and socket 3 is lost
       at cycle 3,144 before it has answered. Socket 5 then sends
       ``EVICT_CLEAN`` for the line, and the read gets ``STS_POISON`` at
       cycle 3,326 and writes nothing, which is correct because socket 5
       still held the line. The reference model looked for a holder in the
       socket caches when the response was sent, found none and poisoned its
       copy, so it expected ``STS_POISON`` for the ``RD_SHARED`` of port 1 at
       cycle 3,820 and for the eleven reads of the line after it
       (``stress_ras_11``, seed 119).
     - low
     - The model records the sockets whose probe answer kept the line in E,
       M or O, and a poisoned read with such an answer leaves its copy of
       the line unpoisoned. The interface specification (Loss of a socket)
       now states that a later eviction by that socket does not change this
       and that the rule holds outside directed mode too.
     - ``stress_ras_11``
   * - R97
     - In broadcast mode socket 6's ``RD_EXCL`` of line 0x100004 is picked
       and waits behind port 3's ``RD_EXCL``, whose probe to socket 6 waits
       for a credit, when socket 6 is given up by a credit timeout. Port 3 is
       granted M with ``STS_POISON``. Socket 6's read then reaches the head of
       the line, takes port 3's poisoned dirty answer and, with its requester
       lost, writes the line to memory poisoned (cycle 28,956), as the
       interface specification requires (Loss of a socket, Poison). Port 7's
       ``RD_EXCL`` reads the line from memory and gets ``STS_POISON`` at cycle
       29,368. The reference model gives a lost socket's picked read the
       lookup record of its line only when the record exists at the loss
       report. This read was looked up after the report, so the model took
       the poisoned answer as a live requester's and expected ``STS_OK``
       (``stress_ras_25``, seed 216). In seed 277 socket 7's own ``NC_READ``
       of line 0x10003f waits for its probe of socket 7 itself, which waits
       for a credit, when socket 7 times out. No other socket keeps the line
       in E, M or O, so the read writes the line poisoned, and a later
       ``RD_EXCL`` gets ``STS_POISON`` (cycle 39,712). The model counts a lost
       socket as owing an answer only from a probe seen at its port, and
       expected ``STS_OK`` (``stress_ras_33``). Seeds 201 and 209 of
       ``link_down_broadcast`` met the same case with socket 7's link
       (cycles 7,073 and 7,136), and seed 388 in warm-up after a credit
       timeout (``stress_ras_46``, cycle 5,392). In seed 367 an eviction of a way-disable
       sweep took a socket's poisoned dirty answer, which the loss of the
       line's owner had left, and wrote the line poisoned, and the model,
       which sets the poison of its copy from such an answer only for a
       merge or a lost requester, expected ``STS_OK`` from the next read
       (``stress_ras_42``, cycle 14,688). Seed 372 met the same with good
       dirty data, which an eviction wrote over the line that the model had
       poisoned for a lost owner (``stress_ras_43``, cycle 8,084). Seed 414
       met the first case in directed mode, where a later read took over
       the lost read's htag and was predicted from the dirty answer that the
       lost read had taken (``stress_ras_52``, cycle 46,871). Seed 433 met
       the own ``NC_READ`` case after a link loss (``stress_ras_56``, cycle
       36,597), and seed 435 the eviction case of seed 372 (``stress_ras_57``,
       cycle 39,505).
     - low
     - The reference model is fixed as rows R105 to R109 describe, and the
       seeds that still fail do so on rows R121 to R123.
     - ``stress_ras_25``, ``stress_ras_33``, ``stress_ras_42``,
       ``stress_ras_43``, ``stress_ras_46``, ``stress_ras_52``,
       ``stress_ras_56``, ``stress_ras_57``,
       ``link_down_broadcast_2``, ``link_down_broadcast_3``
   * - R98
     - In broadcast mode port 6's ``RD_EXCL`` of line 0x100024 probes every
       socket but socket 3, whose probe waits for a credit that socket 3
       withholds, and takes socket 5's dirty answer. Socket 3 is given up by
       its credit timeout, and the read gets ``STS_OK`` with the dirty data,
       which is correct because the dirty answer replaces the poison. Socket 3
       had a ``RD_SHARED`` of the line picked before the loss. By the rule of
       R78 the reference model made that read the requester of the line's
       latest record, because the record showed no probe to socket 3, then
       dropped socket 5's answer as an earlier transaction's and expected
       ``STS_POISON`` (``stress_ras_26``, seed 207, cycle 11,298). Seed 208
       failed in the same way after a probe timeout of socket 0
       (``stress_ras_27``, cycle 2,589), and seed 268 after a link loss
       reported between a read's memory read and its probes
       (``stress_ras_32``, cycle 2,280). In seed 320 the model took a record
       that had probed the lost socket 0 for socket 0's pending
       ``RD_EXCL``, which never probes its requester, and poisoned its copy
       at the report, one cycle before socket 0's answer, which the home
       still takes on the first edge with ``link_up`` low (``stress_ras_35``,
       cycle 2,732). In seed 334 a timed-out owner's answer keeping the line,
       sent in the last tick period of a wait that timed out into a log
       already holding an error, may be dropped, and the home granted the
       read E with ``STS_POISON``. The model left the status free for such an
       answer but still required S (``stress_ras_37``, cycle 21,870). Seed
       351 met the same with a dirty answer (``stress_ras_38``, cycle 3,946),
       and seed 348 after a pull timeout (``stress_ras_50``, cycle 15,410),
       and seed 355 the case of seed 207 with an ``UPGRADE``
       (``stress_ras_39``, cycle 41,886). Seeds 387 and 402 met the case of
       seed 207 again (``stress_ras_45`` and ``stress_ras_49``), and seed 390
       that of seed 320 with another port's ``NC_READ`` (``stress_ras_47``,
       cycle 25,472). Seed 413 met the case of seed 207 after a link loss
       (``stress_ras_51``), seed 424 that of seed 320 with an ``UPGRADE``'s
       ``RSP_COMP_ACK`` on the edge of the link fall (``stress_ras_55``,
       cycle 36,976), and seed 417 the late answer of seed 334 to a partial
       write's probe after a flush timeout, where the model kept the line
       unpoisoned (``stress_ras_53``, cycle 96,276). Seed 450 met the case of
       seed 207 (``stress_ras_58``) and seed 458 that of seed 396
       (``stress_ras_61``). In seed 455 the model took a write-back that
       never reached the home for one picked before a link loss and expected
       its line poisoned (``stress_ras_59``, cycle 3,702), and in seed 456 it
       took a departing socket's clean eviction, sent before the loss, as
       performed ahead of a read allocated before the loss and required E
       where the home granted S (``stress_ras_60``, cycle 73,763).
       In seed 396 the model began a new record for a reused htag only at
       the probe of a port that the old record had probed, so the new
       transaction's probe of the previous requester, handled first, stayed
       in the old record, and that socket's dirty answer was ignored after a
       flush timeout (``stress_ras_48``, cycle 79,040).
     - low
     - The reference model is fixed as rows R105 to R109 describe, and the
       seeds that still fail do so on rows R121 to R123.
     - ``stress_ras_26``, ``stress_ras_27``, ``stress_ras_32``,
       ``stress_ras_35``, ``stress_ras_37``, ``stress_ras_38``,
       ``stress_ras_39``, ``stress_ras_45``, ``stress_ras_47``,
       ``stress_ras_48``, ``stress_ras_49``, ``stress_ras_50``,
       ``stress_ras_51``, ``stress_ras_53``, ``stress_ras_55``,
       ``stress_ras_58`` to ``stress_ras_61``
   * - R99
     - The loss stress begins its checks of a timeout when it reports the
       loss, some cycles after the home gave the socket up, and three of
       them missed what the home did in between. In directed mode socket 1's
       posted partial ``NC_WRITE`` of line 0x10001f takes socket 3's dirty
       answer, and its ``RSP_WR_DATA`` reaches the home on the edge at which
       ``irq_error`` is first sampled high (cycle 45,137). The home drops it,
       as the interface specification requires (Loss of a socket), and writes
       socket 3's dirty data without the write. The reference model merges
       write data when the link sends it, and the stress makes a write's bytes
       unknown when its data was sent just before the timeout was seen, but
       it looks only at outstanding requests, and the socket model retires a
       posted write once its data is sent. A later read failed the data check
       (``stress_ras_28``, seed 232, cycle 45,431). In seed 249 a full-line
       ``NC_WRITE`` waits on the lost owner of line 0x100012 and is pulled
       at cycle 17,111, after the loss and before the report, and writes the
       line unpoisoned. The watch of lost owners' lines, which such a pull
       ends, began after it and took a later ``STS_OK`` read, which the model
       predicts, for the first read after the loss (``stress_ras_29``, cycle
       17,391). Seed 264 met the same watch case (``stress_ras_31``), and
       seed 312 the posted write case with a full-line write whose data came
       in the last tick period of an ack timeout that entered a log already
       holding an error, where either outcome is allowed (``stress_ras_34``,
       cycle 54,058). In seed 363 the model's check that every cached copy
       holds the line's value ran when a full-line write's data arrived, one
       cycle before the report, and found the timed-out socket's S copy
       stale (``stress_ras_40``, cycle 9,082). Seed 421 met the watch case
       again (``stress_ras_54``, cycle 51,517).
     - low
     - The watch and the posted-write window are fixed as rows R119 and
       R120 describe. The model's copy check is to leave out a socket that
       a test is silencing once ``irq_error`` has risen, as the inclusion
       check does (R64).
     - ``stress_ras_28``, ``stress_ras_29``, ``stress_ras_31``,
       ``stress_ras_34``, ``stress_ras_40``, ``stress_ras_54``
   * - R100
     - In broadcast mode socket 4's ``NC_READ`` of line 0x100018 sends
       ``PRB_READ`` to the other sockets while socket 4 is silenced, and no
       probe of socket 4 itself is seen at its port. Socket 6 answers
       keeping the line in E, and socket 4 then times out. The read is
       poisoned, because its own requester is a lost target, but it must
       write nothing, because socket 6 still holds the line (interface
       specification, Loss of a socket). The home wrote the line to memory
       with ``m_axi_wuser`` high at cycle 48,381, just after socket 6 had sent
       ``EVICT_CLEAN`` for it, so an ``ATOMIC`` of port 7 and every read after
       it got ``STS_POISON`` for a line whose value was good
       (``stress_ras_30``, seed 259, cycle 49,379). Seed 354 shows the same
       after a credit timeout, with the socket's probe of itself waiting for
       the withheld credit (``stress_ras_41``, cycle 61,839), and seed 378
       after another probe timeout (``stress_ras_44``, cycle 64,396). With a
       live requester the home writes nothing in the same case (R94). In
       seed 324 socket 7's ``NC_READ`` takes port 1's poisoned dirty answer, port 1 keeping the
       line in M, and the home writes that data to memory poisoned, so port
       1's later ``UPGRADE`` gets ``STS_POISON`` where the model expects
       ``STS_OK`` (``stress_ras_36``, cycle 102,600). The specification
       (Loss of a socket) writes the dirty data that a lost requester's
       transaction collected, and (Data and grants) keeps a read probe's
       dirty data in an owner that kept the line, and does not say which
       holds here.
     - medium
     - The memory write that an entry adds for a lost requester covers
       dirty data and poisoned lines of every request except a
       ``RD_SHARED`` or ``NC_READ``, whose poisoned completion is written
       only when the outcome finds no probed socket that kept the line in E,
       M or O, as for a live requester. Read exclusives and upgrades leave
       no other holder, so they keep their poisoned write. The tracker
       checker asserts that such a read makes no memory write
       (``a_kept_read_no_write``). Dirty data that a lost requester's read
       collected is still written, also when the socket that supplied it
       kept the line in M or O (seed 324), and the interface specification
       (Loss of a socket) now says so.
     - ``ras_lost_reader_kept_e_broadcast``,
       ``ras_lost_reader_kept_e_broadcast_timeout``,
       ``ras_lost_reader_kept_e_warmup``,
       ``ras_lost_reader_kept_e_directed``,
       ``ras_lost_reader_kept_e_broadcast_seen``,
       ``ras_lost_reader_kept_e_uerr``, ``stress_ras_30``,
       ``stress_ras_41``, ``stress_ras_44``, ``stress_ras_36``
   * - R101
     - In broadcast mode port 3's ``RD_EXCL`` of line 0x100001 takes
       tracker index 15 after port 0's ``RD_EXCL``, which read no memory
       because the line was in the write buffer. Its probes go to ports 0,
       1, 2, 4 and 5 in one cycle, port 0 (the M owner) answers with dirty
       data, and port 7 is lost at cycle 4,393 before it answers. The home
       answers ``STS_OK`` with port 0's data at cycle 4,412, as the
       interface specification (Loss of a socket) requires. The reference
       model began a new record of the index at the probe to port 1, after
       it had put the probe to port 0 in the old one, so it missed the dirty
       answer and expected ``STS_POISON`` (``stress_ras_62`` on the
       coverage build, seed 308).
     - low
     - None in the design. The reference model must keep the probes that
       one cycle sends in one record when it begins a new one, which it now
       does (R106), and ``stress_ras_62`` passes on the coverage build.
     - ``stress_ras_62``
   * - R102
     - The reference model handled a lost socket's own reads wrongly in two
       ways. In broadcast mode port 0's ``RD_SHARED`` of line 0x100017
       probes ports 1 to 5 and 7 at cycle 2,426, and its probe to port 6
       waits for a credit because socket 6 has stopped answering probes.
       Port 7 answers with dirty data and keeps the line in O. Socket 6,
       which has an ``UPGRADE`` of the line picked but not served, times
       out at cycle 2,490, and the home answers port 0 ``STS_OK`` with port
       7's data at cycle 2,494, as the interface specification (Loss of a
       socket) requires. The model took the transaction for socket 6's own
       read, because it had not probed port 6, dropped port 7's answer when
       the response went to port 0, and expected ``STS_POISON``
       (``stress_ras_63`` on the coverage build, seed 317). Seed 374 met
       the same case after a credit timeout of socket 7 (``stress_ras_64``,
       cycle 38,380). In seed 349 socket 6's ``NC_READ`` of line 0x100025
       is looked up during a warm-up at cycle 3,472, and socket 6's link
       goes down before the read sends its probes. The read probes the
       other sockets only, none answers with data or keeps the line in E, M
       or O, and the home writes the line poisoned at cycle 3,731, because
       the lost socket was a target of its own read. The model counts a
       lost socket as owing an answer only from a probe seen at its port,
       and expected ``STS_OK`` for the five later reads from cycle 4,323
       (``stress_ras_65``).
     - low
     - None in the design. The reference model must not give a record to
       a lost socket's read when another port has a request on the line,
       sent before the lookup, that the record did not probe, and must
       count a lost socket as an owed target of its own ``NC_READ`` outside
       directed mode, as it does for its own ``NC_WRITE`` and ``ATOMIC``.
       The model now does so (R105, R109), and the three seeds pass on the
       coverage build.
     - ``stress_ras_63``, ``stress_ras_64``, ``stress_ras_65``
   * - R103
     - The testbench's expectations after a loss failed in two ways. In
       directed mode port 7's ``NC_READ`` of line 0x100012 probes port
       4, the line's M owner, and socket 4's link goes down with its dirty
       answer still on the link. The home writes the line poisoned and
       answers port 7 ``STS_POISON``. Port 3's full-line ``NC_WRITE``,
       sent before port 1's ``RD_EXCL`` of the line, is then written
       unpoisoned, and port 1 gets ``STS_OK`` with its data at cycle
       14,256, as the interface specification (Poison) requires. At the
       loss the testbench had marked every outstanding request of the other
       ports on the line to expect ``STS_POISON``, whatever was ordered
       before it (``stress_ras_66`` on the coverage build, seed 390). In
       seed 412 socket 6's partial ``NC_WRITE`` sends its data 6 cycles
       before its acknowledgment timeout, with the error log not empty, so
       whether the write is performed is free. The home does not perform it,
       and port 2's ``RD_EXCL`` fails the data check at cycle 11,208, because
       the loss stress leaves a line free only for a write that is still
       outstanding, and the socket model retires a posted write once its
       data is sent (``stress_ras_68``).
     - low
     - None in the design. The testbench must leave the status of such a
       request to the reference model when a full-line ``NC_WRITE`` of the
       line is outstanding at the loss, and must keep the line, mask and
       send cycle of every posted write's data for the window before a
       timeout. The posted-write window is fixed (R120). The first fault is
       not fixed in the testbench, and ``stress_ras_66`` no longer reaches
       it since command and clear writes take a wait state (R113), which
       moved its random run, so both seeds pass on the coverage build.
     - ``stress_ras_66``, ``stress_ras_68``
   * - R104
     - In directed mode port 4's ``NC_READ`` of line 0x10001a probes port
       1, the E owner, which answers keeping E. Socket 1 then times out,
       port 3's partial ``NC_WRITE`` is looked up after the loss, writes
       the line poisoned and leaves no entry. Port 6's ``RD_SHARED`` then
       takes the tracker index of port 4's read, misses without a memory
       read or a probe, and is granted E with ``STS_POISON`` at cycle
       17,225, as the interface specification (Probe-filter entries, Data
       and grants) requires. The reference model still held port 4's
       record on that index, with socket 1 marked as keeping the line, and
       counted the lost socket as a holder, so it expected S
       (``stress_ras_67`` on the coverage build, seed 400).
     - low
     - None in the design. The reference model must drop the kept states of
       a record's earlier answers when another request takes the index over,
       as it already drops their owner and dirty marks. ``stress_ras_67``
       passes on the coverage build with the model of this revision.
     - ``stress_ras_67``
   * - R105
     - In broadcast mode port 0's ``RD_EXCL`` of line 0x100012 probes every
       enabled socket. Socket 1 has stopped answering probes, so its probe
       waits for a PRB credit, and socket 2, the line's M owner, answers
       with dirty data. Socket 1 times out at cycle 13,721 without an
       answer, and the read gets ``STS_OK`` with socket 2's data at cycle
       13,731, which is correct because a dirty answer replaces the poison
       of the loss. Socket 1's own ``RD_SHARED`` of the line, picked before
       the loss, waited behind the read. At the loss the reference model
       made that read the requester of the line's latest lookup record
       (R78), because the record showed no probe to socket 1, so it dropped
       the record's dirty answer as an earlier transaction's and expected
       ``STS_POISON`` (``stress_ras_1``, seed 11, on the coverage build
       only). Seeds 207, 208 and 317 of the loss stress show the same case
       with a credit or a probe timeout, and seed 268 with a link loss
       reported before the read's probes had left. In seed 216 the lost
       socket's ``RD_EXCL`` waited behind another transaction, took a
       poisoned line after the loss, and the home wrote it poisoned because
       the requester was lost, which is correct. The model looked for a
       lost read's record only when the loss was reported, so it missed the
       write and expected ``STS_OK`` for a later read. In seed 320 the test
       reported a link loss before the fall was sampled, and the model took
       another port's ``RD_EXCL`` record, which had probed the lost socket,
       for the lost socket's own ``RD_EXCL``, which never probes its
       requester, and poisoned the line, although the socket's answer came
       on the edge of the fall and was taken. In seeds 367 and 372 a
       way-disable sweep's eviction, which has no requester, took an
       owner's dirty line after a loss and wrote it with its own poison,
       which the model did not follow either. In seed 324 the lost socket's
       ``NC_READ``, looked up after the loss, took the poisoned line of an
       owner that kept it in M, and the home wrote it poisoned, where the
       model took the owner's keeping answer for a read that writes
       nothing.
     - low
     - The model gives a lost read a lookup record only when the record's
       probes are those of the read (``PRB_DOWNGRADE`` for ``RD_SHARED``,
       ``PRB_INV`` for ``RD_EXCL`` and ``UPGRADE``) and no waiting request
       of a live socket fits the record as well. A record that fits both is
       settled by the response that uses it. It is that request's when a
       broadcast request would have probed again a live socket that the
       record shows probed, and otherwise either status is accepted. A lost
       upgrade poisons its record's line under the same test. A lost read
       whose own lookup has not been seen is kept until the removal of its
       socket ends, and the first data answer to a later record that fits
       it alone makes the record its own, with a lost requester, so the
       answer's data and poison reach the home's copy. The same test decides
       whether a record without a requester is the lookup of a lost read
       that owed it an answer. The dirty answer to an invalidating record
       without a requester outside broadcast mode sets the home's copy to
       the answer's poison, as an eviction writes it, and a request that
       later claims the record restores the copy. A lost socket's
       ``NC_READ`` is followed like its cache reads, and a transaction whose
       requester is lost writes the dirty data it collects also when the
       owner kept the line. The interface specification (Loss of a socket)
       now states that case.
     - ``ras2_lost_target_dirty_link``, ``ras2_lost_target_dirty_timeout``,
       ``stress_ras_26``, ``stress_ras_27``, ``stress_ras_25``,
       ``stress_ras_32``, ``stress_ras_35``, ``stress_ras_42``,
       ``stress_ras_43``
   * - R106
     - In broadcast mode port 0's ``RD_EXCL`` of line 0x100001 is served from
       the write buffer without a memory read. Port 3's ``RD_EXCL`` of the
       line then takes the same tracker index, and its probes to ports 0,
       1, 2, 4 and 5 leave in one cycle. Port 0 answers with its dirty line,
       socket 7's link falls before it answers, and the read gets
       ``STS_OK`` with port 0's data, which is correct. The reference model
       walked the ports in order and began a new record at the probe to
       port 1, which the first transaction had probed, so the probe to
       port 0 stayed in the old record, port 0's answer was not counted and
       the model expected ``STS_POISON`` (``stress_ras``, seed 308, on the
       coverage build only, and seed 396 in warm-up). In the directed test
       ``lost_owner_rewritten`` with an upgrade, an ``UPGRADE`` answered
       ``RSP_UPG_GRANT`` after its owner timed out left its record open, and the memory read and probe of the next read on
       the same index did not begin a new one, so that read's dirty answer
       was not seen.
     - low
     - A record begun at a probe takes over the probes of the same cycle and
       a memory read issued after the old transaction was answered. A
       memory read or probe after a record's data response or grant begins
       a new record.
     - ``ras2_probe_index_reuse``, ``stress_ras_48``
   * - R107
     - Socket 5 holds a line in M and stops answering probes. A broadcast
       ``NC_READ`` of the line gets ``STS_POISON`` when the socket's probe
       wait times out, and the home writes the line poisoned, because no
       socket answered keeping the line. The read is answered before the
       test has seen the timeout, and the reference model, which still
       showed socket 5's copy, took it for an owner left after the read, so
       it expected a later read of the line clean. The interface
       specification counts only a probe answer that kept the line in E, M
       or O. The removal of the socket had also ended before the test
       reported the loss, so the model still counted the socket as a
       possible target and left the status of later reads free, which hid
       the fault. In seed 363 the model's copy check, run in the cycle
       between the timeout and its report, found the silenced socket's old
       copy of a line that another port had just written. In seed 334 a
       directed ``RD_SHARED`` took the answer of an owner that kept the line
       in S, in the last tick period of the owner's timeout, which a log
       that already held an error did not show. Whether the home took or dropped that answer is
       free, and the home granted E with ``STS_POISON``, as it does for a
       dropped answer. The model still counted the lost owner as a holder
       and demanded S. In seed 351 the model took such an answer, which had
       kept the line in O, for an owner left after the poisoned read, where
       the home had dropped it and written the line poisoned. In seed 417 a
       partial ``NC_WRITE`` took such an answer, and the model wrote its
       line unpoisoned where the home may write it either way.
     - low
     - The model decides from the probe answers alone whether a poisoned
       read leaves its line unpoisoned. A fall of ``BUSY`` between a
       timeout and its report ends the lost socket's removal in the model.
       A holder whose answer the home may have dropped no longer forces a
       grant of S or keeps a poisoned read or a partial write from writing
       its line poisoned, and a silenced socket is left out of the copy
       checks once ``irq_error`` has risen, as it already was from the
       inclusion check.
     - ``ras2_lost_owner_unreported``, ``stress_ras_37``,
       ``stress_ras_38``, ``stress_ras_40``
   * - R108
     - The reference model was told of a link loss in the cycle in which
       the test set the link down, one or two edges before ``link_up`` is
       first sampled low, and took every request of the socket whose REQ
       credit had not yet come back as perhaps picked. A write-back, clean
       eviction or cache read that the home picked in the cycles before the
       loss took effect therefore left its line's poison free where the
       interface specification decides it, and a response that the home
       took on the edge after that call was dropped in the model. A timeout
       took the credit returned on the edge on which the loss takes effect
       as perhaps dropped.
     - low
     - The model dates a link loss at the first edge at which ``link_up``
       is sampled low, and settles the requests that may still be picked
       once their credits can have come back. A request whose credit is
       returned on or before the edge on which the loss takes effect left
       its buffer before the loss, one returned on the next edge may have
       done either, and a later one was dropped. The same boundary holds
       for a timeout. Whether the socket owed a transaction an answer, and
       whether a lost upgrade's acknowledgment arrived, is decided after the
       answers that the fall still lets in (seed 424 of the loss stress). The interface
       specification (Loss of a socket) now states how the ports show it.
     - ``ras2_lost_writeback_pick``, ``ras2_lost_writeback_pick_late``
   * - R109
     - In broadcast mode socket 7 stops answering probes, and its own
       ``NC_READ`` of line 0x10003f probes every other socket. Its probe to
       socket 7 itself, a target because the host bridge does not see the
       socket's caches, waits for a PRB credit. The other sockets answer
       without data, none keeping the line in E, M or O. Socket 7 times out,
       and the home writes the line poisoned, which is correct, so port 4's
       later ``RD_EXCL`` gets ``STS_POISON`` at cycle 39,712. The reference
       model counted a lost socket as owing an answer to a transaction
       without a requester only from a probe seen at its port, so it set no
       poison and expected ``STS_OK`` (loss stress, seed 277). Seeds 201 and
       209 of ``link_down_broadcast`` fail the same way when the link falls
       before the probe of the socket's own read has left. The same rule
       poisoned the home's copy for a lost requester's read that another
       socket answered keeping the line in E, which writes nothing.
     - low
     - A lost socket owes the answer to its own ``NC_READ``, looked up
       before the loss, as it already did for its own ``NC_WRITE`` and
       ``ATOMIC``, unless another request on the line may own the record,
       which leaves the poison free. A read of a lost requester whose probe
       another socket answered keeping the line in E, M or O writes nothing.
     - ``stress_ras_33``, ``link_down_broadcast_2``,
       ``link_down_broadcast_3``
   * - R112
     - Every timeout limit is zero while socket 5 holds back its answer to
       the broadcast probe of port 2's ``RD_SHARED``, so the entry's probe
       age counts on to 15 and stays there. Software then writes a probe
       limit of 4. An age expires only when it equals the limit minus one,
       so an age already past the new limit never does, and the wait, which
       the interface specification (Timeouts) bounds, never ends. The pull,
       acknowledgment, credit and flush ages in ``vhn_ras_timer`` and
       ``vhn_ras_age`` compare the same way, so any limit lowered below an
       age in progress is missed.
     - medium
     - An age expires on a tick at which it is at or past the limit minus
       one (``>=`` in place of ``==`` in the probe engine, in the pull and
       acknowledgment ages of ``vhn_ras_timer`` and in ``vhn_ras_age`` for
       the credit and flush ages), so a wait whose age has passed a new limit ends on the next
       tick. The interface specification (Timeouts) states this.
     - ``timeout_limit_late`` (a probe wait), ``timeout_limit_late_pull``
       (the pull wait of a write-back, with only the pull limit written)
   * - R113
     - A write whose effect is registered is followed at once by a read
       (the read's setup phase in the cycle after the write's access
       phase). The read takes its data in its setup phase, the cycle in
       which a command is decided and a clear takes effect, so it returns
       the state from before the write. After an accepted
       ``CMD_BROADCAST``, reserved opcode 7 and a read of ``CMD_STATUS``
       return 0x10 with ``REFUSED`` clear, although the last command written
       was refused. ``CMD_DIRECTED`` and a read of ``STATUS`` return
       ``BUSY`` clear, and the warm-up then runs with ``BUSY`` set, so
       software that polls ``BUSY`` right after a command sees the flow end
       before it starts. In directed mode ``CMD_SET_WAYS`` with 0x00ff and
       a read of ``WAY_EN`` return 0xffff, and ``CMD_BROADCAST`` and a read
       of ``STATUS`` return ``MODE`` directed, where the interface
       specification (Reconfiguration commands) makes both take effect at
       once. After a decode error, ``ERR_CLEAR`` and a read of
       ``ERR_STATUS``, ``ERR_COUNT`` or ``ERR_INFO`` return the error, and
       ``PERF_CTRL.CLEAR`` and a read of ``PERF_LO`` of ``AXI_READ`` return
       the count from before the clear (interface specification, Fields and
       Performance counters). Such a ``PERF_LO`` read takes no copy of the
       high half either, so the next ``PERF_HI`` read returns the cleared
       high half beside a low half from before the clear.
     - medium
     - A write to ``CMD``, ``ERR_CLEAR`` or ``PERF_CTRL`` takes one APB wait
       state and is performed in it, so ``reg_cmd_valid``, ``reg_err_clear``
       and ``reg_perf_clear`` are high in the last access-phase cycle, and
       the command is decided and the clears done before a read set up in
       the next cycle. This keeps the command, its opcode and argument in
       flops, where handing them over combinationally in the access phase
       would put PWDATA and the write decode in front of the controller's
       decision. The interface specification (APB rules) states the wait
       state and what a read right after a write returns. The register
       checker expects the wait state, and the testbench's back-to-back
       transfers allow it.
     - ``cmd_status_after_write``, ``cmd_effect_after_write`` and
       ``clear_then_read``
   * - R114
     - Unexpected ``RSP_FLUSH_DONE`` answers arrive on ports 1, 2 and 3 in
       three cycles running, nine in all. The controller keeps one pending
       bit per port and reports one port per cycle, and an answer on a port
       whose bit is still pending merges into it, so only five are logged
       and counted in ``ERR_COUNT`` and the ``ERR_UNEXPECTED`` count. The
       interface specification (Errors) counts every unexpected response.
     - low
     - The controller gives the number of unexpected flush-done answers of
       each cycle (``rcfg_unexp_count``), delayed to arrive with the first
       report of that cycle, which the RAS unit adds to the unexpected count
       as it does the tracker's and the probe engine's, and its report is
       then not counted again. ``SUM_W`` in the RAS unit grows to 6 bits for
       up to 24 such responses in one cycle. The RAS checker counts the
       same way.
     - ``flush_done_unexpected_count``
   * - R115
     - The home leaves reset while socket 7's link is down (a socket not
       fitted, or a link that trains after reset), and the link comes up
       later. The link never fell, so the socket is not lost and nothing is
       logged, but the RAS unit sets a port lost whenever ``link_up`` is low
       and clears it only once the socket has left ``SOCKET_EN``, which
       holds every socket after reset. In broadcast mode every read therefore
       counts socket 7 as a target lost before its answer and returns
       ``STS_POISON``, and writes its line to memory poisoned (the
       ``RD_SHARED`` of port 1 at cycle 461 and ``RD_EXCL`` of port 3 at
       cycle 555, and an ``ERR_POISON`` read after them). Once the link is
       up, socket 7's requests are drained from its REQ buffer without an
       answer, for ever, because no loss was reported and no removal runs.
       The interface specification (Probe targets and grants, Loss of a
       socket) counts a probe to a socket whose ``link_up`` is low as
       answered with state I, and makes a socket lost only when its link
       falls or a wait times out.
     - high
     - The RAS unit keeps a port absent from reset until its ``link_up`` is
       first sampled high. An absent port is not lost and never times out,
       its flits are dropped as a lost port's are, and the probe engine
       counts its socket as answered with state I without recording it in
       ``prb_done_lost`` (``ras_port_absent`` beside ``ras_port_gone``). A
       port becomes lost only when its link falls while its socket is
       enabled, or on a timeout. A lost port whose socket leaves
       ``SOCKET_EN`` with its link down becomes absent, so a socket removed
       that way can be added again and takes part once its link is up. The
       interface specification (Loss of a socket, Reset of the home alone)
       states the absent port and requires a socket whose link comes up
       late to hold no line of this home.
     - ``link_up_after_reset``, ``link_up_after_remove`` (a socket removed
       after its link fell and added back before the link comes up)
   * - R119
     - In directed mode socket 6 owns line 0x100012 in M and holds back
       its probe answers. Port 4's full-line ``NC_WRITE`` of the line
       probes socket 6, the wait times out, and ``irq_error`` rises at
       cycle 17,105. The home pulls port 4's data at cycle 17,111 and
       writes the whole line unpoisoned, which is correct. The loss stress
       starts its watch of socket 6's owned lines only when it reports the
       loss after reading the error log, so the pull that ends the watch of
       the line came before the watch began. The watch then took port 7's
       ``RD_SHARED`` at cycle 17,391 for the first read after the loss and
       expected ``STS_POISON`` where ``STS_OK`` is right (stress_ras seed
       249). Seed 264 fails the same way on line 0x100009.
     - low
     - The loss stress keeps the data responses, full-line write pulls and
       upgrade grants of every line. When a watch starts, the events of the
       other ports on the line since the loss are replayed first, from two
       cycles before ``irq_error`` rose for a timeout and from the fall of
       ``link_up`` for a link loss. Where the rise may come from another
       error, the replay starts at a lower bound of the loss, after the lost
       socket's own last grant of the line. A first read after the loss
       that returns good data for a line nobody rewrote still fails the
       watch, replayed or not. The test ``lost_owner_rewritten_write``
       reports the timeout only after the write's pull has gone out.
     - stress_ras seed 249, stress_ras seed 264,
       ``lost_owner_rewritten_write``
   * - R120
     - In directed mode socket 1 holds back its probe answers. Port 1 sends
       a posted partial ``NC_WRITE`` of line 0x10001f, whose lookup takes
       port 3's dirty data, and the link delivers port 1's ``WR_DATA`` on
       the edge of cycle 45,137, the first at which ``irq_error`` is sampled
       high. The home drops it, as the interface specification (Loss of a
       socket) requires, and writes port 3's dirty data unpoisoned. The
       reference model merges a write when its data is sent, and the loss
       stress makes the bytes of a write unknown when its data was sent
       within 24 cycles of the timeout being seen. It looked only at the
       outstanding requests, from which the socket model retires a posted
       write as soon as its data leaves, so port 7's ``RD_SHARED`` at cycle
       45,431 was reported as differing from the last value written
       (stress_ras seed 232). Seed 312 fails the same way with a posted
       full-line write whose data reached the home in the last tick period
       of an acknowledgment wait that timed out into a log already holding
       an error, where taking the data is free.
     - low
     - The loss stress keeps the line, byte mask and send cycle of every
       posted write's data per port. A posted write whose data was sent
       within the same window leaves its written bytes unknown, and the
       home's copy of the line free to be poisoned or not, as for the other
       writes. A send counts from the link's record of it, so a send in the
       cycle of the report is covered. The test ``lost_writer_offsets``
       takes ``+POSTED=1`` to run its writes posted.
     - stress_ras seed 232, stress_ras seed 312,
       ``lost_writer_offsets_posted``
   * - R121
     - In directed mode socket 3's ``RD_EXCL`` of line 0x10002d leaves its
       REQ buffer at cycle 31,541, and the link of socket 3 falls with
       effect at cycle 31,546. The read is looked up after the loss, takes
       the dirty data of socket 7, the line's M owner, and writes it to
       memory unpoisoned, as the interface specification (Loss of a
       socket) requires of a lost requester's transaction. It then
       completes as if its response had been delivered, so the entry names
       socket 3 as owner. Port 6's ``ATOMIC``, allocated after the loss, is
       ordered after the read, finds the lost owner and gets
       ``STS_POISON`` at cycle 31,655, and the reads after its poisoned
       write get ``STS_POISON`` too, all as required. The reference model
       took the read's lookup record, which the waiting ``ATOMIC`` also
       fitted, for an eviction without a requester (R105). It set its copy
       of the line to the dirty answer's poison and dropped the freedom
       that the lost read leaves, so it expected ``STS_OK``
       (``stress_ras_27``, seed 208). Seed 354 fails the same way after a
       link loss with a waiting ``RD_EXCL`` of port 5 (``stress_ras_41``,
       cycle 18,045), seed 413 after a link loss with two reads sent before
       it and ordered after the lost read (``stress_ras_51``, cycle 19,358),
       and seed 367 after a pull timeout (``stress_ras_42``, cycle 100,727).
       In seed 378 a pull timeout entered a log that
       already held an error, and the lost read's record had begun before
       the test reported the loss, so the model neither gave the record to
       the read nor kept the read waiting, and the same eviction rule
       applied (``stress_ras_44``, cycle 30,992).
     - low
     - Open. In directed mode a record that may be the lookup of a lost
       socket's cache read picked before the loss is not to be taken for an
       eviction. Its dirty answer sets the home's copy to the answer's
       poison only for the transaction's own write, and the entry then
       names the lost socket as owner, so a transaction allocated after the
       loss is predicted poisoned and one allocated before it is left free.
       A lost read that may have been picked and whose record began before
       the report is to be tied to that record as one whose lookup comes
       later is.
     - ``stress_ras_27`` on the coverage build (a known issue). In the
       event simulator ``stress_ras_27``, ``stress_ras_41``,
       ``stress_ras_42``, ``stress_ras_44`` and ``stress_ras_51`` no longer
       reach the case since the testbench's random runs moved, and a
       directed test of it is owed
   * - R122
     - In broadcast mode socket 0 holds line 0x100009 in S and sends
       ``UPGRADE``, which leaves its REQ buffer at cycle 32,551. The link of
       socket 0 falls with effect at cycle 32,565, and the upgrade is looked
       up after the loss. No socket answers it with data, so the home
       writes the line to memory poisoned (cycle 32,894), as the interface
       specification (Loss of a socket) requires of an upgrade whose
       requester is lost, and port 1's ``RD_SHARED`` reads it back with
       ``m_axi_ruser`` high and gets ``STS_POISON`` at cycle 33,195. The
       reference model keeps a lost read whose record has not been seen and
       ties it to a later record only at that record's first data answer.
       The upgrade's record had no data answer, so the model never took its
       requester as lost and expected ``STS_OK`` (``stress_ras_56``,
       seed 433).
     - low
     - Open. A waiting lost ``UPGRADE`` outside directed mode is to be tied
       to the first later record of its line that fits it, also when no
       answer carries data, and then poisons the home's copy unless a
       dirty answer came.
     - none since the testbench's random runs moved: ``stress_ras_56`` no
       longer reaches the case, and a directed test of it is owed
   * - R123
     - In broadcast mode socket 7 holds line 0x100046 in E. Socket 6 stops
       returning credits, and its own ``NC_READ`` of the line is looked up.
       Socket 6 times out at cycle 25,744 before its probe of itself has
       been sent, and the read's probes to the other sockets leave at cycle
       25,755. Socket 7 answers keeping the line in E, so the poisoned read
       writes nothing, and port 0's ``RD_SHARED`` gets ``STS_OK`` at cycle
       27,971, as the interface specification (Loss of a socket) requires.
       The reference model decides whether a lost socket owed a transaction
       an answer when the test reports a timeout. No answer to the read had
       come in then, so the model poisoned its copy of the line, and socket
       7's later answer did not undo it, so it expected ``STS_POISON``
       (``stress_ras_54``, seed 421).
     - low
     - Open. For a timeout, as after the fall of a link, the decision is to
       wait for the answers of the live sockets that the record probed, so
       that an answer keeping the line in E, M or O leaves the line
       unpoisoned.
     - none since the testbench's random runs moved: ``stress_ras_54`` no
       longer reaches the case, and a directed test of it is owed
   * - R124
     - In directed mode with ``TIMEOUT`` at 0x000FF300, socket 5 holds line X
       in E, and sockets 1 and 3 hold line Y in S. Socket 5 stops answering
       probes, so the ``PRB_INV`` of port 2's ``RD_EXCL`` of X times out and
       ``sync_flood_req`` rises. Port 4 then sends ``RD_EXCL`` of Y. Its
       probes to sockets 1 and 3 are held by the flood, but the probe engine
       aged the wait all the same, and about 64 cycles later both sockets were
       taken as lost. Port 4 was granted Y in M while sockets 1 and 3 still
       held it in S. With traffic in flight at the flood, a socket lost in
       the same way had all its later requests dropped, so an ``NC_READ``
       that needs no probe and no write never completed.
     - high
     - No probe wait on a socket times out while the flood holds a probe to
       that socket, in the issue window or in an egress queue. The flush
       wait stops in a flood, and a probe flit held by the flood is not
       counted as waiting for a credit. Waits on probes that were sent before
       the flood still time out.
     - the ``flood_held_probe`` tests (case A at both sizes and under
       random traffic), ``ras_flood_flush_wait``, and the rules of the
       probe, egress and RAS checkers in every test
   * - R125
     - In directed mode sockets 4 to 7 are removed, and ports 0 to 3 send
       ``RD_SHARED`` of random fresh lines as fast as their credits allow.
       The links return credits at once and acknowledge each data response
       3 cycles after it leaves, and memory answers 60 cycles after each AR,
       in AR order. Memory-data writes and egress reads then each need the
       data buffer in about every cycle, and with four single-port banks
       chosen by the two low tid bits they met in one bank about a quarter of
       the time. Each refused memory write waited in the memory path's
       2-beat R buffer, ``m_axi_rready`` fell, AR to R grew past 60 cycles
       and the general pool filled, so 0.874 to 0.879 requests per cycle
       were accepted over 20,000 cycles on three seeds, against 0.9. The
       earlier throughput test freed its entries in an order that kept the
       two streams in different banks.
     - high
     - Two banks chosen by the low tid bit, each a one-write one-read RAM.
       Socket data and memory data alternate at the write port and the
       three readers share the read port, so a reader never refuses a
       memory write. A read and a write of one row never meet: the read
       waits for memory data of its slot, and socket data waits for a
       reader of its slot. 0.982 to 0.984 requests per cycle on the same
       seeds.
     - ``perf_throughput`` (seeds 1 to 3, entries freed out of order), the
       data buffer's checker (a memory write is refused only by socket data
       of its bank)
   * - R126
     - After ``home_ready``, 0xFFFF_FFFF is written to ``TIMEOUT`` and read
       back as 0x000F_FFFF. Bits 7:4 are not listed in Registers, so they
       must read as zero. The tick never used them, so only the read value
       was wrong.
     - low
     - The register keeps only its listed fields. A write stores the fields
       and clears bits 7:4.
     - ``timeout_reserved_bits``
   * - R127
     - Sets 0 to 1,023 are full, all eight ports read fresh lines, and the
       memory takes one read address in 8 cycles and answers 60 cycles
       after it, so entries free about once in 8 cycles. After 3,000 cycles
       ``CMD_SET_WAYS`` 0x00FF starts the sweep. Each sweep eviction that
       has waited 8 cycles for a new borrow goes ahead of the ingress, and
       the sweep takes every freed entry until it reaches its borrow limit.
       No REQ credit is returned for up to 130 cycles at the shipped size,
       and for 71 cycles at the reduced pools with four ports reading
       (``sweep_tracker_full_trickle``).
     - medium
     - A new borrow made while ``trk_gen_ok`` is low owes the ingress the
       next room. The sweep does not go first until ``trk_gen_ok`` has been
       asserted, so a waiting request loses at most one unit of room to the
       sweep (microarchitecture, Sweep borrow under load).
     - ``sweep_tracker_full_trickle``, ``a_sweep_share``, ``alloc-borrow``
       (B4), ``alloc-bound`` (B5)
   * - R128
     - A tracker entry stayed over 4,096 cycles in one state while memory
       answered its read 6,000 cycles after the AR, while a sync flood held
       its posted write until reset, or while its lookup waited beside a
       way-disable sweep, and ``a_dwell`` stopped the run. The interface
       specification (Timeouts, Sync flood) bounds none of these waits.
     - low
     - ``a_dwell`` does not count memory waits, a sync flood or a timeout
       turned off, and takes its limit from ``TIMEOUT`` and the number of
       entries allocated before the entry (Formal verification, property
       T4). ``a_order_hold``, which stopped ``dwell_flood_posted`` once its
       second twelve writes went to other lines than the first, is mended
       the same way and counts only the cycles of the order wait in which
       the hold is high.
     - ``dwell_slow_memory``, ``dwell_flood_posted``,
       ``dwell_sweep_two_ways``
   * - R129
     - A request flit presented for the edge at which ``rst_n`` is already
       low failed ``a_no_in_before_ready``, although the interface
       specification (Clock, reset and build parameters) has the home
       ignore it.
     - low
     - The rule is disabled while ``rst_n`` is low, and still applies from
       the release of reset until ``home_ready`` rises.
     - ``reset_flit``
   * - R130
     - A tracker entry waited 90,000 cycles for the R beat of its read, or
       held its posted write for 90,000 cycles of a sync flood before
       reset, and ``a_own_work`` stopped the run at 86,016 cycles. The
       rule counted every state outside the chain and order waits against
       a fixed 21 x 4,096 cycles, and ``a_retire_lead`` and
       ``a_retire_bound`` counted the same time. The interface
       specification (Timeouts, Sync flood) bounds neither wait.
     - low
     - The three rules count no cycle under sync flood or with a timeout
       limit of zero, nor one in which the memory owes an answer while
       the entry or an older one waits on memory, and add one period at
       the live ``TIMEOUT`` to the work limit (Formal verification, Bound
       on retirement).
     - ``progress_slow_memory``, ``flood_long_hold``, both at both sizes
   * - R131
     - In directed mode socket 7 holds line 0x100029 in E and sends a
       full-line ``NC_WRITE`` of it. The write's lookup names socket 7 as
       owner, and its ``PRB_INV`` leaves at cycle 13,652. Socket 7 drops
       the line, but its link falls (first sampled low at cycle 13,666)
       before the answer reaches the home. The interface specification
       (Loss of a socket) takes the unanswered probe as an answer in I and
       treats a line whose lookup named the lost socket as owner as
       poisoned, and the lost socket's write is not performed, so the home
       writes the line poisoned and port 5's ``RD_SHARED`` gets
       ``STS_POISON`` at cycle 13,724. The reference model judges that
       poison from what the lost socket's cache held when the loss was
       reported, and the cache no longer held the line, so it expected
       ``STS_OK`` (``stress_ras_19``, seed 132, coverage build).
     - low
     - A lost socket's own ``NC_WRITE`` or ``ATOMIC`` whose directed
       lookup probed it as owner and got no answer poisons the model's copy
       of the line, unless another socket gave dirty data.
     - ``stress_ras_19`` on the coverage build
   * - R132
     - In directed mode a requesterless eviction of line 0x100011 takes
       port 0's poisoned dirty data at cycle 6,062 and writes it poisoned,
       and port 2's full-line ``NC_WRITE`` writes the line unpoisoned at
       cycle 6,102. At cycle 8,085 port 4's ``RD_SHARED`` reads memory and
       takes socket 2's clean dirty answer, and gets ``STS_OK`` at cycle
       8,113, as the interface specification (Poison) requires. An
       eviction has no data response, so the reference model never closed
       its record, joined the read's memory read and probe to it, and
       restored the copy saved at the eviction's lookup (R105), which was
       poisoned. It expected ``STS_POISON`` (``stress_ras_7``, seed 113,
       event simulator).
     - low
     - An eviction reads no memory, so a memory read on the htag of a
       record without a requester begins a new record when no request on
       the line that was sent before the record began is still outstanding.
       The new record takes over the probes of the same cycle, and the
       eviction's poison stays in the model's copy of the line. A later
       transaction that takes over the htag with probes alone still joins
       the eviction's record.
     - ``stress_ras_7``
   * - R133
     - In directed mode port 5's ``NC_READ`` of line 0x100011 is sent at
       cycle 9,428, and socket 7's ``RD_EXCL`` of the line at cycle 9,440,
       before socket 7's pull timeout takes effect (about cycle 9,520).
       The lost read takes socket 0's dirty data at cycle 9,540, writes it
       unpoisoned and leaves the entry naming socket 7 as owner. The
       ``NC_READ``, ordered after the read, finds the lost owner and gets
       ``STS_POISON`` at cycle 9,638, which the interface specification
       (Loss of a socket) allows for a transaction allocated before the
       loss. The reference model tied the record to the lost read when the
       test reported the loss (cycle 9,529), kept the dirty answer that
       came after it and credited it to the ``NC_READ``, so it expected
       ``STS_OK`` (``stress_ras_13``, seed 121, event simulator).
     - low
     - An answer to a probe that a record sent before it was given to a lost
       read is the read's, so a transaction that later takes over the htag
       drops it, as it drops the earlier answers. The ``NC_READ``, allocated
       before the loss, is then left free.
     - ``stress_ras_13``
   * - R134
     - In directed mode socket 7's ``RD_EXCL`` of line 0x100009 waits in
       its REQ buffer and is picked on edge 5,502, the first that samples
       its ``link_up`` low, and the loss takes effect on edge 5,503. The
       read's REQ credit comes back on edge 5,504, the edge after the loss
       takes effect, where the interface specification (Loss of a socket)
       leaves the outcome free. The home performs the read, writes port
       6's dirty answer and later the line poisoned, and port 6's
       ``RD_EXCL`` gets ``STS_POISON`` at cycle 5,904. The reference model
       settled the loss on the falling edge once the cycle count reached
       the loss edge plus 2, which in one order of the falling-edge
       processes comes before rising edge 5,504. It missed the credit, took
       the read as dropped and expected ``STS_OK`` (``stress_ras_14``,
       seed 127, coverage build).
     - low
     - The model settles a loss once the cycle count reaches the loss edge
       plus 3, so the credit of edge plus 2 has been sampled in either
       order.
     - ``stress_ras_14`` on the coverage build
   * - R135
     - In broadcast mode socket 4 answers port 5's ``RD_SHARED`` of line
       0x100024 keeping the line in O at cycle 38,122, so nothing is
       written. An ``ERR_POISON`` of another line has entered the cleared
       log at cycle 38,103. Socket 4 is lost by its pull timeout at cycle
       38,288, and port 7's ``RD_SHARED`` chooses its targets before the
       removal ends and gets the line from memory with ``STS_OK`` at cycle
       38,577, which the interface specification (Loss of a socket) allows.
       The reference model dated the possibly late answers of the silenced
       socket from the rise of ``irq_error`` at cycle 38,103, took the
       keeping answer as dropped and its poisoned grant for a poisoned
       write, and expected ``STS_POISON`` (``stress_ras_55``, seed 424,
       event simulator).
     - low
     - When the only answer that kept the line came from a silenced socket
       after the rise of ``irq_error``, a poisoned read leaves the model's
       copy of the line free, unless the copy was already poisoned. The
       home may have taken that answer before the loss, and the read then
       writes nothing.
     - ``stress_ras_55``
   * - R136
     - In warm-up socket 3 sends a ``WRITEBACK`` of line 0x100008 whose REQ
       credit comes back at cycle 49,239, and its link falls with effect at
       cycle 49,389, after the mode has become broadcast. A partial
       ``NC_WRITE`` of port 7 ordered ahead of the write-back took socket
       3's data and wrote it unpoisoned. The lost write-back writes its
       line poisoned at cycle 49,689, as the interface specification (Loss
       of a socket) requires outside directed mode, later partial writes
       keep the poison, and port 2's ``NC_READ`` gets ``STS_POISON`` at
       cycle 50,425. The reference model poisoned its copy at the loss, and
       then let port 7's ``NC_WRITE`` restore the copy saved at its lookup
       (R105) when it was pulled and clear the poison with its data, so it
       expected ``STS_OK`` (``stress_ras_47``, seed 390, event simulator).
     - low
     - A request whose REQ credit came back more than one cycle before that
       of a lost write-back of its line is ordered ahead of it, so the
       model's copy stays poisoned whatever the request writes or restores.
       Credits one cycle apart or fewer leave the copy free.
     - ``stress_ras_47``
   * - R137
     - In directed mode with one usable way per set and ``TIMEOUT`` =
       0x00022F07 (one period of 47,104 cycles), four ``RD_EXCL`` of a
       line V wait one after another on owners that answer no probe. A
       ``RD_SHARED`` of a line N of the same set takes V as its victim, is
       answered in 34 cycles and waits in ``S_EVW`` until the eviction of
       V, which is serialized behind the four reads and then probes a fifth
       silent owner. ``a_own_work`` stopped the run 133,120 cycles after
       the read was allocated, and a lookup refused eviction room while
       every eviction entry waited the same way stopped it through
       ``a_dwell``. The rules counted the wait for an eviction as the
       entry's own work, although the interface specification (Timeouts)
       counts the eviction and the entries ahead of it as ahead of the
       waiting request.
     - low
     - The work, dwell and lead rules count neither the eviction wait nor
       the room wait, and an order wait behind an older entry in either is
       not held to the entry's own bound. The dwell checker keeps its own
       copy of the victim queue from the filter's and the tracker's
       handshakes, and asserts that the waiter leaves ``S_EVW`` within 3
       cycles of the retirement of its eviction or the drop of its victim,
       and that every release names that waiter.
     - ``evict_wait_silent`` at both sizes, ``evict_room``,
       ``evict_younger``, ``evict_pile``, ``evict_link_down``
