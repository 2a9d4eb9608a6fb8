Formal verification
===================

The credit loops of the ingress and egress and the line serialization of the
tracker are checked with SymbiYosys on the unit RTL itself. Each unit is
instantiated in a harness under ``dv/formal`` that leaves its inputs free,
constrains them with assumptions that model its neighbours, and states the
properties as immediate assertions, because the SystemVerilog front end of
Yosys takes no sequences. Every property of the design that a harness proves
is also written as a concurrent assertion in a bound checker, so it is
checked in every simulation as well.

``make formal`` runs every job in parallel, writes the job folders and logs
to ``build/formal``, prints one status line per job and a count, and fails
when a job fails, stays undecided or passes its 420-second timeout. A job is
one task of a ``.sby`` file and is named ``<file>-<task>``, so that
``make formal-tracker-order8`` runs a single job. All jobs use the
``smtbmc`` engine with Bitwuzla.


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
                                                                           ``RSP_COMP_ACK`` and ``RSP_WR_DATA``. Mode, socket
                                                                           enables, evictions and every ready are free.
============================  =========  ================================  =====================================================

For the progress job the tracker harness is built with ``ENV_BOUND`` = 1. Each
answer then comes at most one cycle after its entry starts to wait for it,
every ready is high while its request is valid, every egress response queue
has room, and no lookup returns ``PFR_REPLAY``.


Properties and results
----------------------

Run times are the wall-clock times of one ``make formal`` with all nine jobs
in parallel on a shared machine with eight cores. The cover jobs took 15 s
(egress), 252 s (ingress, most of it spent writing the traces), 68 s
(tracker) and 65 s (tracker hand-off). The ingress jobs were run again alone
after the RSP buffer was rebuilt from flops. They took 33 s (prove) and 101 s
(cover).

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
     - bounded: 11 cycles from reset at ``TRK_N`` 8, 153 s, and
       16 cycles at ``TRK_N`` 4, 182 s
   * - T2
     - The head is the oldest linked entry of its line, so chained requests
       become head in allocation order. An eviction allocated in the same
       cycle as a request on its line counts as the older one, because its
       handshake came first.
     - ``a_head_oldest``
     - bounded with T1
   * - T3
     - A chained entry, and an entry that has handed its line on, requests no
       lookup, update, probe, memory read or write, reservation or response.
     - ``a_chained_quiet``, ``a_handed_quiet``
     - bounded with T1
   * - T4
     - With the bounded environment, no entry stays more than
       ``TRK_N`` + 4 = 8 cycles in one state other than idle and chained.
     - ``a_dwell``, with a limit of 4,096 cycles
     - bounded: 16 cycles from reset at ``TRK_N`` 4, 238 s

The harness of the egress also proves two facts about its own link model,
that the link's free space, buffered flits and granted credits add up to its
depth and that its buffer never overflows. They describe the model rather
than the design and have no simulator counterpart. The simulator's link
model checks its buffer itself.

Cover tasks show that the assumptions leave the interesting states
reachable. They reach a full REQ buffer, a full RSP buffer with four lines in
the line buffer, a full link buffer and a send on the last credit, a request
and an eviction chained behind another entry, a line hand-off to a chained
entry, a probe answer and a retirement under the bounded environment.

Each proof was also run once on a copy of the RTL with a planted one-line
fault, and each failed: a probe sent without a credit check (egress), eight
initial credits raised to nine (ingress), a line left in the line buffer when
its header is flushed (ingress, the induction step fails on the line count),
every request allocated as the
head of its line (tracker order), and a completion acknowledgment ignored
unless a read is outstanding (tracker progress, caught at cycle 15).


Bound on retirement
-------------------

An entry passes each of its 17 working states at most once, because only a
lookup replay takes it back to an earlier state. With the dwell bound of T4
a head therefore retires within 17 × 8 = 136 cycles at ``TRK_N`` 4. A
chained entry becomes head two cycles after its predecessor retires or hands
its line on, so every entry retires within ``TRK_N`` × 138 cycles of its
allocation. This bound is derived from T4 and the state graph. It is not
itself proved, and T4 holds only to the depth given above.


What is not proved
------------------

* The tracker properties are bounded checks, not proofs. Property-directed
  reachability (``abc pdr``) did not converge within five minutes at
  ``TRK_N`` 8, and induction needs invariants on the chain links and the
  tail vector that have not been written.
* The progress bound assumes answers within one cycle and no lookup replay.
  A replay waits for reservations held by other lines, which the harness
  does not model. Depth 16 reaches only the states that an entry enters in
  its first few cycles.
* Posted-write, flush and fence ordering, the epoch fence, data values and
  the probe-filter contents are not covered. The socket protocol is
  model-checked separately.
* The tracker runs at reduced sizes only. The ingress and egress run at their
  shipped port counts and buffer depths, which are localparams of
  ``vhn_msg.vh``.
