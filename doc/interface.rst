Interface specification
=======================

The Velankanni-HN is the coherence home agent and probe filter for one DDR5
sub-channel. Every request for a line homed on the sub-channel is serialized
here. The home probes the sockets that may hold the line, reads memory
speculatively in parallel, collects the probe responses, and returns the data
to the requester. This document specifies what is seen at the ports and
registers of ``vhn_top``. It is the authority for the reference model and the
tests. Where the RTL and this document disagree, this document decides which
one is fixed.

The coherence model follows the broadcast invalidation protocol with a sparse
probe filter described in the HyperTransport Technology Tutorial, Hot Chips
2009 (sections "Cache Coherence Support" and "AMD cHT HT-Assist (Probe
Filter)"), and its hot-plug transaction termination and sync-flood isolation
(section "HT3 - Hot Plugging"). The message set, flit formats and encodings
below are the project's own.

Names in ``UPPER_CASE`` are the localparams of ``rtl/include/vhn_msg.vh``,
``vhn_pf.vh`` and ``vhn_regs.vh``.


Clock, reset and build parameters
---------------------------------

Every port belongs to one clock, ``clk``, with a target of 400 MHz. All
inputs are sampled and all outputs change on its rising edge.

The reset ``rst_n`` is active low. It is asserted asynchronously and released
inside the block through a two-flop synchronizer, so the logic leaves reset
on the second rising edge of ``clk`` after ``rst_n`` rises. While the logic
is in reset, and until ``home_ready`` rises, the socket and memory ports
accept no transfer and the register port accepts only reads of ``STATUS``
once reset has ended:

* ``req_in_credit``, ``rsp_in_credit``, ``prb_out_valid``,
  ``rsp_out_valid``, ``m_axi_arvalid``, ``m_axi_awvalid`` and
  ``m_axi_wvalid`` are low.
* Flits presented on ``req_in_valid`` or ``rsp_in_valid`` and credits
  presented on ``prb_out_credit`` or ``rsp_out_credit`` are ignored.
* APB accesses complete with PSLVERR as given in `APB rules`_.

``m_axi_rready`` and ``m_axi_bready`` are low while the logic is in reset.
They can be high from the next cycle on, before ``home_ready`` rises. No R or
B beat can arrive then, because the DDR5 controller is reset with the home
and no read or write address is issued before ``home_ready``.

After the synchronized reset ends, the probe filter clears all its sets. The
clear takes ``PF_SETS / PF_BANKS`` cycles (2,048 at the shipped size).
``home_ready`` rises no later than 32 cycles after the clear has finished,
so at most 2,082 cycles after ``rst_n`` rises in the shipped build.
``home_ready`` falls only when ``rst_n`` is asserted.

The home leaves reset with the following state, because a reset of the home
alone can leave lines in the sockets' caches:

=====================  ===============================================
item                   value after reset
=====================  ===============================================
probe mode             broadcast
epoch                  0 (copy 0 of the address map is used)
address map            both copies zero, so all ranges are disabled
enabled ways           all 16
enabled sockets        all 8
port-to-socket map     port p is socket p
error log and counts   empty
=====================  ===============================================

Because copy 0 is disabled and cannot be written while it is in use (see
`Address map registers`_), all requests decode to "no range" until software
has written copy 1 and issued an epoch switch.

The block is built once. The parameters of ``vhn_top`` take other values only
for the layout flow and for formal proofs.

==================  =======  =========  ==========================================
parameter           shipped  make pnr   meaning
==================  =======  =========  ==========================================
``TRK_N``           128      32         tracker entries
``TRK_WB_N``        4        2          entries reserved for write-backs
``TRK_EV_N``        20       4          entries reserved for evictions
``TRK_SWEEP_N``     32       8          general entries a way-disable sweep borrows
``PF_SETS``         8,192    512        probe-filter sets of 16 ways
``WB_LINES``        64       16         write-buffer lines
==================  =======  =========  ==========================================

The general pool holds ``TRK_N - TRK_WB_N - TRK_EV_N`` entries (104 shipped,
26 for make pnr).


Port timing
-----------

The port delays below are the timing budget of the home at its borders. A
neighbouring block must meet them, and the home is closed against them at the
slow and the fast corner. Times count from the rising edge of ``clk`` as it
reaches the home's registers (the reset synchronizer's output register stands
for them), so any skew between the neighbour's registers and the home's comes
out of the neighbour's share.

==========  ==========================================  ==========================================
ports       latest (setup)                              earliest (hold)
==========  ==========================================  ==========================================
inputs      settled no later than 500 ps after the      unchanged until 50 ps after the edge
            edge
outputs     the neighbour may take up to 500 ps from    the neighbour's shortest path from the
            the port to its register, setup included    port to a register exceeds that
                                                        register's hold time by at least 50 ps
==========  ==========================================  ==========================================

Every input except ``clk`` is assumed driven no more weakly than by a
``BUFx2_ASAP7_75t_R``, and every output drives at most 2 fF of wire and pins.
Paths from ``rst_n`` are not timed, because its release is synchronized inside
the home. The home holds back 100 ps of every setup check for clock jitter and
layout margin, and this margin is not part of the budget at the ports.


Ports
-----

Socket ports
~~~~~~~~~~~~

There are ``NUM_PORTS`` = 8 socket ports. Port 0 is the on-die mesh port of
the local socket and ports 1 to 7 are socket links. All eight carry the same
messages. Every signal below is a vector of eight lanes, and lane ``p`` of a
bus of width ``W`` per lane occupies bits ``[p*W + W-1 : p*W]``.

==================  =====  ==================  ==========================================
port                dir    width per lane      use
==================  =====  ==================  ==========================================
``req_in_valid``    in     1                   a request flit is transferred
``req_in_flit``     in     ``REQ_W`` = 69      request flit
``req_in_credit``   out    1                   one REQ credit returned to the socket
``rsp_in_valid``    in     1                   a response flit is transferred
``rsp_in_hdr``      in     ``RSP_HDR_W`` = 26  response header
``rsp_in_data``     in     512                 line data, valid when the header's data bit is set
``rsp_in_mask``     in     64                  byte mask of a partial write
``rsp_in_credit``   out    1                   one RSP credit returned to the socket
``prb_out_valid``   out    1                   a probe flit is transferred
``prb_out_flit``    out    ``PRB_W`` = 50      probe flit
``prb_out_credit``  in     1                   one PRB credit returned to the home
``rsp_out_valid``   out    1                   a response flit is transferred
``rsp_out_hdr``     out    26                  response header
``rsp_out_data``    out    512                 line data, valid when the header's data bit is set
``rsp_out_credit``  in     1                   one RSP credit returned to the home
``link_up``         in     1                   the socket behind the port is reachable
==================  =====  ==================  ==========================================

A flit is transferred in each cycle in which its valid is high. There is no
ready signal, because a sender transmits only when it holds a credit. Byte
``k`` of a line is bits ``[8k+7:8k]`` of its data lane and is selected by bit
``k`` of the mask. Byte ``k`` has the system address of the line plus ``k``.

Memory port
~~~~~~~~~~~

The memory port is an AXI4 manager toward the DDR5 controller. Only the
signals below are ports. The integrator ties the controller's other AXI4
inputs to their defaults.

==================  =====  =====  ==============================================
port                dir    width  value driven by the home
==================  =====  =====  ==============================================
``m_axi_arvalid``   out    1
``m_axi_arready``   in     1
``m_axi_arid``      out    8      tracker index in bits 6:0, bit 7 zero
``m_axi_araddr``    out    36     local byte address of the line, bits 5:0 zero
``m_axi_arlen``     out    8      0
``m_axi_arsize``    out    3      6 (64 bytes)
``m_axi_arburst``   out    2      1 (INCR)
``m_axi_rvalid``    in     1
``m_axi_rready``    out    1
``m_axi_rid``       in     8
``m_axi_rdata``     in     512
``m_axi_rresp``     in     2
``m_axi_rlast``     in     1      must be high, not checked
``m_axi_ruser``     in     1      read data is poisoned
``m_axi_awvalid``   out    1
``m_axi_awready``   in     1
``m_axi_awid``      out    8      write-buffer line index in bits 5:0, bits 7:6 zero
``m_axi_awaddr``    out    36     local byte address of the line, bits 5:0 zero
``m_axi_awlen``     out    8      0
``m_axi_awsize``    out    3      6
``m_axi_awburst``   out    2      1
``m_axi_wvalid``    out    1
``m_axi_wready``    in     1
``m_axi_wdata``     out    512
``m_axi_wstrb``     out    64     all ones
``m_axi_wlast``     out    1      1
``m_axi_wuser``     out    1      the line is written poisoned
``m_axi_bvalid``    in     1
``m_axi_bready``    out    1
``m_axi_bid``       in     8
``m_axi_bresp``     in     2
==================  =====  =====  ==============================================

Register port
~~~~~~~~~~~~~

==============  =====  =====  ==============================================
port            dir    width  use
==============  =====  =====  ==============================================
``psel``        in     1      APB select
``penable``     in     1      APB access phase
``pwrite``      in     1      write access
``paddr``       in     12     byte address of a 32-bit register
``pwdata``      in     32
``prdata``      out    32     zero on writes and on refused reads
``pready``      out    1      low in the wait state of a command or clear write
``pslverr``     out    1      the access was refused
==============  =====  =====  ==============================================

Clock, reset and status ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================  =====  ==================================================
port                 dir    meaning
===================  =====  ==================================================
``clk``              in     the clock
``rst_n``            in     active-low asynchronous reset
``home_ready``       out    reset and the probe-filter clear have finished
``irq_error``        out    level, ``ERR_STATUS.VALID`` and ``CTRL.IRQ_EN``
``sync_flood_req``   out    level, set on a fatal error when enabled, held until reset
``reconfig_busy``    out    a reconfiguration flow is running (``STATUS.BUSY``)
===================  =====  ==================================================


Flits
-----

Every field not listed for an opcode is ignored by the receiver and driven
zero by the home. Testbenches drive such fields zero as well.

Request flit
~~~~~~~~~~~~

==========  =============  ===================================================
bits        field          meaning
==========  =============  ===================================================
3:0         opcode         ``REQ_*``
11:4        rtag           requester's tag, returned in the responses to it
57:12       address        46-bit system byte address
61:58       stream         posted-write stream of the source (``NC_WRITE``)
62          relaxed        posted write not ordered with its stream
63          posted         ``NC_WRITE`` expects no completion
64          full           ``NC_WRITE`` writes the whole line
67:65       aop            atomic operation (``AOP_*``)
68          asize          atomic size, 0 for 4 bytes, 1 for 8 bytes
==========  =============  ===================================================

The home uses address bits 45:6 as the line address. Bits 5:0 are used only
by ``ATOMIC``. The address of ``FLUSH`` and ``FENCE`` is not
decoded.

Probe flit
~~~~~~~~~~

==========  =============  ===================================================
bits        field          meaning
==========  =============  ===================================================
2:0         opcode         ``PRB_*``
9:3         htag           tracker index of the probing transaction
49:10       address        40-bit system line address (system address bits 45:6)
==========  =============  ===================================================

A flush-cache probe has htag and address zero.

Response header
~~~~~~~~~~~~~~~

==========  =============  ===================================================
bits        field          meaning
==========  =============  ===================================================
3:0         opcode         ``RSP_*``
11:4        rtag           the request's rtag, from home to socket
18:12       htag           tracker index of the transaction
21:19       state          ``CST_*``, see the opcode tables
23:22       status         ``STS_OK``, ``STS_POISON`` or ``STS_ERROR``
24          cancel         ``RSP_WR_DATA`` carries no data
25          data           the data lane carries a line
==========  =============  ===================================================

==========  ====  ==============  ====
state       code  status          code
==========  ====  ==============  ====
``CST_I``   0     ``STS_OK``      0
``CST_S``   1     ``STS_POISON``  1
``CST_E``   2     ``STS_ERROR``   2
``CST_O``   3     reserved        3
``CST_M``   4
==========  ====  ==============  ====


Message set
-----------

Each port has three virtual channels in each direction. The home receives on
REQ and RSP and sends on PRB and RSP. A socket answers probes and pulls on
RSP, which the home always sinks, so the channels form no cycle.

Requests, socket to home
~~~~~~~~~~~~~~~~~~~~~~~~

Request opcodes are written here without their ``REQ_`` prefix.

================  ====  ======================================================
opcode            code  meaning
================  ====  ======================================================
``RD_SHARED``     0     read a line to cache it shared (granted S or E)
``RD_EXCL``       1     read a line to write it (granted M)
``UPGRADE``       2     gain write permission for a line held S or O
``WRITEBACK``     3     write back a dirty line (held M or O)
``EVICT_CLEAN``   4     notice that a clean line (S or E) was dropped
``NC_READ``       5     non-coherent read of a line by the host bridge
``NC_WRITE``      6     non-coherent write, full line or byte-masked
``ATOMIC``        7     read-modify-write of 4 or 8 aligned bytes at home
``FLUSH``         8     complete when earlier posted writes reach memory
``FENCE``         9     order later posted writes after earlier ones
================  ====  ======================================================

Opcodes 10 to 15 are reserved. A socket must not send them, and the home's
behaviour on them is undefined.

Probes, home to socket
~~~~~~~~~~~~~~~~~~~~~~

===================  ====  ===================================================
opcode               code  meaning
===================  ====  ===================================================
``PRB_INV``          0     invalidate the line
``PRB_DOWNGRADE``    1     keep at most a shared or owned copy
``PRB_READ``         2     supply dirty data, no state change
``PRB_FLUSH_CACHE``  3     write back or drop all lines of this home
===================  ====  ===================================================

Responses, socket to home
~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ====  ======================================================
opcode                 code  fields used
=====================  ====  ======================================================
``RSP_PRB_ACK``        0     htag of the probe, state held before the probe
``RSP_PRB_ACK_DATA``   1     htag, state before the probe, status, data bit and line
``RSP_COMP_ACK``       2     htag of the ``RSP_DATA`` or ``RSP_UPG_GRANT``
``RSP_WR_DATA``        3     htag of the pull, cancel, status, data bit, line, mask
``RSP_FLUSH_DONE``     4     htag of the flush-cache probe (zero)
=====================  ====  ======================================================

The data bit is set exactly for ``RSP_PRB_ACK_DATA`` and for a
``RSP_WR_DATA`` without cancel. A socket sets status ``STS_POISON`` on data
that it holds poisoned, and the home then treats the line as poisoned. The
mask is used only by a partial ``NC_WRITE``.

Responses, home to socket
~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ====  ======================================================
opcode                 code  fields used
=====================  ====  ======================================================
``RSP_DATA``           8     rtag, htag, granted state, status, data bit set, line
``RSP_UPG_GRANT``      9     rtag, htag, state ``CST_M``, status ``STS_OK``
``RSP_PULL``           10    rtag, htag
``RSP_DONE``           11    rtag, htag, status ``STS_OK`` or ``STS_ERROR``
=====================  ====  ======================================================

The granted state of ``RSP_DATA`` is ``CST_S``, ``CST_E`` or ``CST_M`` for a
cache request and ``CST_I`` for ``NC_READ``, ``ATOMIC`` and every error
response. With ``STS_ERROR`` the line is zero. With ``STS_POISON`` the line
is delivered and the requester marks it poisoned. The socket does not use
the htag of ``RSP_DONE``.


Transactions
------------

The table lists the messages of each request. Every ``RSP_DATA`` and
``RSP_UPG_GRANT`` is answered with ``RSP_COMP_ACK`` carrying its htag, sent
after the requester has installed the line. The home keeps the line busy until
that acknowledgment arrives, so a later probe of the line cannot overtake the
data it follows.

=====================  ===================================  ===================================
request                home sends                           requester sends
=====================  ===================================  ===================================
``RD_SHARED``          ``RSP_DATA`` S or E                  ``RSP_COMP_ACK``
``RD_EXCL``            ``RSP_DATA`` M                       ``RSP_COMP_ACK``
``UPGRADE``            ``RSP_UPG_GRANT`` or ``RSP_DATA`` M  ``RSP_COMP_ACK``
``WRITEBACK``          ``RSP_PULL``, then ``RSP_DONE``      ``RSP_WR_DATA`` (line or cancel)
``EVICT_CLEAN``        ``RSP_DONE``                         nothing
``NC_READ``            ``RSP_DATA`` I                       ``RSP_COMP_ACK``
``NC_WRITE``           ``RSP_PULL``, then ``RSP_DONE``      ``RSP_WR_DATA``
posted ``NC_WRITE``    ``RSP_PULL``                         ``RSP_WR_DATA``
``ATOMIC``             ``RSP_PULL``, then ``RSP_DATA`` I    ``RSP_WR_DATA``, ``RSP_COMP_ACK``
``FLUSH``              ``RSP_DONE``                         nothing
``FENCE``              ``RSP_DONE``                         nothing
=====================  ===================================  ===================================

Data pull
~~~~~~~~~

Requests never carry data. The home sends ``RSP_PULL`` when the transaction is
the active one on its line and it has room for the data, and the socket
answers with ``RSP_WR_DATA`` carrying the pull's htag. For ``WRITEBACK`` the
line is whole and the mask is ignored. A write-back whose data has already
been given to a probe is answered with cancel set and no data. Only a
write-back may be cancelled. For ``NC_WRITE`` with the full bit set the whole
line is written and the mask is ignored. Otherwise the bytes whose mask bit
is set are merged into the line.

The home sends ``RSP_DONE`` for a write-back, and for a non-posted
``NC_WRITE``, when the write is performed. A write is performed when its line
has entered the home's write buffer, and from then on all reads of the line
return it. A cancelled write-back is answered ``RSP_DONE`` when the pulled
cancel has arrived.

Atomics
~~~~~~~

``ATOMIC`` operates on the 4 or 8 bytes at address bits 5:0, aligned down to
the size. The pulled line carries the operand at those bytes, little-endian,
and its mask is ignored. For ``AOP_CAS`` the operand is the compare value and
the swap value is at the byte offset XOR 8 in the same line.

============  ====  ============================================
operation     code  new value
============  ====  ============================================
``AOP_ADD``   0     old + operand, wrapping at the operand size
``AOP_AND``   1     old AND operand
``AOP_OR``    2     old OR operand
``AOP_XOR``   3     old XOR operand
``AOP_SWAP``  4     operand
``AOP_CAS``   5     swap value if old equals the compare value, else old
============  ====  ============================================

Codes 6 and 7 are reserved and must not be sent. The new line is written to
memory in all cases, and ``RSP_DATA`` returns the whole old line.

Flush and fence
~~~~~~~~~~~~~~~

``FENCE`` is answered ``RSP_DONE`` when the posted writes that its source
sent before it have been performed, and it holds the posted writes that its
source sends after it until then. ``FLUSH`` is answered ``RSP_DONE`` when
the posted writes that its source sent before it have received their AXI
write responses. A flush holds no later write. Neither takes part in a
line's serialization, and neither has an address decode error. The home
does not keep a performed write back from memory to combine it with later
ones, so a flush waits only for the memory's write responses.


Probes and the socket's answers
-------------------------------

A socket answers each probe with one ``RSP_PRB_ACK`` or ``RSP_PRB_ACK_DATA``
carrying the probe's htag and the state it held before the probe. The state
after the probe is:

===============  =================  ==================  ==================
state before     ``PRB_INV``        ``PRB_DOWNGRADE``   ``PRB_READ``
===============  =================  ==================  ==================
M                I, with data       O, with data        M, with data
O                I, with data       O, with data        O, with data
E                I                  S                   E
S                I                  S                   S
I                I                  I                   I
===============  =================  ==================  ==================

A socket whose write-back of the line is pending (sent or waiting for a REQ
credit, and not yet answered ``RSP_DONE``) no longer holds the line in its
cache and answers as follows.

* The first probe of the line after the write-back was issued, of any kind,
  is answered ``RSP_PRB_ACK_DATA`` with state I and the dirty line.
* Once the data has been given to a probe or to the pull, later probes of
  the line are answered ``RSP_PRB_ACK`` with state I.
* If a probe took the data, the pull is answered with cancel set.

The home treats "state I with data" as dirty data that nobody keeps. The
probing transaction writes it to memory unless its requester is granted M,
and the socket is no longer a holder.

``PRB_FLUSH_CACHE`` asks the socket to issue a ``WRITEBACK`` for each dirty
line of this home that it holds when the probe arrives and an
``EVICT_CLEAN`` for each clean one. The socket sends ``RSP_FLUSH_DONE`` only
after the home has answered all of these requests with ``RSP_DONE``, and also
every ``WRITEBACK`` and ``EVICT_CLEAN`` that was already outstanding when the
probe arrived. A write-back still waiting for a REQ credit holds a dirty line
that no probe-filter entry will list once directed mode begins.
It may keep issuing other requests meanwhile, and lines granted to it after
the probe arrived need not be flushed.


Rules for sockets
-----------------

Every socket model, and the link layer in front of it, follows these rules.
The home relies on them and does not check them unless stated.

1. A flit is sent on REQ or RSP only against a credit. PRB and RSP credits are
   returned to the home as buffer space frees, without waiting for a REQ
   credit or for any response to the socket's own requests.
2. Probes and pulls are answered, and ``RSP_COMP_ACK`` is sent, without
   waiting for a REQ credit or for any response to the socket's own requests.
   ``RSP_FLUSH_DONE`` is the only answer that waits, as stated above.
3. A socket has at most one cache request (``RD_SHARED``, ``RD_EXCL``,
   ``UPGRADE``, ``WRITEBACK``, ``EVICT_CLEAN``) outstanding per line. Its host
   bridge's ``NC_READ``, ``NC_WRITE`` and ``ATOMIC`` requests are not limited
   by this.
4. ``RD_SHARED`` is sent only for a line held I, and ``RD_EXCL`` only for a
   line held I or S. The home does not probe the requester of either, and
   would answer it with memory data older than a dirty copy of its own.
   ``UPGRADE`` is sent only from S or O, and the copy is not dropped while the
   upgrade is outstanding unless a probe invalidates it. When an upgrade is
   answered with ``RSP_DATA`` and the requester's copy is still valid, it keeps
   its own data and takes only the M state. It installs the data only if a
   probe invalidated its copy meanwhile.
5. A line held M or O leaves the cache only by ``WRITEBACK``. A line held S or E
   may be dropped silently, except that a flush-cache probe requires an
   ``EVICT_CLEAN`` for it. While a clean eviction notice is pending, probes of
   the line are answered as state I.
6. Rtags are unique among the socket's outstanding requests. The home does not
   check them.
7. A socket must not send two data-carrying answers to one transaction.
8. A socket must not pulse ``prb_out_credit`` or ``rsp_out_credit`` while
   ``home_ready`` is low, and must not grant more than 31 credits on one
   channel.


Credits and the restart handshake
---------------------------------

Each sender keeps one credit counter per virtual channel and port. It
decrements the counter for each flit it sends and increments it for each
credit pulse it receives. A credit pulse is one cycle of the credit signal
high and returns one credit.

The home's REQ and RSP buffers hold ``REQ_BUF_DEPTH`` = 8 and
``RSP_BUF_DEPTH`` = 7 flits per port. In the first 16 cycles after
``home_ready`` rises, the home pulses ``req_in_credit`` of each port 8 times
and ``rsp_in_credit`` of each port 7 times, at most once per cycle. From then on it returns
one credit each time it removes a flit from a buffer. The home starts with
zero PRB and RSP credits toward each port. The link layer grants its own
buffer depth on ``prb_out_credit`` and ``rsp_out_credit`` once it sees
``home_ready`` high.

``home_ready`` is the restart handshake for a reset of the home alone. When a
socket's link layer sees ``home_ready`` low, it:

* zeroes its REQ and RSP credit counters toward the home,
* discards the flits it has received from the home and not yet processed,
  and those in flight toward the home,
* forgets all its transactions with the home, sending no answer to a probe, pull
  or data response from before, and
* keeps the lines in its cache in their present states.

After ``home_ready`` rises the credits are exchanged again as after a cold
start, and only then are flits sent. A request that had not completed is sent
again if the socket still needs it. A write-back that had not received
``RSP_DONE`` must be sent again, because its data is still dirty in the
socket, unless a probe has taken its data. Such a write-back is not sent
again, because the socket no longer holds that data. Because the home forgets
its tracker indexes at reset and the socket discards all answers from before
it, an old acknowledgment cannot reach a new transaction that reuses its
index.

A socket port whose ``link_up`` is low keeps its link layer running. The link
layer keeps returning PRB and RSP credits for the flits that the home sends,
and discards those flits. Credits are not reset by ``link_up``.


Probe targets and grants
------------------------

The probe mode decides which sockets are probed. Only enabled sockets
(``SOCKET_EN``) are probed. A socket being removed is left out of broadcast
probes from the cycle its ports are held (see `Socket removal`_). A probe to
a socket whose port has ``link_up`` low, or whose socket is lost (see `Loss
of a socket`_), counts as answered with ``RSP_PRB_ACK`` state I once the
responses received from it before have been taken.
Sockets map to ports through ``PORT_SOCKET``, and a request's source socket is
the socket of the port it arrived on.

==================  ============================  ============================
request             broadcast and warm-up modes   directed mode
==================  ============================  ============================
``RD_SHARED``       ``PRB_DOWNGRADE`` to every    ``PRB_DOWNGRADE`` to the
                    enabled socket but the        entry's owner (EM or O) if it
                    requester                     is not the requester
``RD_EXCL``         ``PRB_INV`` to every enabled  ``PRB_INV`` to every listed
                    socket but the requester      holder but the requester
``UPGRADE``         as ``RD_EXCL``                as ``RD_EXCL``
``WRITEBACK``       none                          none
``EVICT_CLEAN``     none                          none
``NC_READ``         ``PRB_READ`` to every         ``PRB_READ`` to the entry's
                    enabled socket                owner (EM or O), the
                                                  requester included
``NC_WRITE``        ``PRB_INV`` to every enabled  ``PRB_INV`` to every listed
                    socket                        holder, the requester included
``ATOMIC``          as ``NC_WRITE``               as ``NC_WRITE``
eviction            ``PRB_INV`` to every enabled  ``PRB_INV`` to every listed
                    socket                        holder
==================  ============================  ============================

The non-coherent requests and atomics probe the requesting socket as well,
because its host bridge does not see its caches. ``FLUSH`` and ``FENCE`` send
no probes.

Data and grants
~~~~~~~~~~~~~~~

Data returned to a requester, or merged by a write or atomic, comes from the
probe answer that carries data, if any, and otherwise from memory. Dirty data
from a probe always wins over the speculative memory read, whichever arrives
first.

* ``RD_SHARED`` is granted E when, after its probes, no socket other than the
  requester is left holding the line (in directed mode, none is left listed).
  Otherwise it is granted S. An owner that answered with its M or O state
  keeps the line in O, and memory is not written.
* ``RD_EXCL`` is always granted M. ``UPGRADE`` in directed mode, with the
  requester still listed as a holder, reads no memory and is answered
  ``RSP_UPG_GRANT``. In all other cases an upgrade is answered ``RSP_DATA``
  with state M, from dirty probe data or memory.
* ``NC_READ`` leaves the holders' states unchanged, except that a pending
  write-back's data is written to memory. A holder in E or M keeps its write
  permission, so the read is ordered at that holder's probe answer. A store
  that the holder makes after answering is not seen by the read, even when
  the read's data arrives later.

The home writes a line to memory for a write-back that was not cancelled, for
each ``NC_WRITE`` and ``ATOMIC``, for an eviction that collected dirty data,
and for "state I with data" from a pending write-back when the requester is
not granted M. A line whose owner answered a downgrade or read probe with data
stays dirty in that owner and is not written.

Probe-filter entries
~~~~~~~~~~~~~~~~~~~~

In directed and warm-up modes the probe filter holds an entry per tracked
line, keyed by its local line address. The entry has a state (``PFS_*``), an
owner and an 8-bit sharer vector.

==========  ===========================================================
state       meaning
==========  ===========================================================
``PFS_I``   no entry (the way is free)
``PFS_EM``  the owner alone holds the line E or M, sharers zero
``PFS_O``   the owner holds it O and the sharers hold it S
``PFS_S``   the sharers hold it S, owner zero
==========  ===========================================================

The owner is not also set in the sharer vector. An entry may list a socket
that has silently dropped a clean line. In directed mode it does not omit a
socket that holds the line, either valid in its cache or as the dirty data of
a pending write-back.

The one exception is the requester of a cache read or upgrade. Its entry is
written only after its ``RSP_COMP_ACK``, so from the cycle in which
``RSP_DATA`` or ``RSP_UPG_GRANT`` reaches the socket until the transaction's
probe-filter update has been written, the entry may still show the line as
before the transaction. No later transaction on the line is probed or answered
in that window, because the line stays busy until the update is written.

The entry is written once, when the transaction completes. Its new value is
derived from each socket's state after the transaction:

* a probed socket takes the state after its probe from the table in `Probes
  and the socket's answers`_, or I if it answered state I with data,
* the requester of a cache request takes its granted state, and the requester
  of ``WRITEBACK`` or ``EVICT_CLEAN`` takes I,
* any other socket keeps its listed role (owner in ``PFS_EM`` as E, owner in
  ``PFS_O`` as O, sharers as S).

The entry is then ``PFS_EM`` with the socket in E or M if there is one,
otherwise ``PFS_O`` with the socket in O as owner and the sockets in S as
sharers, otherwise ``PFS_S`` if any socket is in S, otherwise ``PFS_I``. For
``NC_WRITE``, ``ATOMIC`` and evictions all holders were invalidated, so the
entry becomes ``PFS_I``. A request that misses allocates an entry only if it
is a cache read (``RD_SHARED``, ``RD_EXCL``, ``UPGRADE``). A write-back,
clean eviction notice or non-coherent request that misses writes nothing. A
write-back or clean eviction notice from a socket that the entry does not
list leaves the entry unchanged, and a write-back that is not cancelled is
still written to memory.

The resulting directed-mode transitions, for a request from socket r, are:

.. list-table::
   :header-rows: 1
   :widths: 22 16 22 40

   * - request
     - entry before
     - probes
     - entry after and grant
   * - ``RD_SHARED``
     - miss, or EM(r)
     - none
     - EM(r), granted E
   * - ``RD_SHARED``
     - EM(o)
     - downgrade o
     - O(o, {r}) granted S if o answered M. S({o, r}) granted S if o answered E. EM(r) granted E if o answered I.
   * - ``RD_SHARED``
     - O(o, s)
     - downgrade o
     - O(o, s+r) granted S. If o answered I, S(s+r) granted S, or EM(r) granted E when s holds no socket but r.
   * - ``RD_SHARED``
     - S(s)
     - none
     - S(s+r) granted S, or EM(r) granted E when s holds no socket but r
   * - ``RD_EXCL``
     - any
     - invalidate every holder but r
     - EM(r), granted M
   * - ``UPGRADE``, r listed
     - O(r, s), or O(o, s) or S(s) with r in s
     - invalidate every holder but r
     - EM(r), ``RSP_UPG_GRANT``
   * - ``UPGRADE``, r not listed
     - any
     - invalidate every holder
     - EM(r), ``RSP_DATA`` M
   * - ``WRITEBACK``
     - EM(r) or O(r, s)
     - none
     - I from EM. S(s) from O, or I when s is empty.
   * - ``EVICT_CLEAN``
     - r listed
     - none
     - r removed, I when no holder is left
   * - ``NC_READ``
     - EM(o) or O(o, s)
     - read o
     - unchanged, with o removed if it answered I
   * - ``NC_READ``
     - S(s) or miss
     - none
     - unchanged
   * - ``NC_WRITE``, ``ATOMIC``
     - any
     - invalidate every holder
     - I
   * - eviction
     - any
     - invalidate every holder
     - I

In warm-up mode the probes are broadcast, and the entry is written by the same
rule from the answers of all enabled sockets. In broadcast mode the probe
filter is neither read nor written.


Where requests meet
-------------------

The table gives the outcome wherever two operations can meet on one line or
resource. "Free" means that either order may be seen and both are correct.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - meeting
     - outcome
   * - two requests on one line
     - They are served one at a time, each completing (including its
       ``RSP_COMP_ACK``) before the next is probed or answered. Requests from
       one port are served in arrival order. Between ports the order is free.
   * - a request and a write-back of the same line
     - Free. If the request goes first, its probe finds the pending write-back
       and takes the dirty data, and the pull is cancelled. If the write-back
       goes first, memory is written and the request reads it. The requester
       sees the dirty data either way.
   * - a probe and a pending write-back
     - The first probe takes the data as state I with data, later probes get
       state I without data, and the pull is cancelled.
   * - two writes to one line at AXI
     - At most one write per line is outstanding on AXI (from the AW
       handshake to its B response). A later write of the line is merged into
       the buffered line if that has not been sent, or is sent after the B
       response of the earlier one. No read address of a line is issued while
       a write of it is outstanding or buffered. Reads in the meantime return
       the newest buffered data.
   * - two reads of one line at AXI
     - Allowed with different ARIDs, because a speculative read can still be
       in flight when the next transaction on the line starts. Its data is
       discarded.
   * - two responses to one port
     - A transaction's ``RSP_PULL`` is sent before its final response, and
       the responses of transactions on one line are sent in the line's
       serialization order. Between transactions on different lines the
       order is free.
   * - responses from several sockets in one cycle
     - All are accepted. Acknowledgments from different sockets to one
       transaction in one cycle are all counted. Data answers go to the slot
       of their own transaction, so the order in which they are written is
       free and not visible.
   * - two posted writes of one source
     - Performed in arrival order when both have the same stream and neither
       has the relaxed bit. Otherwise free, unless a ``FENCE`` or an epoch
       switch lies between them.
   * - a posted write and a ``FENCE`` of its source
     - A write sent before the fence is performed before the fence is
       answered. A write sent after it is performed after every write sent
       before it, relaxed writes and all streams included.
   * - a posted write and a ``FLUSH`` of its source
     - A write sent before the flush has had its AXI write response when the
       flush is answered. A write sent after it is free, and may reach memory
       before the flush is answered.
   * - a posted write and a later read or non-posted write of another line
     - Free, from one source or from several. The later request may be
       served before the posted write is performed. On one line the two are
       served in arrival order like any two requests.
   * - two fences or flushes of one source
     - Each is answered once its own condition holds. The order of the two
       ``RSP_DONE`` is free.
   * - posted writes, fences and flushes of different sources
     - Free. A fence or flush orders only the writes of its own source.
   * - a request and an epoch switch
     - Every request is decoded wholly under one copy of the map. A request
       whose flit arrives after ``STATUS.BUSY`` has returned to 0 uses the new
       copy. One that was waiting during the switch may use either copy.
       Posted writes of a source decoded under the new epoch are performed
       after that source's posted writes decoded under the old epoch.
   * - two epoch switches
     - The second flips the epoch only once every posted write decoded under
       the epoch before the first switch has been performed. Until then
       ``STATUS.BUSY`` stays 1 and requests are accepted.
   * - a request and a change to broadcast mode
     - A transaction whose probe-filter lookup was issued before the change
       completes in directed mode. Later lookups use broadcast mode.
   * - a request and warm-up
     - Transactions looked up while the mode reads broadcast probe by
       broadcast and write no entry. Those looked up in warm-up probe by
       broadcast and write entries. A transaction allocated before the
       warm-up clear writes no entry after the clear, whatever mode it was
       looked up in, and only frees the way it had reserved, because that
       way may since have been reserved or written for another line. The
       flush-cache probes are sent only after all transactions allocated
       before warm-up began have completed, so the lines they leave cached
       are flushed.
   * - a request and a way disable
     - Free-way and victim choice stop using the ways when the command is
       accepted. A request whose lookup reserved a way before then completes
       normally and writes its entry into that way, and the sweep, which
       starts only after such transactions have completed, then evicts it.
       A line therefore has one entry at all times, listing every holder.
   * - a request and a sweep eviction of its line
     - The sweep eviction is serialized with the other transactions on the
       line like any eviction. A request ahead of it is served from the entry
       in the disabled way. A request behind it misses and allocates an
       enabled way.
   * - a request and a socket add
     - Probe targets computed after the command is accepted include the new
       socket. The socket holds no line of this home, so earlier
       transactions need not probe it.
   * - a request and a socket removal
     - Requests from the departing socket are served normally until
       ``RSP_FLUSH_DONE`` has arrived and its REQ buffer is empty, except
       that its ``RD_SHARED``, ``RD_EXCL`` and ``UPGRADE`` requests get the
       error response from the cycle after the command is accepted. Such a
       request that reached the home before the command was accepted is
       served either normally or with the error response (free).
       The socket must send no request after ``RSP_FLUSH_DONE``. One sent
       anyway is served either normally or with an error response (free). A
       request that waits in a held port's REQ buffer gets an error response
       once the socket has left ``SOCKET_EN``.
   * - a probe and a socket removal
     - A transaction that chooses broadcast targets after the departing
       socket's ports are held does not probe the socket. One that chose
       them before the hold probes it, and the removal waits for it to
       complete. Directed targets still come from the entry until the sweep
       evicts it.
   * - a request and an eviction of its line
     - The eviction is a transaction on the victim line and is serialized
       with the other transactions on it in allocation order.
   * - a request and a link going down
     - Transactions waiting on the socket complete at once as described in
       `Errors`_.


Ordering
--------

* Per line, one transaction is active at a time and the others wait in
  allocation order. Requests from one port are allocated in arrival order.
* Posted writes of one source and stream are performed in arrival order. Posted
  writes with the relaxed bit set, and posted writes of different streams, are
  not ordered with each other.
* A ``FENCE`` holds the later posted writes of its source, in all streams
  and relaxed or not, until the earlier posted writes of that source are
  performed.
* A ``FLUSH`` orders no write. It is answered once the earlier posted writes
  of its source have had their write responses.
* An epoch switch acts as a fence for all sources.
* A posted write that waits for an earlier posted write, a fence or an
  epoch switch may already probe and invalidate the holders of its line. It
  sends its pull only when its turn in the order has come. Later requests on
  its line are served after it.
* Reads and non-posted writes are not ordered with posted writes. A source
  that needs them ordered waits for the ``RSP_DONE`` of a ``FENCE`` or
  ``FLUSH``.

The source of a request is its port.


Memory port use
---------------

Every AXI transfer is one beat of one whole line. Partial writes and atomics
are merged in the home, so ``m_axi_wstrb`` is all ones.

* ARID is the index of the tracker entry that issued the read. An ARID is not
  issued again until its R beat has arrived, so at most 128 reads are
  outstanding. R beats of different IDs may return in any order.
* AWID is the index of the write-buffer line, and at most 64 writes are
  outstanding. B responses of different IDs may return in any order.
* ``m_axi_wuser`` marks a line written poisoned. ``m_axi_ruser`` high marks
  read data as poisoned.
* The home may hold ``m_axi_rready`` and ``m_axi_bready`` low.
* ``m_axi_rresp`` or ``m_axi_bresp`` of SLVERR or DECERR is an error (see
  `Errors`_). EXOKAY is treated as OKAY.

The DDR5 controller is reset together with the home.


Address decode
--------------

Each request's 46-bit system address ``A`` is decoded under the copy of the
address map selected by the epoch when the request is decoded. ``B`` is
``A[45:26]``, the 64 MiB block number, and the fields below are those of the
matching range.

1. If an enabled MMIO range has ``BASE <= B <= LIMIT``, the result is MMIO.
2. Otherwise the enabled DRAM range with the lowest index that has
   ``BASE <= B <= LIMIT`` is used. If there is none, the result is no range.
3. The range interleaves ``2**w`` ways (``w = WAYS``, 0 to 3) at a granule of
   ``2**g`` bytes with ``g = 6 + GRAN`` (64 bytes to 8 KiB). If ``w`` is not
   zero and ``A[g+w-1:g]`` differs from ``INDEX[w-1:0]``, the line belongs to
   another home.
4. Otherwise the interleave bits are removed from the offset in the range and
   the local base is added::

      O = A - BASE * 2**26
      R = (O >> (g + w)) * 2**g + O % 2**g
      L = (LOCAL * 2**26 + R) % 2**36

   The local line address ``L[35:6]`` keys the probe filter, and ``L`` with
   bits 5:0 zero is the AXI address.

A range whose ``LIMIT`` is below its ``BASE`` matches nothing. Software sizes
the ranges so that local addresses do not overflow 36 bits or overlap.

Back-invalidation probes carry a system address rebuilt from the local line
address under the current epoch's copy. For each enabled DRAM range the
interleave bits are put back::

   R = (L - LOCAL * 2**26) % 2**36
   O = (R >> g) * 2**(g + w) + INDEX[w-1:0] * 2**g + R % 2**g
   A = BASE * 2**26 + O

The range with the lowest index for which ``BASE <= A[45:26] <= LIMIT``
gives the result. A line that no range maps back is handled as given in
`Errors`_.

Error responses
~~~~~~~~~~~~~~~

A request whose address decodes to MMIO, to no range or to another home, or
that arrives from a port whose socket is not enabled, sends no probe, reads
no memory and pulls no data. So does a cache request that a removal refuses
(see `Socket removal`_). It is answered:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - request
     - answer
   * - ``RD_SHARED``, ``RD_EXCL``, ``UPGRADE``, ``NC_READ``, ``ATOMIC``
     - ``RSP_DATA`` with state I, ``STS_ERROR`` and a zero line, which the
       requester acknowledges with ``RSP_COMP_ACK``
   * - ``WRITEBACK``, ``EVICT_CLEAN``, non-posted ``NC_WRITE``
     - ``RSP_DONE`` with ``STS_ERROR``
   * - posted ``NC_WRITE``
     - dropped without a response
   * - ``FLUSH``, ``FENCE``
     - ``RSP_DONE``, with ``STS_ERROR`` only for a disabled socket

Decode errors are logged (``ERR_DECODE``). Requests from a disabled socket
and refused cache requests are not logged.


Registers
---------

The registers are 32 bits wide at 12-bit byte addresses. Bits not listed read
as zero and ignore writes.

APB rules
~~~~~~~~~

Every access completes in its first access-phase cycle, except an accepted
write to ``CMD``, ``ERR_CLEAR`` or ``PERF_CTRL``. Such a write takes one wait
state (``pready`` low in its first access-phase cycle) and is performed in
its last access-phase cycle, so that its effects are in place when the access
completes. A read returns the registers as they stand in its setup phase. A
read whose setup phase follows the end of a write therefore returns the state
after the write, including the command's status, ``STATUS.BUSY`` of a flow it
started, the immediate effects listed in `Reconfiguration commands`_, and the
empty log, counts and counters after a clear.

An access is refused with PSLVERR, no effect and PRDATA zero in these cases:

* while the block is in reset, any access,
* from reset until ``home_ready`` rises, any access other than a read of
  ``STATUS``,
* a write to a read-only register,
* a write to the address-map copy selected by the current epoch,
* an access to an address not in the map, or whose bits 1:0 are not zero.

A read of a write-only register returns zero without error.

Register map
~~~~~~~~~~~~

===========  ====================  ======  =============  ==============================
address      register              access  reset          use
===========  ====================  ======  =============  ==============================
0x000        ``ID``                RO      0x5648_4E01    block identifier
0x004        ``STATUS``            RO      0x0000_0000    state of the home
0x008        ``CTRL``              RW      0x0000_0000    interrupt and sync-flood enables
0x010        ``PORT_SOCKET``       RW      0x00FA_C688    socket of each port
0x014        ``SOCKET_EN``         RO      0x0000_00FF    enabled sockets
0x018        ``WAY_EN``            RO      0x0000_FFFF    enabled probe-filter ways
0x01C        ``CMD``               WO                     reconfiguration command
0x020        ``CMD_STATUS``        RO      0x0000_0000    state of the last command
0x024        ``PERF_CTRL``         RW      0x0000_0000    performance counter freeze and clear
0x028        ``ERR_STATUS``        RO      0x0000_0000    error log state
0x02C        ``ERR_INFO``          RO      0x0000_0000    error code
0x030        ``ERR_ADDR_LO``       RO      0x0000_0000    error address bits 31:0
0x034        ``ERR_ADDR_HI``       RO      0x0000_0000    error address bits 39:32
0x038        ``ERR_CLEAR``         WO                     clears the log and counts
0x03C        ``ERR_COUNT``         RO      0x0000_0000    error counts
0x044        ``TIMEOUT``           RW      0x000F_FF04    timeout tick and limits
0x050-0x060  ``ERR_CLASS0``-4      RO      0x0000_0000    error counts per code
0x100-0x14C  address map copy 0    RW      0              see `Address map registers`_
0x200-0x24C  address map copy 1    RW      0              see `Address map registers`_
0x300-0x3A4  performance counters  RO      0              see `Performance counters`_
===========  ====================  ======  =============  ==============================

Addresses that the table does not list are not in the map: 0x00C, 0x040,
0x048, 0x04C, 0x064 to 0x0FC, 0x150 to 0x1FC, 0x250 to 0x2FC and 0x3A8 to
0xFFC.

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 22 50

   * - register
     - bits
     - field
     - meaning
   * - ``STATUS``
     - 0
     - ``INIT_DONE``
     - the value of ``home_ready``
   * -
     - 2:1
     - ``MODE``
     - probe mode: 0 broadcast, 1 warm-up, 2 directed
   * -
     - 3
     - ``EPOCH``
     - the address-map copy in use
   * -
     - 4
     - ``BUSY``
     - a reconfiguration flow is running (``reconfig_busy``)
   * -
     - 5
     - ``SYNC_FLOOD``
     - the value of ``sync_flood_req``
   * - ``CTRL``
     - 0
     - ``IRQ_EN``
     - drive ``irq_error`` while the log holds an error
   * -
     - 1
     - ``SYNC_FLOOD_EN``
     - request sync flood on a fatal error
   * - ``PORT_SOCKET``
     - 3p+2:3p
     - ``SOCKET``\ p
     - socket ID of port p, for p = 0 to 7. Ports must map to distinct
       sockets. A field is changed only while its port has no transaction in
       flight and its socket is not enabled, or the result is undefined.
   * - ``SOCKET_EN``
     - 7:0
     - ``SOCKETS``
     - bit s is set while socket s is enabled
   * - ``WAY_EN``
     - 15:0
     - ``WAYS``
     - bit w is set while way w may receive new entries
   * - ``CMD``
     - 3:0
     - ``OP``
     - command opcode (``CMD_*``)
   * -
     - 31:16
     - ``ARG``
     - command argument
   * - ``CMD_STATUS``
     - 0
     - ``BUSY``
     - a flow is running
   * -
     - 1
     - ``REFUSED``
     - the last command written, other than ``CMD_NOP``, was refused
   * -
     - 7:4
     - ``OP``
     - opcode of the last command accepted
   * - ``ERR_STATUS``
     - 0
     - ``VALID``
     - the log holds an error
   * -
     - 1
     - ``FATAL``
     - the logged error is fatal
   * -
     - 2
     - ``OVERFLOW``
     - an error arrived that the log did not keep
   * - ``ERR_INFO``
     - 3:0
     - ``CODE``
     - error code (``ERR_*``)
   * -
     - 10:8
     - ``PORT``
     - port of the logged error, where it has one
   * -
     - 22:16
     - ``TID``
     - tracker index (htag) of the logged error, where it has one
   * - ``ERR_ADDR_LO``
     - 31:0
     - ``ADDR``
     - bits 31:0 of the logged address field
   * - ``ERR_ADDR_HI``
     - 7:0
     - ``ADDR``
     - bits 39:32 of the logged address field
   * - ``ERR_CLEAR``
     - 0
     - ``CLEAR``
     - writing 1 empties the log and zeroes ``ERR_COUNT`` and ``ERR_CLASS``\ n
   * - ``ERR_COUNT``
     - 15:0
     - ``ERRORS``
     - errors of all kinds since the last clear, saturating
   * -
     - 31:16
     - ``CORRECTED``
     - corrected probe-filter ECC errors since the last clear, saturating
   * - ``PERF_CTRL``
     - 0
     - ``FREEZE``
     - the counters hold their values while set, and events are not counted
   * -
     - 1
     - ``CLEAR``
     - writing 1 zeroes every counter, and the bit reads as zero
   * - ``TIMEOUT``
     - 3:0
     - ``PRESCALE``
     - the tick period is 2^(``PRESCALE`` + 4) cycles
   * -
     - 11:8
     - ``PROBE``
     - probe answer limit in ticks, and flush-cache answer limit in units of
       256 ticks, 0 for none
   * -
     - 15:12
     - ``PULL``
     - pulled data and completion acknowledgment limit in ticks, 0 for none
   * -
     - 19:16
     - ``CREDIT``
     - egress credit limit in ticks, 0 for none
   * - ``ERR_CLASS``\ n
     - 15:0
     - ``COUNT``\ 2n+1
     - errors with code 2n+1 since the last clear, saturating
   * -
     - 31:16
     - ``COUNT``\ 2n+2
     - errors with code 2n+2 since the last clear, saturating (zero in
       ``ERR_CLASS4``)

Performance counters
~~~~~~~~~~~~~~~~~~~~

The home has 21 counters of 48 bits. They are zero after reset, count up and
wrap. A counter that advances by 8 in every cycle wraps after about 24 hours
at 400 MHz, and one that advances by 1 after about 8 days. Counter n is read
as two registers:

==============  ===================  =====================================
address         register             bits
==============  ===================  =====================================
0x300 + 8n      ``PERF_LO``\ n       31:0 hold counter bits 31:0
0x304 + 8n      ``PERF_HI``\ n       15:0 hold counter bits 47:32
==============  ===================  =====================================

A read of ``PERF_LO``\ n also copies bits 47:32 of the same counter, from the
same cycle, into a holding register. A read of ``PERF_HI``\ n returns that copy
when the last ``PERF_LO`` read since reset or the last clear was of counter n,
and the current bits 47:32 otherwise. Reading ``PERF_LO``\ n and then
``PERF_HI``\ n therefore gives one consistent 48-bit value. Setting
``PERF_CTRL.FREEZE`` stops all counters, so that a set of counters can be read
from one instant.

An event is counted two cycles after the cycle in which it occurs. A write to
``PERF_CTRL`` takes effect as follows, where A is the first access-phase
cycle of the write (its wait state):

* Setting ``FREEZE`` leaves out every event of cycle A and later until
  ``FREEZE`` is cleared. Clearing it counts events again from cycle A on.
* ``CLEAR`` zeroes the counters so that they hold exactly the events of
  cycle A + 1 and later. Events of cycle A are lost. A clear while ``FREEZE``
  is set zeroes the counters as well.

===  =====================  ==============================================================
n    counter                counts
===  =====================  ==============================================================
0    ``RD_SHARED``          ``RD_SHARED`` requests accepted
1    ``RD_EXCL``            ``RD_EXCL`` requests accepted
2    ``UPGRADE``            ``UPGRADE`` requests accepted
3    ``WRITEBACK``          ``WRITEBACK`` requests accepted
4    ``EVICT_CLEAN``        ``EVICT_CLEAN`` requests accepted
5    ``NC_READ``            ``NC_READ`` requests accepted
6    ``NC_WRITE``           ``NC_WRITE`` requests accepted
7    ``ATOMIC``             ``ATOMIC`` requests accepted
8    ``FLUSH_FENCE``        ``FLUSH`` and ``FENCE`` requests accepted
9    ``PRB_DIRECTED``       probes of transactions that chose their targets from the
                            probe filter, one per target socket
10   ``PRB_BCAST``          probes of transactions issued in broadcast or warm-up mode,
                            which go to every enabled socket, one per target socket
11   ``PF_HIT``             probe-filter lookups that found the line
12   ``PF_MISS``            probe-filter lookups that did not find the line, with or
                            without a victim
13   ``PF_EVICT``           evictions that the back-invalidation engine hands to the
                            tracker, those of a sweep included
14   ``SPEC_DROP``          speculative memory reads (or lines forwarded from the write
                            buffer) dropped because socket data had reached the slot first
15   ``AXI_READ``           AR handshakes
16   ``AXI_WRITE``          AW handshakes
17   ``WB_MERGE``           writes that replaced an unsent write of the same line in the
                            write buffer, so that both leave as one AXI write
18   ``WB_FWD``             memory reads answered from the write buffer
19   ``TRK_FULL``           cycles with ``home_ready`` high in which the general pool could
                            not take another request
20   ``REQ_STALL``          cycles with ``home_ready`` high in which a REQ buffer holds a
                            request and no request is picked
===  =====================  ==============================================================

A request is counted when the ingress picks it from its REQ buffer, which
frees the credit that is then returned for it. Requests with a reserved opcode are not
counted. A request that fails to decode is counted by its opcode.

Probes are counted when the probe engine takes a probe job from the tracker,
so a target socket whose link is down is counted although no flit is sent.
Probes of eviction entries are counted like those of requests. A transaction
whose lookup returned an uncorrectable ECC error probes every enabled socket
but is counted under ``PRB_DIRECTED``. Flush-cache probes of the warm-up and
socket-removal flows are not counted.

Every lookup is counted under ``PF_HIT`` or ``PF_MISS``, including the
lookups of eviction entries. A lookup that must be repeated because every
usable way of its set is reserved is counted only when it is repeated.

Address map registers
~~~~~~~~~~~~~~~~~~~~~

Copy 0 starts at 0x100 and copy 1 at 0x200. Within a copy, DRAM range i
(0 to 3) starts at offset 0x10 * i and MMIO range j (0 to 1) at offset
0x40 + 0x8 * j. Writes to the copy that ``STATUS.EPOCH`` selects are refused.
Both copies are readable at any time after ``home_ready``.

==============  =======  ======  ========  =============================================
register        offset   bits    field     meaning
==============  =======  ======  ========  =============================================
range BASE      0x0      19:0    BLOCK     first 64 MiB block (system address bits 45:26)
range LIMIT     0x4      19:0    BLOCK     last block, inclusive
range CTRL      0x8      0       EN        range enabled
\                        2:1     WAYS      interleave of 2^WAYS ways (1, 2, 4, 8)
\                        5:3     GRAN      interleave granule of 2^(6+GRAN) bytes
\                        8:6     INDEX     this home's way in the interleave
range LOCAL     0xC      9:0     BLOCK     first local block (local address bits 35:26)
MMIO BASE       0x0      19:0    BLOCK     first block of the MMIO range
\                        31      EN        range enabled
MMIO LIMIT      0x4      19:0    BLOCK     last block, inclusive
==============  =======  ======  ========  =============================================


Reconfiguration commands
------------------------

A write to ``CMD`` issues a command. ``CMD_NOP`` has no effect at all. Any
other command either is accepted, which updates ``CMD_STATUS.OP`` and clears
``REFUSED``, or is refused, which sets ``REFUSED``, changes nothing else, and
logs ``ERR_REFUSED`` with the command word as its address field. The APB
write itself completes without error in both cases. Software polls
``STATUS.BUSY`` for the end of a flow.

.. list-table::
   :header-rows: 1
   :widths: 22 6 40 32

   * - command
     - code
     - effect
     - refused when
   * - ``CMD_BROADCAST``
     - 1
     - The home enters broadcast mode for the next lookup. No flow runs.
     - busy
   * - ``CMD_DIRECTED``
     - 2
     - Warm-up flow to directed mode (below).
     - busy, mode not broadcast, or ``WAY_EN`` zero
   * - ``CMD_SET_WAYS``
     - 3
     - ``ARG`` is the new ``WAY_EN``. Newly enabled ways are used at once. In
       directed mode, disabled ways are swept (below). In broadcast mode no
       sweep runs.
     - busy, or ``ARG`` zero in directed mode
   * - ``CMD_ADD_SOCKET``
     - 4
     - ``ARG``\ [2:0] is set in ``SOCKET_EN`` at once. The socket must hold no
       line of this home. Adding an enabled socket has no effect.
     - busy
   * - ``CMD_REMOVE_SOCKET``
     - 5
     - Removal flow for socket ``ARG``\ [2:0] (below).
     - busy, or the socket not enabled
   * - ``CMD_EPOCH_SWITCH``
     - 6
     - The arbiter is held until the decode stages are empty (at most 4
       cycles), ``STATUS.EPOCH`` flips, and acceptance resumes. The
       tracker is not drained. While posted writes decoded under the epoch
       before the current one are unperformed, the command first waits for
       them without holding the arbiter.
     - busy
   * - other
     - 7-15
     - none
     - always

After a sync flood all commands are refused. Only one flow runs at a time.

Warm-up
~~~~~~~

1. The probe filter clears all sets (2,048 cycles). The mode still reads
   broadcast.
2. The mode becomes warm-up. From here on lookups write entries.
3. The controller waits until the transactions allocated before step 2 have
   completed.
4. A ``PRB_FLUSH_CACHE`` is sent to each enabled socket.
5. When all have answered ``RSP_FLUSH_DONE``, the mode becomes directed
   and ``BUSY`` clears.

If the link of an enabled socket goes down or its flush times out before it
has answered, or an uncorrectable probe-filter error occurs, warm-up ends in
broadcast mode. A flush-cache probe to a socket whose ``link_up`` is already
low counts as answered.

Way disable
~~~~~~~~~~~

Victim choice and free-way choice stop using the disabled ways when the
command is accepted. In directed mode the controller then waits until the
transactions allocated before the command have completed, reads every set
once through the probe-filter pipeline, and evicts each valid entry in a
disabled way. A swept entry is evicted like the victim of a miss. Its
holders get ``PRB_INV``, dirty data is written to memory, and the entry is
written invalid. Lookups keep matching entries in disabled ways until they
are evicted. ``BUSY`` clears when the last set has been read and the last
eviction has completed.

Requests are accepted throughout, and the sweep never waits for request
traffic to stop. The sweep's evictions use general tracker entries (at most
``TRK_SWEEP_N`` at a time) and leave the eviction pool to the misses.

A command that only enables ways, and any ``CMD_SET_WAYS`` in broadcast mode,
changes ``WAY_EN`` and starts no flow, because the filter is not used in
broadcast mode and warm-up clears it. An uncorrectable probe-filter error
ends the sweep in broadcast mode with the ways left disabled. A reset ends
the sweep and enables all ways again.

Socket removal
~~~~~~~~~~~~~~

1. From the cycle after the command is accepted, the socket's
   ``RD_SHARED``, ``RD_EXCL`` and ``UPGRADE`` requests get the error response
   of a disabled socket (see `Error responses`_), and the socket keeps the
   copy it had. Its other requests are served normally. The controller then
   waits until every transaction allocated before the command has
   completed, and until the socket has answered any flush-cache probe of an
   earlier flow.
2. A ``PRB_FLUSH_CACHE`` is sent to the socket. Its requests, including the
   write-backs that the flush needs, are accepted until ``RSP_FLUSH_DONE`` has
   arrived and the REQ buffers of its ports are empty.
3. The ports mapped to the socket are held, and requests that arrive from
   then on wait in the REQ buffer. Broadcast probes leave the socket out from
   the same cycle. The controller waits until every transaction allocated
   before the hold has completed.
4. In directed mode all sets are swept, and every entry that lists the socket
   as owner or sharer is evicted as in `Way disable`_. The other holders of
   such a line are invalidated too. A line the socket still owns is written
   to memory poisoned (``m_axi_wuser`` high). A socket lost in directed
   mode is swept in broadcast mode as well (see below).
5. The socket is cleared from ``SOCKET_EN``, the ports are released and
   ``BUSY`` clears. The requests that waited, and all later requests from
   the ports, get error responses.

Step 1 makes every line granted to the socket reach its cache before the
flush-cache probe, so the flush covers it. This is done in directed mode as
well, although the sweep of step 4 would find such a line, because an
uncorrectable probe-filter error ends the sweep of a socket that was not
lost and switches to broadcast mode, after which nothing records the line.

If the socket's link is down when the command is accepted, steps 1 and 2 are
skipped and the removal proceeds without flush. A link that goes down
during steps 1 and 2, or a timeout of the socket (see `Timeouts`_), ends the
wait for ``RSP_FLUSH_DONE`` and the removal goes on from step 3.

A socket whose link goes down, or that the RAS unit reports lost after a
timeout, is removed without flush as soon as no other flow runs. From the
loss until that removal starts, ``BUSY`` reads 1 and commands are refused.

A socket lost while the mode was directed may own lines that only the
probe filter records. If an uncorrectable probe-filter error switches the
home to broadcast mode before the removal sweep of such a socket has read
every set, the sweep still runs to its end, and from the switch (or from
step 3, if the switch came first) until ``BUSY`` clears:

* no request is accepted, so no REQ credit is returned for a request that
  waits,
* the lost socket is a broadcast target again, so a transaction that
  chooses its targets in this interval is poisoned as described in `Loss of
  a socket`_. Only transactions allocated before the switch can be in this
  position,
* every set is read once, the set with the error included, and each
  readable entry that names the socket as owner (``PFS_EM`` or ``PFS_O``) is
  evicted. The eviction invalidates every enabled socket and writes the line
  to memory poisoned, unless another socket answers with dirty data. An
  entry that lists the socket only as a sharer is left, because the line is
  clean elsewhere.

The entry that holds the uncorrectable error cannot be read, so a line
that the socket owned there is not poisoned. It is covered only by the
fatal ``ERR_PF_UNCORRECTED`` and, when ``CTRL.SYNC_FLOOD_EN`` is set, by
sync flood. A read of such a line after the removal can return the value
in memory with ``STS_OK``. A line that a transaction allocated before the
switch writes in full, and that the sweep evicts afterwards from an entry
that still names the socket, is written poisoned, so whether such a write
survives is free.


Errors
------

Every error is counted in ``ERR_COUNT.ERRORS`` and in the count of its code
(``ERR_CLASS0`` to ``ERR_CLASS4``). Every unexpected response is counted on
its own, including several that arrive in one cycle. The log captures the
first error after a clear with its code, address field, port and tracker
index, and a fatal error replaces a non-fatal one that is already logged.
``ERR_STATUS.OVERFLOW`` is set when an error arrives that the log does not
keep, whether it replaces the logged one or not. A clear empties the log,
the overflow bit and all counts. Errors that arrive in the cycle of the clear
(the last access-phase cycle of the ``ERR_CLEAR`` write) are kept, so a clear never hides an error that arrives while it takes effect.
``irq_error`` is high while the log holds an error and ``CTRL.IRQ_EN`` is set.
A fatal error with ``CTRL.SYNC_FLOOD_EN`` set raises ``sync_flood_req``,
which stays high until reset.

.. list-table::
   :header-rows: 1
   :widths: 24 10 36 30

   * - code
     - fatal
     - cause and action
     - address field
   * - ``ERR_DECODE`` (1)
     - no
     - A request decodes to MMIO, no range or another home, and gets an error
       response. A back-invalidation line that no range maps back has its
       entry written invalid without probes.
     - system line address, or the local line address for a reverse decode
   * - ``ERR_PF_CORRECTED`` (2)
     - no
     - A single-bit error in a probe-filter entry is corrected and written
       back corrected with the transaction's update. Also counted in
       ``ERR_COUNT.CORRECTED``.
     - local line address
   * - ``ERR_PF_UNCORRECTED`` (3)
     - yes
     - A double-bit error. The home switches to broadcast mode at once
       (ending a warm-up or a sweep), and the transaction is probed by
       broadcast. The removal sweep of a socket lost in directed mode is
       not ended (see `Socket removal`_). Directed mode returns only
       through warm-up.
     - local line address, or for an error found by a sweep read the set
       with the tag bits zero
   * - ``ERR_AXI`` (4)
     - no
     - RRESP or BRESP of SLVERR or DECERR. Read data is returned with
       ``STS_POISON``. Every such R beat is logged, including one whose data
       is discarded.
     - local line address
   * - ``ERR_POISON`` (5)
     - no
     - Read data with ``m_axi_ruser`` high, returned with ``STS_POISON``.
       Every such R beat is logged, including one whose data is discarded.
     - local line address
   * - ``ERR_UNEXPECTED`` (6)
     - no
     - A response whose htag, port, opcode or state no transaction expects,
       or a ``RSP_FLUSH_DONE`` with no flush outstanding to that socket. It is
       dropped with no effect other than its credit. Its data, if any, is
       not written anywhere.
     - port in bits 2:0, response header in bits 31:6
   * - ``ERR_PROBE_TIMEOUT`` (7)
     - yes
     - A probe, flush-cache, pull, acknowledgment or link credit wait
       exceeded its limit (see `Timeouts`_). The socket is treated as lost.
     - socket ID in bits 2:0
   * - ``ERR_LINK_DOWN`` (8)
     - outside directed mode
     - ``link_up`` of an enabled socket's port fell. The socket is treated as
       lost.
     - socket ID in bits 2:0
   * - ``ERR_REFUSED`` (9)
     - no
     - A refused command.
     - the command word, with bits 15:4 zero

``ERR_INFO.PORT`` and ``ERR_INFO.TID`` hold the port and htag of a logged
``ERR_UNEXPECTED``, and the port of a logged ``ERR_PROBE_TIMEOUT``. They are
zero for the other codes.

Poison
~~~~~~

A line read from memory with ``m_axi_ruser`` high or an error response, or
delivered by a socket with ``STS_POISON``, is poisoned. A line whose dirty
copy may have been lost with a socket is poisoned too
(see `Loss of a socket`_). A requester receives a poisoned line with
``STS_POISON`` and the granted state. Dirty data from a probe that wins over
a poisoned memory read is not poisoned.

A poisoned line keeps its poison through every merge. A partial
``NC_WRITE`` or an ``ATOMIC`` on a poisoned line writes the merged line with
``m_axi_wuser`` high, and a partial ``NC_WRITE`` whose pulled data has
``STS_POISON`` does the same. An ``ATOMIC`` on a poisoned line is answered
with ``STS_POISON``, and its result is written although the old value it used
is undefined. Only a full-line ``NC_WRITE`` or a write-back of clean data
writes the line unpoisoned. Every other poisoned line that is written back is
written with ``m_axi_wuser`` high.

A poisoned line whose data no socket and no memory read supplied, such as a
line evicted by the removal sweep of a lost owner, is written with zero data.

Loss of a socket
~~~~~~~~~~~~~~~~

A socket is lost when ``link_up`` of its port falls or when one of its waits
times out. A lost port stays lost until its socket is no longer in
``SOCKET_EN``. The responses that the home received from it before the loss
are still taken. Once they have been passed on, the
transactions waiting on the lost socket complete at once:

* its outstanding probe answers count as ``RSP_PRB_ACK`` with state I,
* in directed mode, a transaction whose lookup named the lost socket as
  owner (``PFS_EM`` or ``PFS_O``), and that got no dirty data from another
  socket, treats its line as poisoned. A read writes the line to memory
  poisoned and returns it with ``STS_POISON``, or passes it poisoned to a
  requester granted M. A read whose probe another socket answered keeping
  the line in E, M or O writes nothing, because that socket still holds
  the line. The line stays unpoisoned in memory even when that socket
  sends an eviction of it before the read completes, because the eviction
  is ordered behind the read. An eviction, of a victim or by the removal sweep,
  writes the line to memory poisoned. The filter does not tell E from M, so
  a line that the lost socket held clean in E is poisoned too. A read whose
  probe the lost socket answered before the loss was no longer waiting on
  it, and returns the dirty data of that answer, or else the line as it
  read it from memory, without the poison of the loss. If the socket kept
  the line in E or O, the entry still names it as owner, so a later
  transaction on the line is poisoned,
* a transaction that was looked up in broadcast or warm-up mode, or whose
  lookup reported an uncorrectable error, has no owner to go by, because
  broadcast mode keeps no entries, warm-up cleared them and the error left
  the entry unreadable. Its line is poisoned as above when a lost socket was
  one of its probe targets (see `Probe targets and grants`_) and no answer
  from that socket was received before the loss. This holds whether the
  probe had been sent, was waiting for a credit or was chosen after the
  loss. A dirty-data answer from another socket replaces the poison, and
  a read whose probe another socket answered keeping the line in E, M or O
  writes nothing, as in directed mode,
* an ``UPGRADE`` of such a transaction whose requester is lost before its
  ``RSP_COMP_ACK`` has been received, before or after its data response,
  writes its line to memory poisoned, because the requester may have held
  the line in O. If another socket answered with dirty data, that data is
  written unpoisoned instead. The write is performed before the transaction
  completes, so every later read of the line returns ``STS_POISON`` until
  the line is written again,
* a data pull it owes cancels its transaction. A write-back from it writes
  its line poisoned, because the dirty data went with the socket. In
  directed mode a write-back whose lookup read the entry and did not find
  the socket named as owner has already given its data to a probe, and
  writes nothing. Other modes, and a lookup that reported an uncorrectable
  error, cannot tell, and write the line poisoned in both cases. A full-line
  or partial ``NC_WRITE`` or an ``ATOMIC`` from it is not performed. The line
  in memory keeps its value, unless the transaction's probes collected dirty
  data, which is then written to memory. A transaction that is poisoned as
  above writes the line poisoned instead. Outside directed mode this includes
  a write or atomic whose probe to the lost socket itself was not answered
  before the loss,
* a transaction of its own that collected dirty data and has not yet
  answered it writes that data to memory, poisoned if it came poisoned.
  This holds also when the socket that supplied the data kept the line in M
  or O, because the rule above that such a read writes nothing is for a read
  that collected no dirty data,
* a cache read of its own that left its REQ buffer before the loss completes
  as if its data response had been delivered. In directed mode its update
  lists the socket in the state it was granted, so a line granted E or M
  names the lost socket as owner and is poisoned as above by the next
  transaction that looks it up, or by the removal sweep. A transaction on the
  line that was allocated before the loss may be ordered ahead of that read,
  and is then not affected by it. Which order it takes is free. A
  transaction allocated after the loss is ordered after the read,
* an ``EVICT_CLEAN`` of its own that left its REQ buffer before the loss is
  performed. It is ordered behind any read of the socket on the line, so it
  removes the socket from the entry that such a read left, and a
  transaction ordered after it finds the line unpoisoned. A transaction
  allocated before the loss may be ordered ahead of the eviction (free). In
  directed mode it is then poisoned if the socket held the line in E. One
  still in the REQ buffer is dropped, so in directed mode the entry lists the
  socket until the removal sweep, and a ``RD_SHARED`` of the line may be
  granted S meanwhile,
* an ``RSP_COMP_ACK`` it owes counts as received,
* responses and probes to it are dropped without a credit, and
* the requests in its REQ buffer are dropped and their credits returned, as
  are all flits that arrive from it while it is lost.

Its requests are dropped without a response while it is lost. In broadcast and warm-up
modes the lines it owned cannot be found, which is why ``ERR_LINK_DOWN`` is
fatal outside directed mode. A timeout is fatal in every mode.

A link loss takes effect on the clock edge after the first edge at which
``link_up`` is sampled low, so a response transferred on that first edge is
still taken. A loss by a timeout takes effect one cycle before its
``ERR_PROBE_TIMEOUT`` enters an empty log, so responses from the socket are
dropped from the edge before the first edge at which ``irq_error`` is
sampled high (with ``CTRL.IRQ_EN`` set). When the log already holds an
error, the loss is not seen at the ports, and whether a response that the
socket sends in the last tick period of the wait is taken is free.

At the ports a request is seen to leave its REQ buffer by the return of its
credit. A request of the lost socket whose credit is returned on or before
the edge on which the loss takes effect left the buffer before the loss.
Whether one whose credit is returned on the next edge left it before the
loss or was dropped is free.

Outside directed mode a lost socket stays a broadcast target until its
removal holds its ports. Every transaction that chooses its targets before
then is poisoned as described above, unless the socket answered it before
the loss. The hold is not seen at the ports. It lies between the loss and
the fall of ``BUSY`` at the end of the removal, and never comes before the
end of a flow that was running at the loss, because the removal of a lost
socket starts only when no other flow runs. A transaction chooses its
targets when it reaches the head of its line, so a request picked before the
loss that waits behind another transaction on its line may choose them after
the hold. A request picked after ``BUSY`` has fallen does not probe the
socket. Where these bounds do not decide it, whether a line is poisoned is
free.

A port whose ``link_up`` has been low since the home left reset is absent,
not lost. Nothing is logged or poisoned for it, a probe to its socket counts
as answered with state I (see `Probe targets and grants`_), and the flits
that arrive on it are dropped and their credits returned. It takes part from
the edge after the first edge at which its ``link_up`` is sampled high. A
lost port becomes absent when its socket leaves ``SOCKET_EN`` while its link
is down, and so does a port of a socket not in ``SOCKET_EN`` whose link
falls. A socket removed while its link is down can therefore be added again
with ``CMD_ADD_SOCKET`` and takes part once its link is up. The home cannot
tell an absent socket from one that is not fitted, so a socket must hold no
line of this home when the link of its absent port comes up, as for
``CMD_ADD_SOCKET``.

When an enabled socket becomes lost, the reconfiguration controller is told
once, and removes the socket as in `Socket removal`_ without flush as soon as
no other flow is running. In directed mode that removal poisons the lines
that the socket still owns in the probe filter. It does so also when an
uncorrectable probe-filter error ends directed mode before or during its
sweep, as described at the end of `Socket removal`_.

Sync flood
~~~~~~~~~~

From the cycle after ``sync_flood_req`` rises, the home starts no new AXI
write and sends no new probe. A write whose address or data had already
been presented is completed, address and data, and no other write address
or data is presented. Requests are still accepted, memory reads still
issued and responses still sent, so a transaction that needs no new probe
and no write can still complete, but no write reaches memory and no probe
reaches a socket. The state, including the error log, is held until reset.

A probe that the flood holds back is not timed, so a transaction that needs
a probe waits until reset, and so does a warm-up or removal that waits for
a flush answer. Neither makes a socket lost (see `Timeouts`_).

Timeouts
~~~~~~~~

A shared tick pulses once every 2^(``TIMEOUT.PRESCALE`` + 4) cycles, which
is the tick period T. Each tracker entry keeps a 4-bit age for its waits on a
socket, and each port keeps one for its egress. An age counts ticks while
its wait lasts and restarts at zero when the wait ends. A wait times out on
the first tick that finds its age at LIMIT - 1 or more, so under a steady
limit it lasts between (LIMIT - 1) x T + 1 and LIMIT x T cycles. A limit of
zero turns that timeout off. A limit written while a wait runs applies to it
at once, and a wait whose age has already reached the new LIMIT - 1 times out
on the next tick. An age stops at 15, so a wait that began while its timeout
was off is bounded as soon as a limit is written.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - limit
     - field
     - wait
   * - probe
     - ``TIMEOUT.PROBE``
     - an entry's probe answers, from the probe engine accepting the probe
   * - pull
     - ``TIMEOUT.PULL``
     - the requester's ``RSP_WR_DATA`` after ``RSP_PULL``, and its
       ``RSP_COMP_ACK``
   * - credit
     - ``TIMEOUT.CREDIT``
     - a port's probe or response flit that is ready but has no credit
   * - flush
     - ``TIMEOUT.PROBE``, in units of 256 T
     - a socket's ``RSP_FLUSH_DONE``, from the probe engine accepting the
       ``PRB_FLUSH_CACHE`` of a warm-up or removal

A probe is held by the flood when the probe engine has accepted it and its
flit has not been sent by the cycle in which ``sync_flood_req`` rises. While
a probe to a socket is held, no probe wait on that socket times out, in any
entry. A probe wait on a socket whose probes were all sent before the flood
still times out. No flush wait times out during a flood, because the socket
answers only after its write-backs, and these need writes or probes that the
flood holds. A probe flit held by the flood does not count as waiting for a
credit. A response flit without a credit still does, and the pull wait is
kept as before.

A timed-out socket is logged as ``ERR_PROBE_TIMEOUT`` and treated as lost
(see `Loss of a socket`_). A probe or flush timeout names every port mapped
to the socket, and each of them is logged. At reset T is 256 cycles and
every limit is 15, so no wait on a socket lasts more than 3,840 cycles,
except the flush wait, which lasts at most 983,040 cycles.

The flush wait counts a tick of 256 T, because the socket writes back its
whole cache before it answers. It times out between
(LIMIT - 1) x 256 x T + 1 and LIMIT x 256 x T cycles after the probe was
accepted. The wait ends when ``RSP_FLUSH_DONE`` arrives on any port mapped to
the socket, or when the socket is lost. Its timeout ends a warm-up in
broadcast mode and lets a removal go on without the answer (see `Warm-up`_
and `Socket removal`_). An ``RSP_FLUSH_DONE`` that arrives after the timeout
is dropped while the port is lost, and is logged as ``ERR_UNEXPECTED`` once
the port is no longer lost.

Every wait of an entry is bounded. A wait on a socket ends within its limit.
A wait for a probe-filter port, the memory path or egress space ends because
the schedulers are round-robin and those units drain at a fixed rate once
their own waits have ended. A wait on memory ends when the AXI slave answers.
An entry that is the head of its line therefore retires within (PROBE + 2 x
PULL + 2 x CREDIT) x T cycles plus its memory accesses and scheduling, once
nothing holds it in the posted-write order. A posted write, ``FENCE`` or
``FLUSH`` in the order wait waits only for older posted writes and barriers
of its source, and is released at most 4 cycles after the last of them has
been performed, retired or released. An entry on a line or in an order wait
waits only for older entries, so an entry that k other entries are ahead of,
on its line or in its order, retires within k + 1 such periods. A request
that took a victim also waits for the victim's eviction, so the eviction and
the entries ahead of it on the victim line count as ahead of the request and
of every entry behind it. A lookup that needs a victim while the eviction
pool has no room waits for room in the order in which lookups were refused
it, so the evictions that hold the pool and the entries ahead of them on
their victim lines count as ahead of that request in the same way. A wait on
a lost socket ends within 3 cycles of the loss reaching the tracker.


Reset of the home alone
-----------------------

The sockets and their link layers run on while the home and its DDR5
controller are reset. The restart handshake above discards all messages of
the old transactions. The home comes back in broadcast mode, so lines held in
the sockets' caches stay coherent without a probe-filter entry. Directed mode
returns only through warm-up.

A socket whose link is down when the home leaves reset is absent until its
link comes up (see `Loss of a socket`_). Its probes count as answered with
state I meanwhile, so it must hold no line of this home when its link comes
up. A socket whose link stays up keeps its lines through the reset.

The transactions in flight at the reset are lost. A line that had write data,
write-back data or dirty probe data inside the home at the reset has an
undefined value afterwards. The reference model marks such a line unknown
until it is next written. Every other line keeps its value in memory and in
the caches.


Performance targets
-------------------

The targets below are measured at the ports with the shipped build.

* Latency: with the home idle and ``m_axi_arready`` high, a read that misses
  the probe filter raises ``m_axi_arvalid`` at most 8 cycles after the cycle
  in which its flit was presented on ``req_in_valid``. The same holds in
  broadcast mode, since the memory read does not wait for the lookup.
* Throughput: in directed mode with four sockets sending random reads to
  uncached lines, and a memory model that returns one line per cycle after 60
  cycles, the home accepts at least 0.9 requests per cycle over 20,000 cycles.
  A request is accepted when its REQ credit is returned. The sockets return
  credits at once and acknowledge each data response within 2 cycles of
  taking it, so its ``RSP_COMP_ACK`` is presented on ``rsp_in_valid`` at
  most 3 cycles after the ``RSP_DATA`` on ``rsp_out_valid``. The target holds
  for any order in which the home frees its tracker entries.
* Probe traffic: on a mix of 80% private lines, directed mode sends at most
  10% of the probe flits that broadcast mode sends on the same traffic.
* Reconfiguration: disabling 8 ways under full load finishes within 300,000
  cycles of the ``CMD`` write, and in no run of more than 64 consecutive
  cycles is no REQ credit returned on any port while a socket has a request
  waiting for a credit. Both figures hold for the memory of the throughput
  target and for a memory that takes one read address in 8 cycles
  (``m_axi_arready`` high one cycle in 8) and returns its data 60 cycles
  after it. Neither is stated for a slower memory.
