Formal verification
===================

The credit loops of the ingress and egress, the line serialization and
progress of the tracker, its posted-write order unit, the schedulers of its
probe-filter ports, the bank queues of the probe filter, the cancel drain of
the atomics unit and the way-disable sweep engine are checked with SymbiYosys on the unit RTL itself. Each unit is instantiated in a harness
under ``dv/formal`` that leaves its inputs free, constrains them with
assumptions that model its neighbours, and states the properties as
immediate assertions, because the SystemVerilog front end of Yosys takes no
sequences. Every property of the design that a harness proves
is also written as a concurrent assertion in a bound checker, so it is
checked in every simulation as well. The exceptions are B3, B5 and M1, whose
limits hold only under a bound of their harness that the simulation does
not keep, and the invariants that name a harness's own history.

``make formal`` runs every job in parallel, writes the job folders and logs
to ``build/formal``, prints one status line per job and a count, and fails
when a job fails, stays undecided or passes its timeout. The timeout is
1,200 seconds for the tracker jobs, the order proof and the sweep bound, and
420 seconds for the others. A job is one task of a ``.sby`` file and is named
``<file>-<task>``, so that ``make formal-tracker-order8`` runs a single job. The sweep bound uses
property-directed reachability (``abc pdr``), the tracker jobs ``dwell``,
``work``, ``retire`` and ``retirecover`` use the ``smtbmc`` engine with
Yices, and all other jobs use it with Bitwuzla.


Harnesses
---------

Every harness includes ``vhn_formal_reset.svh``, which asserts reset in the
first cycle and leaves it free afterwards, so reset can come again in any
later cycle. The include also gives the qualifier ``check``, high from the
second cycle on while reset is released, under which the properties are
stated.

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
``vhn_order_formal.sv``       order      ``TRK_N`` 4, every source and     A request is allocated into a free index, in the
                              unit       stream, each write in the buffer  current epoch, which flips only after ``flip_ok``
                                         line of its own index             and with no allocation around the flip. A posted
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
                                                                           for more than 12 cycles in a row (F1). The port takes
                                                                           the offer whenever the offered op's bank has room. In
                                                                           the lookup job a sweep read takes the slot of a sweep
                                                                           turn at most once in 4 cycles, and an eviction starts
                                                                           to wait only against a request lookup taken before.
``vhn_bankroom_formal.sv``    probe      16 sets, ``TRK_N`` 4, with the    Every input is free: lookups on the lookup port,
                              filter     shipped bank queues (4 banks of   updates, sweep reads, clears and way enables. The
                                         4 ops)                            answers of the filter are not used.
``vhn_aio_formal.sv``         atomics    shipped: 6 merge entries, 2       The merges in the unit (from pulled data or cancel
                              unit       merges (the general pool of the   to completion) and those offered to it never number
                                         tracker harness at ``TRK_N`` 4)   more than 2. Pulled data, cancels, reset and every
                                                                           ready are free otherwise. Line data, addresses and
                                                                           the old line are zero.
``vhn_alloc_formal.sv``       tracker    ``TRK_N`` 8 (pools 6, 1, 1),      The ingress picks only when ``trk_gen_ok`` or, for a
                              allocator  ``TRK_SWEEP_N`` 2 (general        write-back, ``trk_wb_ok`` allowed it, and the pick
                                         entries 4 and 5)                  reaches cycle 3 two cycles later. Up to two general or
                                                                           write-back entries and the eviction-pool entry retire in
                                                                           any cycle, each only while valid, and a retirement is
                                                                           announced on its release lane in the next cycle, in
                                                                           which the entry is idle. A sweep eviction is offered only
                                                                           from the second cycle of ``rcfg_sw_hold`` and stays until
                                                                           it is taken. Offers, hold and evictions are otherwise
                                                                           free. Lines are zero, so no request is chained.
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
The merge unit takes an offered cancel within 3 cycles, which the atomics
unit's proof shows (M1). In the lost job the answers of a lost port are not
given. A cancel is owed only by a merge whose port was lost, so in the
bounded jobs without loss (``dwell``, ``work``, ``retire``) none is ever
offered, which ``work`` proves as an invariant.

The ``line``, ``dwell`` and ``work`` jobs build the harness with ``LINE`` =
1 at ``TRK_N`` 4, ``line`` in the free environment and the other two in the
bounded one. They state their properties for k-induction, of depth 8 for
``line`` and 10 for the others, and assert the invariants that make the
induction close (T7 and T8 in the table below). The ``work`` job adds the
work bound W1 (``WORK`` = 1). The ``retire`` and ``retirecover`` jobs build
the harness as ``work`` does and add the retirement bound T9 (``RETIRE`` =
1), with the epoch rule of the order harness. Their script turns every
assertion of the harness except those of T9 into an assumption, so they
take what ``work`` proves as given (see `Bound on retirement`_). The ``dwell``, ``work``, ``retire`` and ``retirecover``
jobs use the ``smtbmc`` engine with Yices, the other tracker jobs Bitwuzla.

The way-disable sweep port of the tracker is tied off in every tracker job
except ``borrow`` and ``borrowcover``, which build the harness with
``BORROW`` = 1 at ``TRK_N`` 8. There, sweep evictions, their fields and
``rcfg_sw_hold`` are free, ``TRK_SWEEP_N`` is 2 (general entries 2 and 3),
and only the borrow properties (B1) are asserted, because the line
properties T1 to T3 are not inductive.

The wait of a sweep eviction for a new borrow (B2 and B3) and the share of
freed room between the sweep and the ingress (B4 and B5) are proved on the
allocation unit alone (``vhn_alloc_formal.sv``, jobs ``alloc-borrow``,
``alloc-bound`` and ``alloc-cover``), where the entry table is modelled by
the harness. The ``alloc-bound`` job builds the harness with ``RETIRE_MAX``
= 6, so that no general or write-back entry stays valid for more than 6
cycles, and asserts the wait against ``WAIT_LIMIT`` = 17 and the refusal of
the ingress against ``REFUSE_LIMIT`` = 8. The borrow job closes by
k-induction of depth 12 and the bound job by depth 24, both with invariants
that tie the unit to the harness: the room of each pool against its idle
entries, the picks in flight and the releases not yet counted (T8 with
borrows), the stage registers, the one-hot next-free choices, the borrow
count, the wait as the unit counts it, and the unit's ``ingress_owed_q``
against the harness's own account of borrows made while the ingress was
refused. While a borrow is owed to the sweep, the unit has a candidate, the
room exceeds the pick of cycle 1, and an idle entry of the range is left
after the allocation of the cycle.


Properties and results
----------------------

Every job passed in the last run, in which ``make formal`` ran the jobs two
at a time (``FORMAL_PAR`` = 2) on a shared machine with eight cores under
a load average of about 60. The table gives the result of each job with
its times in that run, in which the wall-clock times were about twice the
process times. The process times of all jobs add up to 1,589 s, and the
longest job, ``tracker-work``, took 350 s of them. On eight cores
``make formal`` therefore lasts about as long as ``tracker-work`` alone. A
full ``make formal`` on eight idle cores was not run.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - job
     - result
     - wall-clock (s)
     - process (s)
   * - ``tracker-work``
     - proved, k-induction of depth 10
     - 792
     - 350
   * - ``tracker-dwell``
     - proved, k-induction of depth 10
     - 592
     - 260
   * - ``ingress-prove``
     - proved, k-induction of depth 2
     - 35
     - 15
   * - ``ingress-cover``
     - cover of 24 steps, every point reached by step 12
     - 144
     - 66
   * - ``egress-prove``
     - proved, k-induction of depth 2
     - 11
     - 5
   * - ``egress-cover``
     - cover of 24 steps, every point reached by step 7
     - 5
     - 2
   * - ``order-prove``
     - proved, k-induction of depth 4
     - 205
     - 95
   * - ``order-cover``
     - cover of 24 steps, every point reached by step 10
     - 171
     - 84
   * - ``tracker-order8``
     - bounded, 11 cycles from reset
     - 121
     - 57
   * - ``tracker-order4``
     - bounded, 16 cycles from reset
     - 195
     - 93
   * - ``tracker-progress``
     - bounded, 16 cycles from reset
     - 356
     - 172
   * - ``tracker-lost``
     - bounded, 12 cycles from reset
     - 94
     - 46
   * - ``tracker-cover``
     - cover of 16 steps, every point reached by step 11
     - 116
     - 61
   * - ``tracker-handoff``
     - cover of 16 steps, every point reached by step 13
     - 105
     - 49
   * - ``tracker-borrow``
     - proved, k-induction of depth 4
     - 43
     - 21
   * - ``tracker-borrowcover``
     - cover of 12 steps, every point reached by step 8
     - 68
     - 33
   * - ``tracker-line``
     - proved, k-induction of depth 8
     - 63
     - 31
   * - ``tracker-retire``
     - proved, k-induction of depth 4
     - 55
     - 31
   * - ``tracker-retirecover``
     - cover of 12 steps, every point reached by step 9
     - 110
     - 66
   * - ``sweep-prove``
     - proved, k-induction of depth 4
     - 3
     - 2
   * - ``sweep-bound``
     - proved, property-directed reachability
     - 15
     - 8
   * - ``sweep-cover``
     - cover of 48 steps, every point reached by step 10
     - 1
     - 0
   * - ``alloc-borrow``
     - proved, k-induction of depth 12
     - 6
     - 3
   * - ``alloc-bound``
     - proved, k-induction of depth 24
     - 30
     - 18
   * - ``alloc-cover``
     - cover of 40 steps, every point reached by step 14
     - 2
     - 1
   * - ``pick-update``
     - proved, k-induction of depth 6
     - 6
     - 4
   * - ``pick-lookup``
     - proved, k-induction of depth 6
     - 7
     - 4
   * - ``pick-updateroom``
     - proved, k-induction of depth 12
     - 5
     - 3
   * - ``bankroom-gap``
     - proved, k-induction of depth 14
     - 11
     - 8
   * - ``aio-prove``
     - proved, k-induction of depth 4
     - 3
     - 1
   * - ``aio-cover``
     - cover of 8 steps, every point reached by step 3
     - 1
     - 0

The table of properties below names the job that proves each property.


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
     - proved, k-induction of depth 2 (``ingress-prove``)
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
     - proved, k-induction of depth 2 (``egress-prove``)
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
     - proved, k-induction of depth 8 at ``TRK_N`` 4 (``tracker-line``).
       Bounded: 11 cycles from reset at ``TRK_N`` 8 (``tracker-order8``)
       and 16 cycles at ``TRK_N`` 4 (``tracker-order4``)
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
     - ``a_dwell``, which does not count the cycles in which the entry or
       one allocated before it waits on memory (data, reservation, memory
       write and final states), nor those under sync flood, with a
       timeout limit of zero or refused eviction room, and does not hold
       the eviction wait (``S_EVW``) to it. An entry with k entries allocated before it
       leaves its state within k + 1 periods of (PROBE + 2 x PULL + 2 x
       CREDIT) x T at the largest ``TIMEOUT`` value of its stay, plus
       4,096 cycles of scheduling per period, a figure of the testbench.
       ``a_order_hold`` counts the order wait of an entry whose
       ``ord_hold`` is high in the same way and holds it to the same limit.
       Neither counts an order wait while an entry allocated before it is
       in the eviction or room wait.
     - proved, k-induction of depth 10 at ``TRK_N`` 4 (``tracker-dwell``).
       Bounded: 16 cycles from reset at ``TRK_N`` 4 (``tracker-progress``)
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
       ``a_own_work``, with a limit of 21 x 4,096 cycles plus one period
       of (PROBE + 2 x PULL + 2 x CREDIT) x T over the counted cycles
       outside the eviction and room waits (see `Bound on retirement`_)
     - proved, k-induction of depth 10 at ``TRK_N`` 4 (``tracker-work``)
   * - T9
     - With the bounded environment, every entry retires within
       ``TRK_N`` x (19 x (``TRK_N`` + 4) + 5) = 628 cycles of its
       allocation. The oldest live entry retires within 157 cycles of
       becoming the oldest.
     - ``a_retire_bound`` and ``a_retire_lead``, with a period of the
       ``a_own_work`` limit plus 5 cycles
     - proved, k-induction of depth 4 at ``TRK_N`` 4 (``tracker-retire``),
       with the properties of ``tracker-work`` and O2 as assumptions (see
       `Bound on retirement`_)
   * - L1
     - With the bounded environment and ports lost at any time, an entry
       that waits on the pulled data or ``RSP_COMP_ACK`` of a lost port
       stops waiting within 3 cycles, and T4 and T5 still hold although a
       lost port answers nothing.
     - ``a_lost_terminated``, ``a_dwell``, ``a_order_exit``
     - bounded: 12 cycles from reset at ``TRK_N`` 4 (``tracker-lost``)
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
     - proved, k-induction of depth 4 at ``TRK_N`` 4 with every source
       and stream (``order-prove``, see `Order unit invariants`_)
   * - O2
     - Once nothing holds an entry by the rules of O1, its hold falls
       within 3 cycles, as long as its write has not been performed. The
       tracker reports a retirement to the order unit a cycle late, so its
       checker allows 4.
     - ``a_order_lag``
     - proved with O1
   * - O3
     - Once the hold of an entry has fallen, it stays low until the write of
       the entry is performed.
     - ``a_order_hold_kept``
     - proved with O1
   * - T6
     - An entry is in the order wait only while its write has not been
       performed, so the tracker never reads a hold that has risen again.
     - ``a_order_unperformed``
     - proved with T9 at ``TRK_N`` 4 with the bounded environment, as an
       invariant of its induction. Bounded with T1 at both sizes, with T4
       and with L1
   * - B1
     - The sweep holds only entries among the top ``TRK_SWEEP_N`` of the
       general pool, as many as its borrow count, and the count never
       exceeds ``TRK_SWEEP_N``. Every entry of that range that runs an
       eviction is held. A sweep eviction is allocated only into a held entry
       that is free, and a request never into a held entry.
     - ``a_sweep_range``, ``a_sweep_count``, ``a_sweep_limit``,
       ``a_sweep_ev_held``, ``a_sweep_alloc``, ``a_sweep_held``
     - proved, k-induction of depth 4 at ``TRK_N`` 8 and ``TRK_SWEEP_N`` 2
       (``tracker-borrow``)
   * - B2
     - A sweep eviction that has waited 8 cycles for a new borrow, below the
       borrow limit, is given an entry in every cycle in which the eviction
       pool leaves the allocation fields free, once an entry of the sweep's
       range that the sweep does not hold has been released while no borrow
       is owed to the ingress (B4). A request is allocated only into an idle
       entry that the sweep does not hold.
     - ``a_sweep_borrow_wait``, ``a_alloc_idle``, ``a_sweep_held``
     - proved, k-induction of depth 12 at ``TRK_N`` 8 and ``TRK_SWEEP_N``
       2 (``alloc-borrow``)
   * - B3
     - With every general and write-back entry valid for at most R
       cycles, a sweep eviction waits for a new borrow at most 8 + R + 3
       cycles, not counting those in which the eviction pool takes the
       allocation fields.
     - none, because simulation has no retirement limit of R cycles.
       ``a_sweep_borrow_wait`` checks B2, from which B3 follows.
     - proved, k-induction of depth 24 at ``TRK_N`` 8 with R 6 and a limit
       of 17 cycles (``alloc-bound``). The limit is exact: a limit of
       16 fails at step 27 of a bounded check, and with R 4 a limit of 15
       is proved and 14 fails at step 25
   * - B4
     - Once the sweep has made a new borrow in a cycle in which
       ``trk_gen_ok`` was low, it makes no further new borrow in a cycle in
       which ``trk_gen_ok`` is low until ``trk_gen_ok`` has been asserted.
     - ``a_sweep_share``
     - proved, k-induction of depth 12 at ``TRK_N`` 8 and ``TRK_SWEEP_N``
       2 (``alloc-borrow``)
   * - B5
     - With every general and write-back entry valid for at most R
       cycles, an ingress that keeps offering a general-pool request is
       refused for at most 8 cycles in a row.
     - none, because simulation has no retirement limit of R cycles
     - proved, k-induction of depth 24 at ``TRK_N`` 8 with R 6
       (``alloc-bound``). The limit is exact: a limit of 7 fails at step
       13 of a bounded check
   * - P1
     - Every op that waits for a probe-filter port, an eviction's as well as
       a request's, is taken within (2N)(G + 1) = 104 cycles on the update
       port and 8(N - E)(G + 1) = 312 cycles on the lookup port, with
       ``TRK_N`` N 4, E 1 eviction-pool entry and banks without room for
       at most G 12 cycles in a row (F1). On the lookup port the cycles in
       which the filter refuses an offer are not counted.
     - ``a_filter_update_wait`` and ``a_filter_lookup_wait``, counted the
       same way with G 12, and ``a_bank_room_gap`` in the filter checker
       for F1
     - proved, k-induction of depth 6 (``pick-update`` and
       ``pick-lookup``, see `Filter port waits`_)
   * - P2
     - While every bank has room, an update is taken within 2 x 4 = 8
       cycles, two heads for each entry.
     - ``a_filter_update_room``, with a limit of 2 x ``TRK_N`` cycles and
       the cycles in which the filter refuses the port not counted
     - proved, k-induction of depth 12 (``pick-updateroom``)
   * - F1
     - Outside a filter clear, a probe-filter bank is never without room
       (``pf_bank_room``) for more than 12 cycles in a row. A bank without
       room holds 3 or 4 ops and needs one or two issues. Each issue can
       wait 2 cycles behind a lookup of its set in P2 and P3 and 3 cycles
       behind the other banks in the issue round-robin.
     - ``a_bank_room_gap`` in the filter checker, with the same limit
     - proved, k-induction of depth 14 at 16 sets (``bankroom-gap``)
   * - M1
     - With at most 2 merges in the atomics unit or offered to it, the unit
       never fills, and it refuses an offered cancel for at most 2 cycles
       in a row, so a cancel is taken within 3 cycles. It refuses a cancel
       only in a cycle with pulled data, or in the first cycle after reset.
     - none, because the limit holds only for 2 merges
     - proved, k-induction of depth 4 (``aio-prove``)
   * - S1
     - A sweep reads every set once, in order, and no set after a stop. A
       sweep that was not stopped has read every set when it ends.
     - ``a_sweep_set_order``, ``a_sweep_all_sets``, and
       ``a_sweep_start_idle`` for the harness assumption
     - proved, k-induction of depth 4 at 4 sets (``sweep-prove``)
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
     - proved by property-directed reachability at 2 sets (``sweep-bound``)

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
unit they reach a posted write released after an older entry of its source
(step 4), a fence and a flush released after one (step 6), a whole fence and
flush sequence of one source (step 10) and a performed write whose hold rises
again (step 6), and in the sweep engine a
sweep that reads every set, a set with all 16 ways to evict and a stopped
sweep. The allocation cover reaches a first borrow owed after the wait
(step 14). The borrow cover reaches a sweep that holds both entries of its range
with an eviction in each (step 5) and a held entry that goes back to the
general pool (step 8). The atomics cover reaches a cancel taken in the
third cycle of its offer (step 3), and the retirement cover the waits of
`Bound on retirement`_.

Each proof was also run once on a copy of the RTL with a planted one-line
fault, and each failed: a probe sent without a credit check (egress), eight
initial credits raised to nine (ingress), a line left in the line buffer when
its header is flushed (ingress, the induction step fails on the line count),
every request allocated as the
head of its line (tracker order), a completion acknowledgment ignored
unless a read is outstanding (tracker progress, caught at cycle 15), and a
sweep that goes on reading after its last set (sweep proof, the induction
step fails), a posted write that ignores an open fence (order proof,
caught at cycle 3), a flush made ready while it still counts one write
(order proof, the induction step fails), a borrow count that is not lowered
when a held entry goes back (borrow proof, the induction step fails), a
lookup scheduler that never stops its spare offers while a head is owed
(caught at cycle 4), and one whose eviction-pool turn never passes to the
request class (caught at cycle 5). The line job was run against the same
fault as the tracker order job, every request allocated as the head of its
line, and T1 and T2 fail at step 6 of its base case. The atomics unit's
proof fails at step 3 of its base case on a copy whose cancel also waits
for a pending old-line read, and with 4 merges in place of 2. The allocation
proof was run on two copies of the allocation unit, one without the
waited borrow's priority and one that never offers the lowest free general
entry to the sweep. Its induction step fails on both. A bounded check of
28 cycles finds B2 violated at step 13 on the first, and on the second a
lemma of the induction (an owed eviction has a candidate) at step 12, and
B2 itself at step 12 once the lemmas are left out. With B2 and its lemmas
left out, the bound job's limit of 17 cycles fails at step 25 on the
first copy. On a copy without the share rule (no ``ingress_owed_q``, and
the harness's tie to it left out), B4 fails at step 9 of the base case of
``alloc-borrow``, while B5 with its limit of 8 holds there in a bounded
check of 40 cycles, so at this size only B4 tells the two apart. The order proof was also run on a copy of the order unit that
picks one fence and one flush as done per cycle across all sources. Its
induction step fails on O2, and its base case of 4 cycles passes. This was
repeated once the harness took requests from every source and stream, with
the same result. The lost,
dwell and sweep bound jobs have not been run against a planted fault.


Bound on retirement
-------------------

The interface specification (Timeouts) bounds the retirement of an entry in
two parts, its own waits as the head of its line and one such period for
each entry ahead of it. The proofs below take the two parts in turn.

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

The ``retire`` job proves the whole bound as one property (T9) at
``TRK_N`` 4 with the bounded environment. Each entry counts the cycles from
its allocation, and the count is asserted below ``TRK_N`` x 157 = 628. The
proof is a k-induction of depth 4. It rests on the oldest live entry, which
has no older entry to wait for:

* A chained entry waits for an older entry of its line, or for one whose
  release was announced in the previous cycle (T7). The oldest entry can
  therefore be chained only while that release is announced, and leaves the
  chain wait in the next cycle.
* Nothing older holds the oldest entry in the posted-write order, so its
  hold falls once it has been the oldest for 4 cycles (O2), and it leaves
  the order wait in the next cycle (T5). A posted write enters the order
  wait only before its write is performed (T6), which O2 requires.
* The chain wait comes before the order wait, so the two waits of the
  oldest entry last at most 4 + 1 = 5 cycles together. With less than 152
  cycles of its own work (W1), it retires within 157 cycles of becoming the
  oldest.
* An entry gains no older entry after its allocation. Its age plus 157
  cycles for each live entry older than it never exceeds
  (``TRK_N`` - 1) x 157 plus the cycles for which the oldest of them has
  been the oldest. Both sides grow by one in every cycle. In a cycle in
  which an older entry retires, the left side drops by 156 (157 less the
  cycle) and the right side by at most 156, because no entry stays the
  oldest for longer. The age therefore stays below ``TRK_N`` x 157.

The harness asserts these steps for every entry as invariants of the
induction, with the transitivity of the allocation order among live
entries. The proof takes two kinds of assumption, each proved in another
job. All properties that the ``work`` job proves
(T1 to T5, T7, T8, W1 and the invariants of their induction) are turned
into assumptions by the job's script. O2 is proved by the order proof on
the order unit alone, with requests from every source and stream.
Retirements reach the order unit a cycle late, so the harness assumes that
the hold of an unperformed entry in the order wait is low once it has been
the oldest for 4 cycles, which is the limit that ``a_order_lag`` checks in
simulation. So that O2 applies, the job also keeps to the epoch rule of the
order proof: each request is allocated in the current epoch, and the epoch
flips only after ``trk_flip_ok`` and with no allocation in the cycle before
or at the flip. The order harness is in epoch 0 after a reset and the
tracker harness in either epoch, which makes no difference because the
order unit treats both epochs alike. The order harness has 4 write-buffer
lines and the tracker harness 16, and the hold does not depend on the line
of a write. The other assumptions of the order harness (see `Harnesses`_)
are kept by the tracker's own logic, which this job does not check.

On copies of the harness with the period one cycle shorter, with the hold
of O2 allowed 6 cycles, and with no chain wait allowed for the oldest entry,
the induction step fails. The copy with the shorter period was run again
with requests from every source and stream, and its induction step fails
at step 4. The ``retirecover`` job reaches, under the same
assumptions, an oldest entry leaving the chain wait (step 9) and the order
wait (step 8), and the retirement of an entry that waited behind an older
one (step 7). A fault in the tracker's own logic is caught by the job that
proves the assumption it breaks, not by ``retire``.

The bounded environment keeps every filter bank ready and gives no lookup
replay and no lost port, so the filter port wait of P1, replays and losses
(L1) lie outside T9. Without a lost port no cancel is owed, so T9 does not
rest on the cancel drain of the atomics unit. The rule at the shipped size
is given in the interface specification under timeouts.

In simulation the dwell checker (``vhn_trk_dwell_chk``) asserts W1
and both parts of T9 at the shipped size over counted cycles only. A cycle
is not counted for an entry under sync flood, while a ``TIMEOUT`` limit is
zero, or while the memory owes an answer and the entry or one allocated
before it waits on memory (data, reservation, memory write and final
states). The memory
owes an answer while a read has been handshaken and its R beat not
presented, while a write has its AW and W handshaken and no B presented, or
while AR, AW or W is held by a low ready. An entry that waits on memory while the memory owes
nothing is counted, so an access that is never issued is still caught. An
entry works less than 21 x 4,096 cycles of scheduling, a figure of the
testbench, plus one period at the largest ``TIMEOUT`` value of its life
outside the chain, order, eviction and room waits (``a_own_work``, 105,216
cycles at the reset value). The oldest live entry retires within that
limit plus 5 cycles of becoming the oldest, not counting its eviction and
room waits (``a_retire_lead``), and every entry within ``TRK_N`` such
periods of its allocation (``a_retire_bound``). For that bound an entry in
the eviction wait counts as on memory while any entry waits on memory,
because the eviction can wait there itself. These limits lie far beyond
the waits that the tests reach, so in simulation they catch only an entry
that stops making progress.

The eviction wait and the room wait are waits on other entries, which can
be younger than the waiter (interface specification, Timeouts). The
bounded environment of the proofs releases an eviction wait within the
bound it sets on every answer and never refuses room, so the proofs cover
neither wait, and in
simulation the dwell checker bounds them through the entries they wait
on. It keeps its own copy of the victim queue from the filter's victims,
the tracker's eviction handshakes and the releases, and asserts that a
waiter leaves ``S_EVW`` within 3 cycles of the retirement of its eviction
or the drop of its victim (``a_evict_release``), that no entry waits
without a victim of its own (``a_evict_victim``) and that every release
names the waiter of the victim that ended (``a_release_waiter``). A lost
release after a drop with no later victim is caught only by the engine's
own checker, and a room order that never grants only by
``a_retire_bound``. The ``TRK_N``-period bound of ``a_retire_bound`` is a
figure of the testbench. An entry that waits on one eviction after
another can have more than ``TRK_N`` - 1 entries ahead of it over its
life, so the bound does not follow from the specification's k + 1 rule
there, and no test comes near it.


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


Order unit invariants
---------------------

The order proof closes by k-induction of depth 4 with invariants that tie
the state of the order unit to the history that the harness keeps. For each
entry the harness records its allocation order, source, stream, epoch and
kind, and whether it has been released, performed, answered and retired. The
invariants state the following:

* The allocation order is a total order of the live entries.
* The posted, unperformed and response-due bits of the unit match the
  history, and a performed write has the buffer line of its own index.
* The stream-last bit marks exactly the youngest unperformed in-stream write
  of its source and stream. A write with an older unperformed write of its
  stream waits, and its pointer names the youngest such write.
* A write waits on a fence exactly while an older fence of its source is
  open, and its pointer names the youngest such fence.
* An open fence counts exactly the unperformed writes that carry its tag,
  and an open flush the unretired ones. Every older write of its source is
  tagged by that barrier or by an older open barrier of its kind. The count
  of untagged writes of each source, and of its unperformed writes in each
  epoch, matches the history.
* A barrier waits on the previous barrier of its kind of its source exactly
  while that one is open, and the last-barrier pointer of each source names
  the youngest open one. A ready bit is set only for a barrier with no
  count and no wait left.
* The unperformed writes of the previous epoch are older than those of the
  current one. While ``flip_ok`` is high, no write is unperformed in the
  epoch other than that of the previous cycle.
* A released entry stays free of the rules of O1, and a performed write has
  been released.

The invariants are lemmas of the harness and name its history, so they
have no counterpart among the simulator's assertions. O1 to O3 are checked
in simulation as before. Because the proof is by induction, it covers every
sequence of a source, including the whole fence and flush sequence that the
order cover reaches at step 10.


Filter port waits
-----------------

The lookup and update schedulers (``vhn_trk_pick_sweep``) offer only ops
whose bank has room. The turn and each class pointer stay on the head of
their class until it is taken, and a head whose bank has no room is owed
the next room of its bank while a spare pick serves other entries (see the
microarchitecture document, under schedulers). Each entry ahead of an op in
its class is served as head at most once before it, because the pointer
then moves past that entry. On the update port a sweep head can come before
each of them and before the op itself, so the op is taken within 2N heads.
On the lookup port the sweep, eviction-pool and other heads take turns, and
an op is taken within 4(N - E) heads, with E entries in the eviction pool.

On the update port the filter never refuses an offer, which the harness
asserts, so an owed head is taken within G + 1 cycles, where G is the
longest run of cycles without room in its bank. The limit is (2N)(G + 1).
The count includes the sweep head that is being served when the op starts
to wait, because that entry can wait again later as an entry ahead of the op
in its class. At G 3, where the limit is 32 cycles, a limit of 28 cycles
fails at step 30 in this way.

On the lookup port the filter refuses the offer in the slot of a sweep read,
and a refused offer must be held until it is taken. The harness lets a
sweep read take the slot at most once in 4 cycles. The cycles in which the
filter refuses are not counted, because no scheduler can bound them. A spare
offer refused in this way can stay held until the first cycle in which the
owed bank has room and be taken there. The owed head then waits for the
next room of its bank, so it is taken within 2(G + 1) counted cycles, and an
op within 8(N - E)(G + 1). After one held spare offer no further spare offer
is made until the owed head is taken, so this happens at most once per
head. At G 3 the former limit of 4(N - E)(G + 1) = 48 fails at step 51 of a
bounded check of 80 cycles. There, an eviction-pool head loses its room
cycle to a held spare offer, and a request lookup that started to wait at
step 2 has waited 48 counted cycles (design review R75).

Since refused cycles are not counted, a wait can be longer than any
induction window. The proofs therefore split each wait into the heads taken
since the op started to wait and the counted cycles since the last head
taken, and close by k-induction of depth 6 with these invariants:

* The heads taken plus a rank never exceed 4(N - E) - 1 on the lookup port
  and 2N - 1 on the update port. The rank counts the entries of the op's
  class from the class position up to the op, four heads each on the lookup
  port (two for a sweep op) and two on the update port, and the heads of
  the other classes before the next turn of its class. The class position
  is its owed or held head, or else its pointer. A committed head of another
  class counts first, with the turns that its take leaves. Every head taken
  lowers the rank by at least one.
* The counted cycles since the last head are zero while no head is owed, at
  most the no-room run of the owed bank until a held spare offer is taken,
  and at most G + 1 more after it, so they stay below 2(G + 1). On the
  update port no offer is held, so they stay below G + 1.
* The counted wait of an op is at most its heads taken times 2(G + 1), or
  G + 1 on the update port, plus the counted cycles since the last head.

Without these invariants the update proof needed a depth above its limit,
and the lookup proof did not close. With them the depth does not grow with
G. The jobs run at G 12, the gap that F1 proves, where the limits are 104
cycles for an update and 312 for a lookup. They were also proved at G 3
(32 and 96 cycles).

P2 holds only while every bank has room. When another bank refuses, an op
whose own bank keeps room waits for the owed heads ahead of it, as P1
allows, and the former limit of 2N + 2 cycles for such an op fails at
step 12.

The bank-room job (F1) proves the gap on the filter itself. A bank queue
holds 4 ops and has room while it holds at most 2, so a bank without room
regains it after one or two issues. Its head issues when the round-robin
over the 4 banks of its port reaches it, at most 3 cycles after it asks,
and waits while a lookup of the same set is in P2 or P3. The lookup
pipeline never stalls, so these are the only waits. The job proves a limit
of 12 cycles by k-induction of depth 14, with invariants that each queue
holds as many ops as its pointers span and only ops of its own bank. On a
copy of the filter whose issue round-robin never moves, its induction step
fails. The queues do
not depend on the filter size, so the limit holds at the shipped size.
During a filter clear no queue issues at all, so the gap, and with it P1,
holds only outside a clear. In simulation ``a_bank_room_gap`` checks the
same limit at every filter size.

The ``hammer_bank`` test runs at ``TRK_N`` 32 with a filter of 16 sets. Four
ports store to the lines of bank 0 that the others share, and three ports
miss on new lines of bank 0, whose evictions then wait for its room. With
seed 1, evictions waited for bank room in 383 cycles, and the longest wait
of any op for a filter port was 30 cycles, refused cycles included. The
simulator's limits at that size are those of P1 with G 12, 832 cycles for
an update and 2,912 for a lookup. The test fails when no eviction waits for
bank room.


What is not proved
------------------

* The filter port waits of P1 hold outside a filter clear, and on the lookup
  port the cycles in which the filter refuses a held offer are not counted.
  The sweep is assumed to read at most once in 4 cycles, as S2 shows for the
  sweep engine alone (see `Filter port waits`_).
* Per-line serialization (T1 to T3, T7 and T8) is proved at ``TRK_N`` 4
  only, and is a bounded check at ``TRK_N`` 8. L1 remains a bounded check,
  and T6 is proved only with the bounded environment. Property-directed reachability (``abc pdr``) on the line
  properties alone had reached its tenth frame after about 20 minutes at
  ``TRK_N`` 4 with two line values, and was stopped.
* Per-state dwell (T4), the order exit (T5) and the work bound (W1) are
  proved at ``TRK_N`` 4 only. Earlier versions of the ``dwell`` job run
  with Bitwuzla passed the 1,200-second limit under a load average of 40 to
  70, so the ``dwell`` and ``work`` jobs use Yices.
* The retirement bound (T9) is proved at ``TRK_N`` 4 only, with the
  bounded environment, and takes the properties of the ``work`` job and
  O2 of the order unit as assumptions (see `Bound on retirement`_).
* The cancel drain that the lost and cover jobs assume is proved on the
  atomics unit (M1) for the 2 merges of the tracker harness at ``TRK_N`` 4.
  That proof assumes that a general entry has at most one merge between its
  pulled data or cancel and its completion, which is not proved on the
  tracker. At the shipped size the unit takes a cancel only in a cycle with
  a free entry and no pulled data (design review R63), so a cancel can wait
  behind the pulled data of many other merges.
* W1 and T4 assume answers within one cycle, banks that always have room,
  no lookup replay and no lost port. A replay waits for reservations held
  by other lines, which the harness does not model.
* The posted-write order (O1 to O3) is proved on the order unit alone, at
  ``TRK_N`` 4 with requests from every source and stream, and with writes
  that never move to another write-buffer line.
* The order seen at the tracker's ports is checked in simulation by the
  bound checker ``vhn_trk_posted_chk``. Data values and the probe-filter
  contents are not covered. The socket protocol is model-checked
  separately.
* The sweep engine is proved alone, the borrow limit (B1) on the
  tracker with a free sweep port, and the borrow wait and the share with
  the ingress (B2 to B5) on the allocation unit alone at ``TRK_N`` 8. B3
  and B5 assume entries that live at most 6 cycles. With entries that live
  at most 12 cycles, B3's limit of 8 + 12 + 3 = 23 cycles holds in a
  bounded check of 45 cycles and is not proved. At the shipped size B3 is
  composed with the retirement bound of the tracker in the
  microarchitecture document (Sweep borrow under load), not proved. The
  acceptance gap at the ports is measured in simulation only. The sweep queue of the back-invalidation
  engine is checked only in simulation, by the reconfiguration checker. S4
  depends on the filter and the engine answering within their stated
  cycles, which the design does not bound under load.
* A lost port stays lost for the rest of a run in the harness, so a port
  that comes back is covered by simulation only.
* The tracker runs at reduced sizes only. The ingress and egress run at their
  shipped port counts and buffer depths, which are localparams of
  ``vhn_msg.vh``.
