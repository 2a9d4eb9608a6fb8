Protocol model check
====================

The socket protocol and the probe-filter pipeline are checked by two Murphi
models in ``dv/model``, explored exhaustively with Rumur. The protocol model
works at the level of messages: three sockets with MOESI caches, write-back
buffers and host bridges, two lines, and a home with a one-entry probe
filter, the three probe modes, warm-up and link down. The pipeline model
works cycle by cycle: one bank of the probe filter with its queue, stages P0
to P3 and pending-allocation table, and the tracker's line chains,
posted-write order and eviction entry. Each counterexample the models found
is kept as a step list in ``dv/tests/cases/model_*.txt``.


Socket protocol model
---------------------

The model is ``dv/model/vhn_protocol.m``. A socket holds each line in state
I, S, E, O or M with an abstract value, and has a write-back buffer per line
and a host bridge that issues non-coherent reads and writes. A socket has one
request outstanding at a time, from its cache or its bridge. The home keeps
one transaction per line, the probe-filter entry, the reservation of its way
and the pending eviction, the mode and the warm-up flow, and memory with a
poison bit per line.

Messages from a socket (requests, probe answers, completion acks, write data
and flush done) travel on channels with no ordering between lines, so any
delay and any interleaving of lines is explored. This covers per-channel
ordered links as well. At most one message per socket, line and channel is
in flight, which is asserted. Messages from the home (probes, data, grants,
pulls, done and flush-cache probes) take effect at the socket when they are
sent, and only the socket's answer travels. This is exact for this protocol
because the home sends a socket nothing further about a line until that
socket's earlier answer for the line has arrived, and a socket's own steps on
other lines commute with the delivery. The home takes a line's probe answers
together once all have arrived.

Data values are tracked with two symmetric values and a ghost copy of the
last value written to each line. A store writes either value, and a
non-coherent write always changes the line, so a stale copy shows as a
different value.

Checks
~~~~~~

==================================  ===========================================================
check                               form
==================================  ===========================================================
single writer or multiple readers   invariant over every pair of sockets that are up
every copy holds the last value     invariant over caches and held write-back buffers, and an
                                    assertion at every read and non-coherent read
directed mode lists every holder    invariant: every valid copy and every write-back buffer
                                    still holding data is listed in the entry, or its
                                    requester's transaction is past its response
unfinished work can progress        invariant: any state with work outstanding has a step that
                                    needs no new request
unexpected message                  assertion in every handler (data without a read, a grant
                                    to a socket that lost its copy, an ack nobody waits for,
                                    two answers with data)
==================================  ===========================================================

Sockets can always issue more requests, so Rumur's deadlock detection never
fires on this model. A hang shows instead as a state that cannot move
without a new request, which the progress invariant catches.

Each cover names a situation that a rule of the specification exists for,
and a run fails unless it reaches it. A cover is checked only in the scopes
that can reach it, and holds trivially in the others.

=====================================================  =========================================
cover                                                  checked in scopes
=====================================================  =========================================
an upgrade keeps its own dirty data                    warm_up, mode_return, broadcast
a write-back already given answers a second probe      broadcast
flush done waits for a write-back                      warm_up, mode_return
directed mode begins while a warm-up transaction runs  warm_up, mode_return
a non-coherent request probes its own modified copy    directed_io
a link down poisons an owned line                      link_down, warm_up
an allocation waits for its eviction                   all but broadcast
=====================================================  =========================================

Scopes
~~~~~~

The model has three sockets, two lines and two values. The whole protocol
at this size does not finish in five minutes, so each run takes one scope,
set by the constants at the top of the model, and ``make model`` runs six:

=================  ==========  ================  ===========  ===============  ========
scope              start mode  mode changes      host bridge  link down        requests
=================  ==========  ================  ===========  ===============  ========
``directed``       directed    none              no           no               2
``directed_io``    directed    none              yes          no               1
``link_down``      directed    none              no           any time         1
``warm_up``        broadcast   warm-up           no           old transaction  1
``mode_return``    directed    return, warm-up   no           no               1
``broadcast``      broadcast   none              no           no               2
=================  ==========  ================  ===========  ===============  ========

The last column is the number of sockets that may have a request outstanding
at once. In the broadcast scope a second request is allowed only when one of
the two is a write-back, because a write-back crossing probes is what
broadcast probing adds to the collisions of the directed scope. A directed
start stands for the end of a warm-up with every cache empty.

The warm_up scope goes once from broadcast mode through warm-up into
directed mode. The mode_return scope goes once from directed mode back to
broadcast mode and at once into warm-up, and from there into directed mode
again. In the warm_up scope a link goes down only for a socket that a
transaction looked up in broadcast or warm-up mode still waits on, or whose
request that transaction is, which is the case that mode changes add to the
link_down scope. The mode does not change after a link down.

A warm-up may start with transactions and requests in flight, but no
request is issued during warm-up other than the write-backs and clean
eviction notices that the flush-cache probes ask for. Requests go one at a
time after a link down and beside a host-bridge request.

The scopes were cut down from the following runs, each stopped at the
five-minute limit unless noted, on the shared build host at load averages of
30 to 110. States are those last reported before the stop.

=========  ==========================================  ========  ==========  ===========================
start      features                                    requests  states      outcome
=========  ==========================================  ========  ==========  ===========================
directed   host bridge, link down                      2         1,230,000   stopped
directed   host bridge, link down                      1         1,583,630   finished in 298 s
directed   link down                                   2         1,240,000   stopped by hand at 172 s
broadcast  all mode changes, link down at any time     2         830,000     stopped by hand at 134 s
broadcast  all mode changes, link down at any time     1         2,040,000   stopped
broadcast  all mode changes, old-transaction link      1         1,230,000   stopped
           down, mode changes after it
broadcast  all mode changes, old-transaction link      1         2,450,000   stopped
           down
broadcast  warm-up with requests during it,             1         2,470,000   stopped
           old-transaction link down
broadcast  as above, warm-up from a quiet state        1         2,450,000   stopped
directed   return, broadcast lookups, warm-up from     1         830,000     stopped by hand at 65 s
           any state
directed   return and warm-up at once, requests        1         1,640,000   stopped
           during the drain step
broadcast  host bridge                                 2         1,230,000   stopped
broadcast  host bridge                                 1         830,000     stopped
broadcast  none, second request of any kind            2         1,230,000   stopped
=========  ==========================================  ========  ==========  ===========================

Modelling choices
~~~~~~~~~~~~~~~~~

* Fields that mean nothing in a state (the data of an invalid copy, an idle
  transaction, the owner of an S entry) are undefined, so that states that
  differ only in them are one state.
* A lookup that misses and finds the way reserved waits, which stands for
  its replays.
* A link down applies at once what the specification spreads over the
  transactions waiting on the socket and the removal without flush that
  follows: the lines the socket owned are poisoned, it is swept out of the
  entry, and a transaction whose requester it was writes its entry without
  it. A second link down is not modelled.
* A link down outside directed mode raises sync flood, and the states after
  it are not explored.
* Every clean eviction sends a notice, and there are no silent drops.

The model leaves out:

* three sockets with requests outstanding at once, and a socket with more
  than one (its own write-back beside its read of another line),
* mode changes, host bridges and link down in a run with two requests
  outstanding, and so a non-coherent read crossing a dirty write-back (the
  home handles it as it handles a read shared crossing one, which is
  checked) and a write-back whose socket is lost after a probe took its data
  (design review R82),
* host bridges in broadcast and warm-up modes, where their requests probe
  every socket (in directed mode they probe the listed holders, the
  requester included, which is checked),
* a link down beside a host-bridge request, so the cancelled pull of a lost
  requester's non-coherent write is not checked, nor the poisoned write of
  one whose probe of its own socket went unanswered (R66),
* atomics, which follow the non-coherent write, and posted writes, fences
  and flushes, which the pipeline model covers for ordering,
* requests issued during warm-up, lookups in broadcast mode between a
  return and the warm-up, more than one return to
  broadcast mode, a link down beside a return, and mode changes after a
  link down,
* socket removal with flush, a second link down, and sync flood,
* error responses, ECC errors, epochs and way disable.


Probe-filter pipeline model
---------------------------

The model is ``dv/model/vhn_pf_pipe.m``. One rule is one clock cycle of a
bank, and the tracker around it moves between cycles.

=====  ==========================================================================
stage  behaviour in the model
=====  ==========================================================================
P0     the bank queue, two ops, in order. The tracker adds at most one op per
       cycle when the queue has room. A lookup waits while an older lookup is
       in P2 or P3.
P1     a lookup reads both ways. An update writes its way and clears its
       pending row at the end of the cycle.
P2     a lookup matches the pending table
P3     tag match over every valid way, free way (lowest), victim (any usable
       way, standing for fewest holders), or replay. A reservation enters the
       table, and the eviction goes to the back-invalidation engine.
=====  ==========================================================================

The tracker has three general entries and one eviction entry, on three lines
of one set with two ways. An entry is a read (allocates on a miss), a
write-back (writes its way invalid), or a posted non-coherent write.
Requests on a line are chained in allocation order, and the eviction is
chained on its victim line. A run starts with both ways full, or with one
way enabled and full.

Checks are: no line in two ways, every cached line has an entry or an
allocation in flight, no two reservations of one way and none of a disabled
way, a lookup's tag match agrees with the ways for its own line, an update
never overwrites another line's entry, an eviction finds its victim where it
chose it, and the liveness property that the tracker and pipeline can always
drain, which Rumur proves over every state. Covers require a stale victim's
replay, a replay with no usable victim, and an early release of both a
queued and a chained eviction.

Modelling choices
~~~~~~~~~~~~~~~~~

* The tracker puts at most one op per cycle into the bank queue, which holds
  two ops where the design holds four. Both limits only delay issue, and
  any order of lookups and updates into the bank is explored.
* The victim is any usable way, which covers every outcome of the
  fewest-holders choice.
* Only the last holder writes back, because a write-back that leaves sharers
  updates the entry as a read hit does.
* Posted writes share one source and stream, which gives the longest order
  chains.
* Probes and memory are one step of any length, and the back-invalidation
  engine hands an eviction to the tracker after any number of cycles.
* A run starts with its ways full. Lines are symmetric, so filling them with
  the first lines stands for every choice.

The model leaves out ECC, the sweep, way disable during a run, more than one
bank or set, a second eviction entry, and the timing of probes and memory.


Decisions
---------

The models had to settle the following points. Each is now stated in the
interface specification or the microarchitecture.

* ``RD_EXCL`` and ``UPGRADE`` are always granted M. ``RD_SHARED`` is granted E
  when no other socket holds the line after the downgrade probes, else S.
* Dirty data from a probe answer is written to memory at completion whenever
  no socket keeps ownership, that is, when no probed socket kept O or M and
  the requester was not granted M. This covers a probe that finds a pending
  write-back.
* A write-back of an O owner with sharers leaves the entry in S with those
  sharers.
* ``PRB_READ`` leaves an E or M holder its write permission, so a
  non-coherent read is ordered at that holder's answer. A store the holder
  makes after answering is not seen by the read.
* Flush done waits for the done of every write-back and clean eviction
  notice the socket has outstanding, including those issued before the
  flush-cache probe.
* A probe to a socket whose link is down counts as answered with no copy.
* A transaction that probed by broadcast and is still running in directed
  mode poisons its data for an answer lost with a link, and for a lost
  requester of an upgrade or write-back, unless another socket supplied the
  dirty data.
* A transaction whose requester goes down still collects its answers,
  sends nothing and retires. Dirty data it collected is written to memory,
  poisoned if the requester had already been granted E or M. A pull it
  waits for cancels it, and a non-coherent write is then not performed.
* A transaction allocated before the warm-up clear writes no probe-filter
  entry after the clear, and only frees its reservation.
* An eviction writes invalid the way in which its lookup found the victim.
* The bank queue keeps lookups and updates in order, so a lookup behind an
  update reads the update. An update clears its pending row at the end of
  its P1 cycle, and a lookup matches the table in P2, so it never sees a way
  as free that is about to be written.
* A lookup whose victim way was written by an update in P1 while the lookup
  was in P2 or P3 returns ``PFR_REPLAY``.
* An update that writes a victim's way invalid after the waiter's P3
  releases the eviction, whether it is chained or still in the engine.


Counterexamples
---------------

Each row is a failure found by a run, the change that removed it, and its
step list. Design review rows are given where the failure broke the
specification.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - failure
     - change
     - step list
   * - One enabled way. A read misses and evicts V while V's write-back and
       a read of V are chained ahead of the eviction. The write-back clears
       V's way, the read of V misses, finds the way reserved and replays for
       ever.
     - An eviction still chained is finished once its victim's way is
       written invalid (R14).
     - ``model_evict_replay.txt``
   * - A read evicts V, and the eviction is chained behind a posted write to
       V that waits for an earlier posted write, which is chained behind the
       read.
     - A posted write does its lookup, probes and update before its order
       wait (R14).
     - ``model_evict_posted_order.txt``
   * - A held posted write clears the victim's way between the read's P1 and
       its P3, and the read evicts from stale ways.
     - The lookup replays (R27).
     - ``model_stale_victim.txt``
   * - A held posted write clears the victim's way after the read's P3 but
       before the eviction is chained.
     - The update releases a queued eviction too (R28).
     - ``model_queued_eviction.txt``
   * - An eviction finished early but kept in its chain until its turn holds
       the only eviction entry behind a read of the victim line that needs
       an eviction entry itself.
     - The finished eviction frees its entry at once (R20).
     - ``model_finished_eviction.txt``
   * - A non-coherent read returned the value from before a store that the E
       holder made after answering the read probe.
     - None in the design. The read is ordered at the probe answer, which
       the reference model must follow.
     - ``model_nc_read_exclusive.txt``
   * - An E holder answered a read probe, wrote, and went down. The line was
       not poisoned and a later read returned stale data with status OK.
     - The model's link down was corrected to count the answers given to
       the running transaction. An E holder keeps ownership after a read
       probe, as the entry still says, so the line is poisoned.
     - ``model_link_down_read_probe.txt``
   * - The owner went down after a request to its line was allocated and
       before that request's lookup. The lookup probed the downed socket and
       hung.
     - The model was corrected to the specification: probes to a downed
       socket count as answered, and the owner named by the entry poisons
       the data.
     - ``model_link_down_before_lookup.txt``
   * - Directed mode began while a read that started in warm-up still waited
       for the answer of a socket whose dirty data was in it. The link went
       down and the read returned stale data with status OK.
     - A transaction that probed by broadcast poisons its data for a lost
       answer (R30).
     - ``model_link_down_warmup.txt``
   * - A read that hit way 0 in directed mode completed after the warm-up
       clear and wrote way 0, which a warm-up read of another line had
       reserved. A write-back then wrote way 0 invalid after the new line's
       update.
     - Transactions allocated before the clear write no entry after it
       (R29).
     - ``model_warmup_old_update.txt``
   * - Flush done was sent while a write-back issued before the flush-cache
       probe was still outstanding, and directed mode began with its line
       listed nowhere.
     - Flush done waits for it (R31).
     - ``model_flush_done_writeback.txt``

The rules of design review rows R15, R16 and R18 are in the protocol model,
and their covers show that each situation is reached. Their
step lists are ``model_upgrade_dirty_owner.txt`` (R15),
``model_writeback_second_probe.txt`` (R16) and ``model_nc_probe_requester.txt``
(R18).


Results
-------

Each run reported "No error found" and reached every cover it checks. Times
are the verifier's own, without generating and compiling the C, on four
threads of the shared 8-core build host, and the load average during the run
is given because it changes the time by a factor of three or more.

=====================  ==========  =======  ============  ===========================================
model and scope        states      time     load average  make target
=====================  ==========  =======  ============  ===========================================
protocol, directed     1,144,066   129 s    30 to 95      ``make model-vhn_protocol-directed``
protocol, directed_io  267,968     39 s     about 35      ``make model-vhn_protocol-directed_io``
protocol, link_down    446,756     32 s     about 35      ``make model-vhn_protocol-link_down``
protocol, warm_up      1,063,438   284 s    85 to 107     ``make model-vhn_protocol-warm_up``
protocol, mode_return  431,432     96 s     90 to 98      ``make model-vhn_protocol-mode_return``
protocol, broadcast    1,215,474   276 s    85 to 115     ``make model-vhn_protocol-broadcast``
pipeline               1,681,013   190 s    about 95      ``make model-vhn_pf_pipe``
=====================  ==========  =======  ============  ===========================================

Repeats of the directed_io and link_down runs at load averages of 135 to 170
reached the same states in 127 s and 152 s. The warm_up and broadcast runs,
which took over 270 s, can therefore pass the five-minute limit on a host
busier than the one they were measured on.

Each rule below was removed from a copy of a model, which was then run in
the scope named, to show that the scope finds the failure the rule prevents.

=============================================  ============  ==================================  ========
rule removed                                   scope         failure                             states
=============================================  ============  ==================================  ========
replay on a stale victim (R27)                 pipeline      deadlock                            583,198
early release of a queued eviction (R28)       pipeline      deadlock                            666,502
no filter writes after the warm-up clear from  mode_return   directed mode lists every holder    495,113
older transactions (R29)
poison for a transaction that probed by        warm_up       read returned a stale value         153,197
broadcast (R30)
flush done waits for earlier write-backs       warm_up       directed mode lists every holder    45,946
(R31)
=============================================  ============  ==================================  ========


Rules in the RTL
----------------

The rules that the models added to the specification (design review rows
R27 to R31) were read against the RTL. Each is implemented as the table
gives, and each top-level test named reaches the logic of its rule.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - row
     - logic
     - test
   * - R27
     - In ``vhn_pf`` an update head does not issue while ``same_set`` shows
       a lookup of its set in P2 or P3 (``update_req``).
     - ``model_update_in_lookup_window``
   * - R28
     - In ``vhn_bie`` a queued victim whose way an accepted update writes
       invalid is dropped and its waiter released (``gone_now``, ``drop``).
       In ``vhn_tracker`` a chained eviction leaves its chain when such an
       update matches its line and way (``inval_valid_q``,
       ``inval_prev_valid_q``) or a lookup finds its line absent
       (``absent_valid_q``), and an eviction chained behind an entry that
       has left its line absent is gone at once (``ev_clear_at_alloc``).
     - ``model_update_in_lookup_window``, ``model_queued_eviction``
   * - R29
     - In ``vhn_pf`` the RAM write of an update is enabled only by
       ``update_fresh``, which the transaction's own lookup result sets and
       every clear resets (``fresh_q``), and the pending row is freed either
       way. In ``vhn_reconfig`` the state ``ST_WARM_SNAP`` waits for
       ``trk_snap_empty`` before the flush-cache probes.
     - ``model_warmup_old_update_writeback``, ``model_warmup_old_update``
   * - R30
     - In ``vhn_trk_result`` ``q_poison`` is set for a target lost after a
       broadcast or uncorrectable lookup. In ``vhn_trk_entry`` a lost
       write-back requester looked up by broadcast is poisoned in ``S_PULLW``
       (``wb_owned``), and a lost upgrader
       at its data step in ``S_DATA`` or at its acknowledgment
       (``upg_late_loss``).
     - ``model_link_down_warmup``, ``ras_upgrade_lost``,
       ``model_upgrade_lost_at_ack``
   * - R31
     - The rule binds the socket, and the socket models follow it
       (``flush_progress``). In ``vhn_reconfig`` the state ``ST_WARM_WAIT``
       ends only when every flushed socket has answered.
     - ``model_flush_done_writeback``

The RTL differs from the models in two places. For R27 it holds the update
instead of replaying the lookup, which removes the same cycle. For R29 it
decides by the lookup and not by the allocation, so a transaction allocated
before the clear whose lookup comes after it still writes its entry. That
lookup read the cleared filter and reserved its way after the clear, so the
entry is correct, but the specification states the rule by allocation.

``model_stale_victim`` and ``model_queued_eviction`` never hold an update
behind a lookup, and the second releases its victims only once they are
chained. ``model_update_in_lookup_window`` reaches the other cases. A miss
on C waits behind a partial write of C whose pulled data is held, and the
held data is released at 100 offsets from the invalidating probe of A that
a posted write to A sends. In ``model_warmup_old_update`` the old read's
update comes before the new line's update and is overwritten by it, so
``model_warmup_old_update_writeback`` holds the pulled data of the flush's
write-back of B until the new line's update has passed.
``ras_upgrade_lost`` loses the upgrader before its data step and
``model_upgrade_lost_at_ack`` loses it at its acknowledgment.

Each rule was then taken out of a copy of the tree, one line at a time, and
the test named for it was run (``bash dv/mutants/run.sh
dv/mutants/rules.tsv``). These rows are not among the 30 drawn mutants, and
a row that still passes is waived in its table with the reason.

=====  =======================================  =====================================  ==============================
row    taken out                                test                                   result
=====  =======================================  =====================================  ==============================
R27a   update wait for a same-set lookup        ``model_update_in_lookup_window``      passes, R28 frees the eviction
R28a   drop of a queued victim in the engine    ``model_update_in_lookup_window``      deadlock
R28b   release when chained behind an entry     ``model_update_in_lookup_window``      deadlock
       that left the line absent
R28c   release of a chained eviction by an      ``model_update_in_lookup_window``      deadlock
       update of its way
R28d   as R28c                                  ``model_queued_eviction``              deadlock
R29a   write gate of updates from before the    ``model_warmup_old_update``            passes, the stale entry is
       clear                                                                           overwritten
R29b   wait for older transactions before the   ``model_warmup_old_update``            reconfiguration checker fails
       flush
R29c   as R29a                                  ``model_warmup_old_update_writeback``  directed mode starts with A
                                                                                       held and unlisted
R30a   poison for a target lost after a         ``model_link_down_warmup``             read returned with status OK
       broadcast lookup
R30b   poison of a lost upgrader at its data    ``ras_upgrade_lost``                   passes, poisoned at the
       step                                                                            acknowledgment
R30c   poison of a lost upgrader at its         ``ras_upgrade_lost``                   passes, poisoned at the data
       acknowledgment                                                                  step
R30d   as R30c                                  ``model_upgrade_lost_at_ack``          line not written poisoned
R31a   wait of the home for every flush done    ``model_flush_done_writeback``         reconfiguration checker fails
R31b   wait of the socket model for its         ``model_flush_done_writeback``         directed mode entered while
       outstanding write-backs                                                         the write-back was held
=====  =======================================  =====================================  ==============================

A deadlock is reported by the posted-write order and progress checkers.


Running
-------

``make model`` generates C with Rumur into ``build/model``, compiles it with
``-O2 -mcx16``, and runs one verifier at a time on four threads. A run fails
when the verifier reports an error, misses a cover, or runs past five
minutes. ``make model-vhn_pf_pipe`` and ``make model-vhn_protocol-SCOPE``
run one model or scope. The target is not part of CI.


Test case format
----------------

A test case file has one step per line. A message step is
``sender receiver channel message line values``: sockets are ``s0`` to
``s3``, the home is ``home``, and in probe-filter unit tests the tracker is
``trk`` and the filter ``pf``. Channels are ``REQ``, ``PRB`` and ``RSP``, or
``P0`` (op accepted) and ``P3`` (result) for the filter. Messages use the
names of the message and probe-filter include files. Lines are letters, and
values are ``name=value`` pairs. A ``set`` line gives the state before the
first step, an ``event`` line a change that is not a message (a store, a link
down, a command), and an ``expect`` line a check. Text after ``#`` is a
comment.
