Formal verification
===================

The credit loops of the ingress and egress, the line serialization and
progress of the tracker, its posted-write order unit, the schedulers of its
probe-filter ports and the way-disable sweep engine are checked with
SymbiYosys on the unit RTL itself. Each unit is instantiated in a harness
under ``dv/formal`` that leaves its inputs free, constrains them with
assumptions that model its neighbours, and states the properties as
immediate assertions, because the SystemVerilog front end of Yosys takes no
sequences. Every property of the design that a harness proves
is also written as a concurrent assertion in a bound checker, so it is
checked in every simulation as well.

``make formal`` runs every job in parallel, writes the job folders and logs
to ``build/formal``, prints one status line per job and a count, and fails
when a job fails, stays undecided or passes its timeout. The timeout is
1,200 seconds for the tracker jobs, the order proof and the sweep bound, and
420 seconds for the others. A job is one task of a ``.sby`` file and is named
``<file>-<task>``, so that ``make formal-tracker-order8`` runs a single job. The sweep bound uses
property-directed reachability (``abc pdr``), the tracker jobs ``dwell``
and ``work`` use the ``smtbmc`` engine with Yices, and all other jobs use it
with Bitwuzla.


Harnesses
---------

============================  =========  ================================  =====================================================
harness                       unit       sizes                             environment
============================  =========  ================================  =====================================================
``vhn_ingress_formal.sv``     ingress    shipped: 8 ports, REQ buffers     A socket sends on REQ or RSP only while it holds a
                                         of 8 and RSP buffers of 7,        credit and ``home_ready`` is high, and zeroes its
                                         ``TRK_N`` 8 for the merge vector  counters while ``home_ready`` is low. ``home_ready``,
                                                                           pool room, port enables, the hold and both data-port
                                                                           readies are free. Line data and masks are zero.
``vhn_egress_formal.sv``      egress     shipped: 8 ports                  Each link has a PRB and an RSP buffer of a depth from
                                                                           1 to 31 that is fixed for the run. It grants its free
                                                                           space only while ``home_ready`` is high, frees
                                                                           buffered flits at any time and starts again full when
                                                                           ``home_ready`` falls. Probes, responses, slot reads and
                                                                           ``home_ready`` are free. Line data is zero.
``vhn_tracker_formal.sv``     tracker    ``TRK_N`` 8 (pools 4, 2, 2) and   Ingress picks only when ``trk_gen_ok`` or, for a
                                         ``TRK_N`` 4 (pools 2, 1, 1);      write-back, ``trk_wb_ok`` allowed it, and the pick
                                         request and victim lines take     reaches cycle 3 two cycles later. Every answer goes
                                         four values                       only to an entry whose state waits for it: lookup
                                                                           result, probe completion, update done, read data,
                                                                           write done, merge done, eviction release,
                                                                           write response, ``RSP_COMP_ACK`` and
                                                                           ``RSP_WR_DATA``. A write response names the buffer
                                                                           line of a performed posted write, which is the low
                                                                           bits of its tracker index. Mode, epoch, socket
                                                                           enables, evictions and every ready are free. In the
                                                                           lost and cover jobs a port can be lost in any cycle
                                                                           and stays lost. A lost port sends no response, and
                                                                           a probe completion names lost sockets freely. The
                                                                           merge unit's cancel ready is free, and merge done
                                                                           comes only after the cancel was taken.
``vhn_order_formal.sv``       order      ``TRK_N`` 4, two sources and two  A request is allocated into a free index, in the
                              unit       streams, each write in the        current epoch, which flips only after ``flip_ok``
                                         buffer line of its own index      and with no allocation around the flip. A posted
                                                                           write is performed once after its hold has fallen
                                                                           and gets one write response after that. It retires
                                                                           after its response, or unperformed once its hold
                                                                           has fallen (a lost requester). A barrier retires
                                                                           once its hold has fallen, and other requests at any
                                                                           time. No write moves to another buffer line.
``vhn_sweep_formal.sv``       sweep      4 sets (2 in the bound and        A sweep is started only while none runs. Each
                              engine     cover jobs), 16 ways              accepted read gets exactly one report, 3 to 6
                                                                           cycles later, with free ways and tags. Stop, filter
                                                                           ready and victim ready are free. In the bound job a
                                                                           read is accepted by its second cycle and a victim
                                                                           taken by its second cycle.
``vhn_pick_formal.sv``        filter     4 entries (the top one is the     An entry starts to wait for the port on a free bank
                              port       eviction pool), 2 banks           and keeps its bank and class until its op is taken.
                              pickers                                      Bank room is free, but a bank is never without room
                                                                           for more than 3 cycles in a row. The port takes the
                                                                           offer whenever the offered op's bank has room. In the
                                                                           lookup job a sweep read takes the slot of a sweep
                                                                           turn at most once in 4 cycles, and an eviction starts
                                                                           to wait only against a request lookup taken before.
============================  =========  ================================  =====================================================

In the tracker jobs ``order8``, ``order4``, ``progress``, ``handoff``,
``line`` and ``dwell`` no port is lost (``ras_port_lost`` is zero). Sync
flood is low in every harness, and every line that reaches the ingress data
lane is expected. The cancel ready of the merge unit (``aio_cancel_ready``)
is a free input, so a merge whose requester was lost can owe its cancel for
any number of cycles, as it can behind a busy merge unit (design review
R63).

For the progress, lost, cover and dwell jobs the tracker harness is built
with ``ENV_BOUND`` = 1. Each answer then comes at most one cycle after its
entry starts to wait for it, every ready is high while its request is valid,
every egress response queue has room, and no lookup returns ``PFR_REPLAY``.
The merge unit takes an offered cancel within 3 cycles. In the lost job the
answers of a lost port are not given.

The ``line``, ``dwell`` and ``work`` jobs build the harness with ``LINE`` =
1 at ``TRK_N`` 4, ``line`` in the free environment and the other two in the
bounded one. They state their properties for k-induction, of depth 8 for
``line`` and 10 for the others, and assert the invariants that make the
induction close (T7 and T8 in the table below). The ``work`` job adds the
work bound W1 (``WORK`` = 1). The ``dwell`` and ``work`` jobs use the
``smtbmc`` engine with Yices, the other tracker jobs Bitwuzla.

The way-disable sweep port of the tracker is tied off in every tracker job
except ``borrow`` and ``borrowcover``, which build the harness with
``BORROW`` = 1 at ``TRK_N`` 8. There, sweep evictions, their fields and
``rcfg_sw_hold`` are free, ``TRK_SWEEP_N`` is 2 (general entries 2 and 3),
and only the borrow properties (B1) are asserted, because the line
properties T1 to T3 are not inductive.


Properties and results
----------------------

Run times are the wall-clock times of one ``make formal`` with the nine jobs
of that time in parallel on a shared machine with eight cores. The tracker jobs were
last run with the order unit in place, on the same machine under a load
of 40 to 60 runnable processes, and their limit is 1,200 s. The cover jobs took 15 s
(egress), 252 s (ingress, most of it spent writing the traces), 68 s
(tracker) and 65 s (tracker hand-off). After the RSP buffer was rebuilt from
flops, the ingress jobs were run again on a machine loaded far beyond its
cores. The proof took between 33 s and 116 s and the cover 328 s. In a full
``make formal`` at that load the ingress cover and the tracker progress job
passed the 420-second timeout, and both passed when run again two at a time.

The order, sweep and lost jobs were run beside other work under a load
average of 75 to 135 on the eight cores, so their times are far above those
of an idle machine. The sweep proof took 56 s, the sweep bound 373 s, the
sweep cover 22 s, the order cover 164 s and the tracker cover, which now
loses ports, 1,088 s. The lost job took 835 s and the order proof 224 s. At
that load the order proof did not finish 8 cycles deep within 20 minutes,
and the progress job with T5 added did not finish within 50 minutes, so T5
is checked in the lost job. A full ``make formal`` with all 15 jobs has not
been run at that load, and the 8-minute aim for it is not shown.

The jobs changed last (the order proof and cover, the borrow proof and cover,
and the tracker jobs with T6) were run on their own, each with the same
``.sby`` task that ``make formal`` runs, under a load average of about 100 to
120 on the eight cores. At that load their wall-clock times were five to ten
times their process times, so the results give process times for them. The
order proof took 87 s, the order cover 57 s, the borrow proof 28 s and the
borrow cover 47 s. The tracker jobs took 100 s (``order8``), 151 s
(``order4``) and 61 s (``lost``). The progress job passed its 1,200-second
limit twice at that load, with no failed assertion in the first 15 of its 16
cycles, so T6 is shown by the other three. A full ``make formal`` has not
been run with them, so the 5-minute limit for it on an idle machine is not
shown.

The filter port jobs were added last and run in a full ``make formal`` of
all 20 jobs, under a load average of 80 to 135 on the eight cores. That run
took about 23 minutes. Five jobs passed their timeouts at that load
(ingress proof and cover, order cover, and the tracker jobs ``order4`` and
``progress``), so the 10-minute aim for ``make formal`` is not shown. Run
again two at a time, the ingress proof passed in 65 s and the order cover
in 132 s. The filter port jobs were run again alone after the change to the
schedulers, two at a time under a load average of about 100. They took 21 s
(update), 112 s (lookup) and 3 s (update with room kept) of wall-clock
time.

After the cancel ready of the merge unit was made a free input and the
``line``, ``dwell`` and ``work`` jobs were added, the tracker jobs were run
again one or two at a time under a load average of about 15 to 60 on the
eight cores. Their wall-clock times were 94 s (``order8``), 105 s
(``order4``), 128 s (``progress``), 38 s (``lost``), 79 s (``cover``), 71 s (``handoff``), 26 s
(``borrow``), 44 s (``borrowcover``), 23 s (``line``), 254 s
(``dwell``) and 515 s (``work``). A full ``make formal`` has not been run
with them, so its time on eight cores with these jobs is not shown.

.. list-table::
   :header-rows: 1
   :widths: 6 44 26 24

   * - id
     - property
     - simulator assertions
     - result
   * - I1
     - For every port, the socket's REQ credits plus the requests it has in
       the home never exceed 8, and its RSP credits plus responses never
       exceed 8 (7 in the buffer, and the line register holds one response
       past it).
     - ``a_req_no_overflow``, ``a_rsp_no_overflow``
     - proved, k-induction of depth 2, 69 s
   * - I2
     - No request, response header or response line is pushed into a full
       buffer, and buffer levels and owed credits stay within the buffer
       depth.
     - ``a_req_no_drop``, ``a_rsp_hdr_no_drop``, ``a_rsp_line_no_drop``,
       ``a_req_level``, ``a_rsp_level``, ``a_req_owed``, ``a_rsp_owed``
     - proved with I1
   * - I3
     - While the home is live, socket credits, buffer level, owed credits and
       the credit pulse in flight add up to the buffer depth per port and
       buffer. The requests a socket counts in the home are the buffer level
       plus the pick in cycle 1, and its responses the header level plus the
       line register. The line buffer holds exactly one line per buffered
       data header, also while the buffers are flushed, and a data header at
       the head is always offered to the data lane. While the home is not
       live nothing is held, owed or picked.
     - ``a_req_loop``, ``a_rsp_loop``, ``a_req_held``, ``a_rsp_held``,
       ``a_req_picked_owed``, ``a_rsp_lines``, ``a_rsp_line_offered``,
       ``a_rsp_pointers``, ``a_req_quiet``, ``a_rsp_quiet``,
       ``a_idle_stages``
     - proved with I1
   * - E1
     - A probe or response is sent only while the link's count of credits
       held by the home is above zero.
     - ``a_prb_credit``, ``a_rsp_credit``
     - proved, k-induction of depth 2, 38 s
   * - E2
     - The home's credit counter plus the flit in its output register equals
       the link's count, which never exceeds 31, so the counter neither
       underflows nor wraps.
     - ``a_prb_counter``, ``a_rsp_counter``, ``a_prb_link_limit``,
       ``a_rsp_link_limit``
     - proved with E1
   * - T1
     - At most one entry of a line is the head (linked and not chained).
     - ``a_one_head``
     - proved, k-induction of depth 8 at ``TRK_N`` 4 (``line``), 23 s.
       Bounded: 11 cycles from reset at ``TRK_N`` 8, 479 s, and
       16 cycles at ``TRK_N`` 4, 664 s
   * - T2
     - The head is the oldest linked entry of its line, so chained requests
       become head in allocation order. An eviction allocated in the same
       cycle as a request on its line counts as the older one, because its
       handshake came first.
     - ``a_head_oldest``
     - proved with T1
   * - T3
     - A chained entry, and an entry that has handed its line on, requests no
       lookup, update, probe, memory read or write, reservation or response.
     - ``a_chained_quiet``, ``a_handed_quiet``
     - proved with T1
   * - T7
     - The chain of a line runs from its head to its tail in allocation
       order. A chained entry waits for the youngest older entry of its
       line, or for one whose release was announced in the previous cycle,
       no two chained entries wait for the same entry, and every line in
       use has a tail, which is its youngest entry.
     - ``a_chain_link``, ``a_chain_unique``, ``a_chain_order``,
       ``a_line_tail``
     - proved with T1, as invariants of its induction
   * - T8
     - The room of the general and write-back pools equals their idle
       entries less the picks on their way to allocation and the releases
       not yet counted, so it is never negative, and an allocation always
       finds an idle entry of its pool.
     - ``a_alloc_idle``, ``a_ev_idle``. The room count itself is not checked
       in simulation, where sweep borrows change it.
     - proved with T1, as invariants of its induction
   * - T4
     - With the bounded environment, no entry stays more than
       ``TRK_N`` + 4 = 8 cycles in one state other than idle, chained and
       the order wait.
     - ``a_dwell``, with a limit of 4,096 cycles
     - proved, k-induction of depth 10 at ``TRK_N`` 4 (``dwell``), 254 s.
       Bounded: 16 cycles from reset at ``TRK_N`` 4, 766 s
   * - T5
     - An entry leaves the order wait in the cycle after its order hold
       (``ord_hold``) falls.
     - ``a_order_exit``
     - proved with T4, and bounded with L1
   * - W1
     - With the bounded environment, an entry spends less than
       19 x (``TRK_N`` + 4) = 152 cycles of its life outside the chain and
       order waits. Its states follow a fixed rank and each lasts less than
       ``TRK_N`` + 4 cycles (T4).
     - ``a_state_order``, which allows a lookup replay and the memory
       write of a requester lost in its acknowledgment wait, and
       ``a_own_work`` with a limit of 21 x 4,096 cycles
     - proved, k-induction of depth 10 at ``TRK_N`` 4 (``work``), 515 s
   * - L1
     - With the bounded environment and ports lost at any time, an entry
       that waits on the pulled data or ``RSP_COMP_ACK`` of a lost port
       stops waiting within 3 cycles, and T4 and T5 still hold although a
       lost port answers nothing.
     - ``a_lost_terminated``, ``a_dwell``, ``a_order_exit``
     - bounded: 12 cycles from reset at ``TRK_N`` 4, 835 s
   * - L2
     - An entry retires only while it is valid, so never twice for one
       allocation, also when its port is lost.
     - ``a_retire_valid``
     - bounded with L1
   * - O1
     - An entry leaves the order only when nothing older of its source
       holds it: an unperformed non-relaxed posted write of its stream, an
       unperformed posted write of the other epoch, or a fence whose hold
       has not fallen. A fence waits until every older posted write of its
       source is performed, a flush until every one has retired, and both
       until the previous barrier of their kind has been released.
     - ``a_order_passed``
     - bounded: 8 cycles from reset at ``TRK_N`` 4, 87 s of process
       time
   * - O2
     - Once nothing holds an entry by the rules of O1, its hold falls
       within 3 cycles, as long as its write has not been performed. The
       tracker reports a retirement to the order unit a cycle late, so its
       checker allows 4.
     - ``a_order_lag``, and ``a_order_hold`` with a limit of 4,096 cycles
     - bounded with O1
   * - O3
     - Once the hold of an entry has fallen, it stays low until the write of
       the entry is performed.
     - ``a_order_hold_kept``
     - bounded with O1
   * - T6
     - An entry is in the order wait only while its write has not been
       performed, so the tracker never reads a hold that has risen again.
     - ``a_order_unperformed``
     - bounded with T1, and with L1
   * - B1
     - The sweep holds only entries among the top ``TRK_SWEEP_N`` of the
       general pool, as many as its borrow count, and the count never
       exceeds ``TRK_SWEEP_N``. Every entry of that range that runs an
       eviction is held. A sweep eviction is allocated only into a held entry
       that is free, and a request never into a held entry.
     - ``a_sweep_range``, ``a_sweep_count``, ``a_sweep_limit``,
       ``a_sweep_ev_held``, ``a_sweep_alloc``, ``a_sweep_held``
     - proved, k-induction of depth 4 at ``TRK_N`` 8 and ``TRK_SWEEP_N`` 2,
       28 s of process time
   * - P1
     - Every op that waits for a probe-filter port, an eviction's as well as
       a request's, is taken within (2N)(G + 1) = 32 cycles on the update
       port and 4(N - E)(G + 1) = 48 cycles on the lookup port, with
       ``TRK_N`` N 4, E 1 eviction-pool entry and banks without room for
       at most G 3 cycles in a row. On the lookup port the cycles in which
       the filter refuses an offer are not counted.
     - ``a_filter_lookup_wait``, ``a_filter_update_wait``, counted the same
       way with G 3
     - update: proved, k-induction of depth 34, 23 s of process time.
       Lookup: no failure in 50 cycles from reset, induction does not
       close, 151 s (see `Filter port waits`_)
   * - P2
     - While every bank has room, an update is taken within 2 x 4 = 8
       cycles, two heads for each entry.
     - ``a_filter_update_room``, with a limit of 2 x ``TRK_N`` cycles and
       the cycles in which the filter refuses the port not counted
     - proved, k-induction of depth 12, 4 s of process time
   * - S1
     - A sweep reads every set once, in order, and no set after a stop. A
       sweep that was not stopped has read every set when it ends.
     - ``a_sweep_set_order``, ``a_sweep_all_sets``, and
       ``a_sweep_start_idle`` for the harness assumption
     - proved, k-induction of depth 4 at 4 sets, 56 s
   * - S2
     - One read is in the filter at a time. Each report answers it, and
       arrives only when every victim of the last one has been taken.
     - ``a_sweep_one_read``, ``a_sweep_report``
     - proved with S1
   * - S3
     - Every reported way is handed to the back-invalidation engine exactly
       once, lowest way first, with the tag of that way and the set of the
       read.
     - ``a_sweep_victim_owed``, ``a_sweep_victim_line``
     - proved with S1
   * - S4
     - With the bounded filter and engine, a sweep of 2 sets ends within
       2 × (2 + 6 + 16 × 2) + 2 = 82 cycles of its start.
     - ``a_sweep_own_cycles`` counts the cycles in which the sweep waits on
       neither, which is the part of S4 that holds whatever the filter and
       engine do, against a limit of 18 cycles per set plus 2
     - proved by property-directed reachability at 2 sets, 373 s

The harness of the egress also proves two facts about its own link model,
that the link's free space, buffered flits and granted credits add up to its
depth and that its buffer never overflows. They describe the model rather
than the design and have no simulator counterpart. The simulator's link
model checks its buffer itself.

Cover tasks show that the assumptions leave the interesting states
reachable. They reach a full REQ buffer, a full RSP buffer with four lines in
the line buffer, a full link buffer and a send on the last credit, a request
and an eviction chained behind another entry, a line hand-off to a chained
entry, a probe answer, an exit from the order wait, the termination and
retirement of an entry of a lost port, a cancel that the merge unit holds
back (step 11) and a retirement under the bounded environment. In the order
unit they reach a posted write, a fence and a flush
released after an older entry of their source (step 6), a whole fence and
flush sequence of one source (step 10) and a performed write whose hold rises
again (step 6), and in the sweep engine a
sweep that reads every set, a set with all 16 ways to evict and a stopped
sweep. The borrow cover reaches a sweep that holds both entries of its range
with an eviction in each (step 5) and a held entry that goes back to the
general pool (step 8).

Each proof was also run once on a copy of the RTL with a planted one-line
fault, and each failed: a probe sent without a credit check (egress), eight
initial credits raised to nine (ingress), a line left in the line buffer when
its header is flushed (ingress, the induction step fails on the line count),
every request allocated as the
head of its line (tracker order), a completion acknowledgment ignored
unless a read is outstanding (tracker progress, caught at cycle 15), and a
sweep that goes on reading after its last set (sweep proof, the induction
step fails), a posted write that ignores an open fence (order proof,
caught at cycle 3), and a borrow count that is not lowered when a held entry
goes back (borrow proof, the induction step fails). The line job was run
against the same fault as the tracker order job, every request allocated as
the head of its line, and T1 and T2 fail at step 6 of its base case. The
lost, dwell and sweep bound jobs have not been run against a planted fault.


Bound on retirement
-------------------

The interface specification (Timeouts) bounds the retirement of an entry in
two parts. An entry that is the head of its line retires within its own
waits on the sockets, memory and schedulers once nothing holds it in the
posted-write order, and an entry that k other entries are ahead of, on its
line or in its order, retires within k + 1 such periods.

The ``work`` job proves the first part at ``TRK_N`` 4 with the bounded
environment (W1). An entry works on its own in every state except the chain
wait and the order wait. Each state of its own work lasts less than
``TRK_N`` + 4 = 8 cycles (T4). The states of an entry follow a fixed rank, in
which a posted write's filter update comes before its order wait and every
other request's after its data steps, and an entry never enters a state of
lower rank, so it passes at most 18 state changes. An entry therefore works
on its own for less than 19 x 8 = 152 cycles in its whole life. The harness
counts these cycles per entry, the work done before the current state and
the state changes, and asserts them against each other so that the
induction closes.

The second part is argued from what an entry waits for. A chained entry
waits for the youngest older entry of its line (T7), which hands the line
on or retires at most 152 cycles of its own work after it became the head,
and the waiting entry sees the release one cycle later. An entry in the
order wait waits only for older posted writes and barriers of its source
(O1), its hold falls within 4 cycles of the last of them (O2), and it leaves
the wait in the next cycle (T5). Every entry that an entry waits for is
older, so a chain of waits passes through at most ``TRK_N`` - 1 other
entries, and each adds at most 152 + 4 + 1 = 157 cycles. Every entry
therefore retires within ``TRK_N`` x 157 = 628 cycles of its allocation at
``TRK_N`` 4. T1 to T5, T7 and W1 are proved, and O1 and O2 are bounded
checks of the order unit alone, so the composition rests on those bounded
checks and is argued here rather than asserted in a harness. The bounded
environment keeps every filter bank ready and gives no lookup replay and no
lost port, so the filter port wait of P1, replays and losses (L1) lie
outside W1. The rule at the shipped size is given in the interface
specification under timeouts.


Hold of a performed write
-------------------------

The epoch hold of a posted write is high while the epoch bit of the write
matches the current epoch and its source has unperformed writes of the
other epoch. The bit is kept until the write retires, and the hold does not
depend on whether the write has been performed. A performed write that still
waits for its write response therefore sees its hold rise again after two
epoch flips, because its bit then matches the current epoch again. The order
cover reaches this at step 6: a write is performed, the epoch flips, the
source allocates a write in the new epoch, and the epoch flips back while
that write is unperformed. The epoch counts are not affected, because a
write leaves them when it is performed.

The tracker reads the hold only in the order wait, and a posted write leaves
that wait before it pulls its data, so before it is performed. O3 shows that
a hold that has fallen stays low until the performance, and T6 that no entry
is in the order wait after it. A hold that rises again is therefore never
read, and the order properties are stated for the whole life of an entry
except O2, which ends at the performance.


Filter port waits
-----------------

The lookup and update schedulers (``vhn_trk_pick_sweep``) offer only ops
whose bank has room. The turn and each class pointer stay on the head of
their class until it is taken, and a head whose bank has no room is owed
the next room of its bank while a spare pick serves other entries (see the
microarchitecture document, under schedulers). An owed head is therefore
taken within G + 1 cycles, where G is the longest run of cycles without room
in its bank. Each entry ahead of an op in its class is served as head at
most once before it, because the pointer then moves past that entry. On
the update port a sweep head can come before each of them and before the
op itself, so the op is taken within 2N heads, (2N)(G + 1) cycles. On the
lookup port the sweep, eviction-pool and other heads take turns, and an op
is taken within 4(N - E) heads, with E entries in the eviction pool. With
N 4, E 1 and G 3 the limits are 32 cycles for an update and 48 for a
lookup. The count includes the sweep head that is being served when the op
starts to wait, because that entry can wait again later as an entry ahead
of the op in its class. A limit of 28 cycles on the update port fails at
step 30 in this way.

On the lookup port the cycles in which the filter refuses an offer are not
counted. An offer must be held until it is taken, and the harness lets a
sweep read take the slot of a held lookup once in 4 cycles, in exactly the
cycles in which its bank has room, also once in 4 cycles. No scheduler can
bound that wait, and whether the bank queues and the sweep can produce the
pattern is not shown. On the update port the filter never refuses an
offer, and the harness asserts this.

The lookup job finds no failure in 50 cycles from reset, but its
k-induction does not close. Because refused cycles are not counted, a wait
can be longer than the induction window, and invariants that tie the count
to the state of the scheduler have not been written. P2 holds only while
every bank has room. When another bank refuses, an op whose own bank keeps
room waits for the owed heads ahead of it, as P1 allows, and the former
limit of 2N + 2 cycles for such an op fails at step 12.

The ``hammer_bank`` test runs at ``TRK_N`` 32 with a filter of 16 sets. Four
ports store to the lines of bank 0 that the others share, and three ports
miss on new lines of bank 0, whose evictions then wait for its room. With
seed 1, evictions waited for bank room in 383 cycles, and the longest wait
of any op for a filter port was 30 cycles, refused cycles included. The
simulator's limits at that size are 256 cycles for an update and 448 for a
lookup, counted as in the proof with G 3. The test fails when no eviction
waits for bank room.


What is not proved
------------------

* The filter port waits of P1 are proved for banks that are never without
  room for more than 3 cycles in a row. The bank queues at the shipped size
  are not shown to keep to that, and on the lookup port the cycles in which
  the filter refuses a held offer are not counted. The lookup bound is a
  bounded check of 50 cycles, not a proof (see `Filter port waits`_).
* Per-line serialization (T1 to T3, T7 and T8) is proved at ``TRK_N`` 4
  only, and is a bounded check at ``TRK_N`` 8. T6 and L1 remain bounded
  checks. Property-directed reachability (``abc pdr``) on the line
  properties alone had reached its tenth frame after about 20 minutes at
  ``TRK_N`` 4 with two line values, and was stopped.
* Per-state dwell (T4), the order exit (T5) and the work bound (W1) are
  proved at ``TRK_N`` 4 only. Earlier versions of the ``dwell`` job run
  with Bitwuzla passed the 1,200-second limit under a load average of 40 to
  70, so the ``dwell`` and ``work`` jobs use Yices.
* The retirement bound of an entry that other entries are ahead of is
  argued from W1, T5 and T7 and the bounded order checks O1 and O2 (see
  `Bound on retirement`_), not asserted as one property.
* W1 and T4 assume answers within one cycle, banks that always have room,
  no lookup replay and no lost port. A replay waits for reservations held
  by other lines, which the harness does not model.
* The posted-write order (O1 to O3) is a bounded check of 8 cycles on the
  order unit alone, with writes that never move to another write-buffer
  line. Within 8 cycles a fence and a flush are each released after an older
  write (order cover, step 6), but a whole fence and flush sequence of one
  source, in which a fence is released after an older write has been
  performed and a flush and a younger write are both released after the
  fence, first appears at step 10 of the order cover. A check 11 cycles deep
  does not fit the time of ``make formal``: the eighth cycle alone took about
  90 s of process time, and a check 10 cycles deep passed its 20-minute
  limit in the ninth cycle on the loaded machine. Property-directed
  reachability on the order harness had reached its ninth frame after 13
  minutes without a result. A proof by induction needs invariants that tie
  the counts, tags and chain pointers of the unit to the harness, which have
  not been written.
* The order seen at the tracker's ports is checked in simulation by the
  bound checker ``vhn_trk_posted_chk``. Data values and the probe-filter
  contents are not covered. The socket protocol is model-checked
  separately.
* The sweep engine is proved alone, and the borrow limit (B1) on the
  tracker with a free sweep port. The sweep queue of the back-invalidation
  engine is checked only in simulation, by the reconfiguration checker. S4
  depends on the filter and the engine answering within their stated
  cycles, which the design does not bound under load.
* A lost port stays lost for the rest of a run in the harness, so a port
  that comes back is covered by simulation only.
* The tracker runs at reduced sizes only. The ingress and egress run at their
  shipped port counts and buffer depths, which are localparams of
  ``vhn_msg.vh``.
