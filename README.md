# Velankanni-HN

The Velankanni-HN is the coherence home agent and sparse probe filter for one
DDR5-6400 sub-channel of a server processor with two to eight sockets. Every
request for a line homed on the sub-channel is serialized here. The home reads
memory speculatively, probes the sockets that may hold the line (every enabled
socket in broadcast mode, only the holders that the probe filter names in
directed mode), collects the answers and returns the data. It keeps 128
transactions in flight, holds a 131,072-entry, 16-way probe filter with SECDED
in SRAM macros, serves the on-die mesh port and seven socket links, and moves
one 64-byte line per cycle to and from memory over AXI4.

```
 ports 0..7                                                              AXI4
 REQ, RSP in ──► ingress ──► address map ──► tracker ◄──────────► memory path ◄──► DDR5
                  │  │        (2 stages)     128 entries           write buffer
                  │  │ data                  │  │  │  ▲
                  │  └──► data buffer ◄──────┘  │  │  │ victims
                  │ acks      │   ▲             │  │  │
                  └──► probe  │   └ atomics/IO ◄┘  │  BIE ◄── probe filter
                       engine │                    └──────────► 8,192 x 16
 PRB, RSP out ◄── egress ◄────┘◄─ probes                        (lookup, update)

 APB ──► registers ──► reconfiguration, RAS
```

The design is specified in `doc/` (reStructuredText): `doc/interface.rst`
gives everything seen at the ports and registers, `doc/microarchitecture.rst`
the units, pipelines and flows, `doc/design_review.rst` the review cases that
shaped the design, and `doc/formal.rst` the proofs. The protocol
and probe-filter pipeline models are in `dv/model/`. Software sees the registers through `sw/vhn_regs.h`.
The tools behind each make target are listed in `tools/README.rst`.

## Features that work now

- Coherent reads (shared, exclusive, upgrade), write-backs with data pull and
  cancel, clean eviction notices, non-coherent reads and writes (full line and
  byte-masked partial), atomics (add, and, or, xor, swap, compare-and-swap on
  4 or 8 bytes), on all eight ports.
- Posted writes performed in arrival order per source and stream, relaxed
  writes, fences that hold the later posted writes of their source, flushes
  answered after the write responses of the earlier posted writes, and the
  epoch flip as a fence for every source.
- Broadcast mode after reset, the warm-up flow to directed mode with
  flush-cache probes, directed probing from the probe filter, return to
  broadcast by command or on an uncorrectable probe-filter error.
- Probe filter of 8,192 sets by 16 ways in 4 banks, pipelined P0 to P3 with a
  lookup port and an update port, pending-allocation table, victim choice,
  eviction room given out in the order of refusal, and back-invalidation with
  eviction entries, SECDED correction and detection.
- Way disable in every mode: a sweep through the filter pipeline evicts the
  entries of the disabled ways in borrowed general tracker entries, with half
  of both filter ports while it has work, and requests are accepted
  throughout.
- Socket removal and addition: flush of the departing socket, hold of its
  ports, a removal sweep in directed mode, error responses afterwards, and a
  removal without flush of a socket whose link goes down or times out. The
  departing socket's cache requests are refused from the command on, so the
  flush covers every line granted to it, and broadcast probes leave it out
  from the hold of its ports.
- Two response lanes from the tracker to the egress (data pulls beside all
  other responses), so a stream of write-backs moves one line per cycle.
- Per-line chaining in allocation order, reserved write-back and eviction pools,
  speculative memory reads discarded when an owner supplies dirty data, a
  64-line write buffer with forwarding, at most one write per line on AXI, and
  a write-response report for flushes.
- Address map with two copies switched by epoch, interleave of 1, 2, 4 or 8
  homes, MMIO and error decode, reverse decode for back-invalidation.
- RAS: timeouts on probe answers, flush-cache answers, pulls, acknowledgments
  and link credits on a programmable prescaled tick, termination of a lost
  socket's transactions, poison of lines owned or owed by a lost socket,
  poison kept through every merge, a guard that keeps unexpected data out of
  the data slots with every unexpected response counted, sync flood that
  stops memory writes and probes, and an error log with overflow, port,
  tracker index and a count per error code.
- APB registers, command interface with refusals, interrupt, and 21
  performance counters of 48 bits with freeze, clear and a tear-free read of
  both halves.

## Building and testing

The test command that CI runs is

```
make lint test elab formal mutants coverage
```

through `bash .ci/run`, which runs the targets in three chains side by side
(coverage; tests; the tool check, formal proofs, lint, elaboration and
mutants in turn), reports each target with its time, and ends with a line
`N passed, N failed` over them. `make test` runs the top-level and unit tests
on fixed seeds, the longest first, and prints one line per test and its own
`N passed, N failed` line. `make coverage` builds the top-level testbench at
the reduced size in Verilator, runs on it every top-level test that is not a
performance measurement, a run from random register values or a known issue,
and merges the runs that pass. A test that asks for a smaller filter is told
its set count (`+FILTER_SETS`), which a test whose length grows with the
filter uses to keep its lines in that many sets. It fails when the line or branch figure is below 90% or
cannot be read, and lists every cover property of the bound checkers as hit
or missed (`build/coverage/covers.txt`). The exclusions, each with its
reason, are in `dv/tests/coverage.vlt`. Other targets: `make perf` (latency,
throughput, write-back stream, probe-traffic and reconfiguration
measurements), `make model` (outside CI), `make synth` (full-size synthesis
at the slow corner), `make pnr` and `make gate`.

`make pnr` builds the reduced configuration that the open flow can take:
32 tracker entries (pools of 26, 2 and 4, sweep limit 8), 512 probe-filter sets
and 16 write-buffer lines. Everything else is as shipped. Synthesis and the
router keep the units listed in `PNR_UNITS` of the Makefile (the top-level
units, the tracker's entry, allocation, ordering, result, lane and pick blocks,
and the write buffer) as modules of their own, so that the equivalence check
proves each unit against its own RTL and the top only wires them. The
routed netlist is then proved against the synthesized one, flat, because
the router adds ports to the units. After extraction, `syn/signoff.tcl`
writes the worst setup and hold slack at both corners, the same on the input
and output ports, the count of unrouted signal nets and the design-rule count
of the routed database to `6_signoff.rpt`, and `make pnr` fails on any miss.

`make gate` synthesizes the same reduced build and runs the netlist in the
simulator from unknown register values, through reset and the `smoke` test,
and fails if any control output (credits, valids, AXI and APB handshakes,
`home_ready`, `irq_error`, `sync_flood_req`, `reconfig_busy`) is unknown on a
clock edge after the first reset. The platform has no simulation models for
its RAM macros, so in this run the RAM wrapper `vhn_ram_sp` is kept as a box
and simulated from its RTL model. The target runs outside CI.

## Measured results

| target (requirement) | measured | make target |
| --- | --- | --- |
| idle probe-filter miss, acceptance to AXI read address, at most 8 cycles | 8 cycles worst, broadcast and directed modes, shipped build | `make perf` (`perf_latency`) |
| directed mode, 4 sockets, random uncached reads, 60-cycle memory, at least 0.9 requests per cycle over 20,000 cycles | 1.000 requests per cycle (20,000 in 20,000 cycles), shipped build | `make perf` (`perf_throughput`) |
| probes in directed mode at most 10% of broadcast on an 80% private mix | 0.018 (279 directed against 15,897 broadcast probes) | `make perf` (`perf_probe`) |
| 8 ways disabled under full load within 300,000 cycles, no acceptance gap over 64 cycles | met at the shipped size on a filled filter under full read load: the sweep finishes in 148,214 cycles and the longest run in which a waiting request was not accepted is 41 cycles; at 512 sets 10,240 and 30 cycles | `make perf` (`perf_reconfig`), `make run-way_disable_full_load` |
| write-back stream against 60-cycle write responses, one line per cycle (write-bandwidth budget, design review R11) | 1.000 lines per cycle (4,000 W beats in 4,000 cycles), shipped build | `make perf` (`writeback_stream`) |
| line and branch coverage of the RTL, at least 90% each | 93.6% of line points (760 of 812) and 93.0% of branch points (1,403 of 1,509), reduced build, merged from the 107 passing top-level runs, on an earlier revision before the cover tests; 41 of 49 cover points hit | `make coverage` |
| timing at 400 MHz (2,500 ps at the slow corner), full size | 660,027 cells, 125,903 registers and 80 RAM macros (64 of 2,048 x 39 and 16 of 64 x 256), area 330,442 um²; synthesis's layout estimate meets 2,500 ps with the 100 ps setup uncertainty of the constraints held back and 37 ps to spare beyond it, latest path from the ingress data lane's port register through the data-slot guard's decode and the data-buffer bank arbiter into a bank macro's chip enable; not laid out at full size. The run took 3.7 minutes of CPU and 2.2 GB, and 10 minutes of wall-clock time on the shared machine | `make synth` |
| reduced build routed, no DRC, no negative slack at both corners | met on an earlier revision of the RTL, before the response buffer's head register, the eviction-lookup order, the last poison fixes and the file splits, and with constraints that held back no setup uncertainty (`make pnr` has not been run since): every net routed with 0 router DRC violations and 0 wiring faults (1,372,417 instances); worst setup slack +330.87 ps (WC) and +1,307.43 ps (BC); worst hold slack +59.55 ps (WC) and +23.36 ps (BC); on the ports, worst hold +149.17 ps (WC) and +92.60 ps (BC) on outputs and +65.33 ps (WC) and +49.26 ps (BC) on inputs, worst setup +808.19 ps (WC) on outputs and +620.80 ps (WC) on inputs; hold repair added 170 buffers; the port figures come from port checks that were added after the run and then run by hand on its routed database and SPEF, and the wiring check was run by hand there too (both are now part of `syn/signoff.tcl`, which that run did not have) | `make pnr` |
| routed netlist equal to the RTL | equal, on the same run, in two steps with exit code 0 of the checker in all 26 checks: the synthesized reduced netlist against the RTL in 25 unit checks (the top, 21 units and the three variants of the tracker entry, the longest 58 s for the ingress), and the routed netlist against the synthesized one, flat and register by register, in 46 s, with the RAM macros compared at their pins | `make pnr` |
| reduced netlist from X: control outputs known after reset, one top-level test | `smoke` passes on the netlist and every control output is known on all 735 clock edges after reset, with the RAM wrapper simulated from its RTL model, on the same RTL and constraints as the reduced layout | `make gate` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with
its reason. `dv/tests/known_issues.txt` holds the failing tests that
`make test` reports as known.

- A socket lost in directed mode whose removal sweep is ended by an
  uncorrectable probe-filter error leaves the lines it owned in the sets not
  yet swept unpoisoned (design review R53). The error is fatal and requests
  sync flood when it is enabled. No test covers it.
- After a socket is lost, the reference model predicts the status of every
  read from the probes, answers and memory reads seen at the ports. It
  accepts either status where the interface specification leaves it free (no
  probe to the lost socket seen before the loss, and the request picked
  before `reconfig_busy` falls at the end of that socket's removal), and for
  a read looked up while the testbench does not know the probe mode (between
  a mode command or filter error and the test's read of the new mode). A
  timeout is seen at the ports only through `irq_error`, so a test with
  `CTRL.IRQ_EN` clear must report the lost socket to the model itself.
- The model also accepts either status for a line that a socket lost in
  directed mode was reading when it was lost, because the grant and the
  entry naming it as owner are not seen at the ports. An answer taken from a
  socket that a test has silenced, after `irq_error` rose and before the test
  reports the loss, may have been dropped, so the status of that read is free
  too. While the filter still lists a lost socket, a read of a line it held
  may be granted S.
- The random loss tests (`stress_ras_*`) fail. In `stress_ras_1` a cache
  read of a socket lost in broadcast mode collects another socket's dirty
  line after the loss, and the dirty data is not written to memory, so a
  later read returns the stale line. In `stress_ras_3` and `stress_ras_4`
  reads after a loss or timeout are poisoned where the model predicts OK,
  and in `stress_ras_2` lines that a lost socket owned are returned
  unpoisoned. These three are not yet traced to the design or the model.
- Eviction lookups go ahead of request lookups, but eviction updates still
  share one round-robin pointer with requests at the update port, and no
  bound assertion limits how long an eviction waits for its lookup.
- Structure: `vhn_trk_entry.v` is still about 1,000 lines (about 480 of
  logic, 370 of them the phase machine), and `vhn_mem_wbuf.v` (669) and
  `vhn_mem.v` (646) are not split. The shared one-hot encoder and select
  (`rtl/common/vhn_onehot_enc.v`, `vhn_onehot_mux.v`) serve the pickers and
  the reconfiguration controller, while `vhn_trk_rsp`, `vhn_trk_order` and
  `vhn_mem_wbuf` keep their own loops and `vhn_trk_rsp` its literal widths.
  The splits were proved equal to the RTL before them with a Yosys
  equivalence script that is not in the repository.
- Synthesis's layout estimate leaves four full-size paths with less than
  60 ps beyond the 100 ps held back: the ingress data lane through the
  data-slot guard's decode and the data-buffer bank arbiter into a bank
  macro's chip enable (37 ps), the home-ready flag into the tracker's pull
  pick (55 ps), a tracker entry's port into the tracker's completion pick
  (58 ps), and a probe-filter queue level into a tracker entry's chain
  release flag (59 ps). Synthesis spends spare time on area, so these figures
  show only that the paths meet. In a run on the same RTL but for one gate
  in the atomic unit, the closest path was the tracker's memory-read pick
  (11 ps), followed by the back-invalidation engine into the address map's
  reverse decode (14 ps).
- The second response lane, the eviction-room order and the bank-room offers
  of the probe-filter ports changed the architecture without a separate
  design review of their own beyond the rows R11 and R45.
- The write-back stream runs each response lane at exactly one response per
  cycle, so it has no slack. With write responses much slower than 60 cycles
  the 64-line write buffer becomes the limit again.
- Fairness of the bank-room offers at the probe-filter ports is argued in the
  microarchitecture (deadlock freedom) but not proved. An operation for a bank
  that is refilled whenever it has room could wait long, which only the
  tracker checker's dwell bound would catch.
- The ingress data-slot guard was the worst setup path after placement of
  the reduced build (-307.85 ps at the slow corner), from an ingress
  response-buffer pointer through the tracker's lanes, the data-buffer bank
  arbiter and back into the probe engine's error capture. The data buffer
  now tells the ingress whether its write would win the bank before the
  ingress's own request is known, the response buffer presents its head
  header from a register, the lane valid no longer waits for the guard's
  decode, and the probe engine captures the headers on any acknowledgment.
  The reduced layout in the results predates all four changes and the 100 ps
  of setup uncertainty in the constraints.
- The global checker's probe-filter inclusion check follows the filter
  through the words written to its entry RAMs, decoded by the SECDED decoder,
  and not through the RAM arrays, so a stored word that changes without a
  write (an injected error) is not seen by it. A word last written before a
  reset or an accepted warm-up is ignored, because the clear empties the
  filter.
- Mutants: of the 30 drawn faults (`make mutants`), M30 is waived with its
  reason in the table, and the others are killed by their tests or proved
  equivalent by `dv/mutants/equiv.sh`. M08 changes only a signal that the
  bound tracker checker reads and is proved equivalent on the whole tracker
  at 8 entries, not at the shipped size.
- The protocol model runs in six scopes, because the whole protocol at its
  size does not finish in five minutes. What the scopes leave out is listed
  in the protocol model check (`doc/model_check.rst`). The RTL has not been
  reviewed against the rules that the models added to the specification
  (design review R27 to R31); their step lists are top-level tests
  (`model_*`), which pass.
- The tracker's retirement bound is derived from bounded checks of 12 to 16
  cycles at 4 entries (`make formal`), not proved itself. The posted-write
  order is checked 8 cycles deep on the order unit alone, which does not
  reach a whole fence and flush sequence of one source (10 cycles), and the
  sweep engine is proved alone (`doc/formal.rst`). The limit of entries a
  sweep borrows is proved on the tracker at 8 entries.
- The order unit raises the hold of a performed posted write again after two
  epoch flips, because the write keeps its epoch bit until it retires. The
  tracker reads the hold only in the order wait, which the write has left
  before it is performed, so the raised hold is never read. That the wait
  comes first is a bounded check of 11 to 16 cycles (`make formal`) and a
  simulator assertion.
- The `cover_*` tests were written for the eight cover points of the bound
  checkers that no passing top-level run hit before. The register checker's
  back-to-back cover asked for a completed access in the cycle before a setup
  phase, which no cycle can be, and now asks for an access completed two
  cycles before the next one completes. A way-disable sweep ended by an
  uncorrectable error issued one more set read after its stop, which the
  sweep engine now holds back. Which cover points are hit is listed by
  `make coverage` (`build/coverage/covers.txt`).
- `bash .ci/run` runs three chains side by side: the tests and the
  coverage target at a lower priority, and the tool check, proofs, lint,
  elaboration and mutants at normal priority, because the proofs have
  wall-clock limits. On a clean clone on 8 cores the last run took 1.1
  minutes for lint, under a minute for elaboration, 5.0 for the proofs, 8.3
  for the mutants and 25.8 for the tests. The coverage target's Verilator
  build took 39 minutes at the lower priority, because its front end and the
  compile of the one 54 MB function that holds the test bodies were starved
  by the tests, and its longest run (`way_disable_full_load`) was still
  going 20 minutes after the build, so the whole run takes over an hour
  against the aim of half an hour. That run's mutant target failed on table
  rows whose lines had moved and on two proofs that lacked the shared
  one-hot modules; with both fixed, `make mutants` passes (19 killed, 10
  proved equivalent, M30 waived). The coverage target also runs the
  top-level tests a second time under Verilator.
- The coverage runs use one Verilator build at the reduced size, so a test
  that asks for a smaller filter runs with 512 sets. `order_evict_deadlock`
  and `perf_counters` keep their lines in the sets they ask for, so they do
  the same work as in their own runs, with the other sets of the filter
  empty. `order_evict_deadlock` has passed on the coverage build. The
  full-pool phase of `perf_counters` now sends two reads per tracker entry,
  and with it the test has passed at the coverage build's sizes in the
  simulator, but not yet on the coverage build. The SECDED encoder and decoder are continuous assignments, which carry no
  line points, so line and branch coverage says nothing about them.
- The routed netlist is proved in two steps (`tools/README.rst`): the
  synthesized netlist against the RTL unit by unit, and the routed netlist
  against the synthesized one, flat. The router adds ports to the units when
  it removes or inserts buffers across their borders, so a routed unit cannot
  be compared with its RTL alone.
- `make gate` runs only `smoke`, with the RAM wrapper from its RTL model and
  without the global checker's probe-filter inclusion check.
- Port timing. The port delays are the budget that the interface
  specification gives the neighbouring blocks (Port timing). They count from
  the clock's arrival at one register of the tree, a flip-flop of the reset
  synchronizer, so each corner times them with its own tree latency. With
  this, no endpoint of the reduced layout missed hold after clock-tree
  synthesis. A neighbour whose registers sit elsewhere in the tree sees its
  margin change by up to the skew of the tree (103.56 ps at the slow corner
  and 53.64 ps at the fast one in the routed reduced build).
