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
  lookup port and an update port, pending-allocation table, victim choice and
  back-invalidation with eviction entries, SECDED correction and detection.
- Way disable in every mode: a sweep through the filter pipeline evicts the
  entries of the disabled ways in borrowed general tracker entries, with half
  of both filter ports while it has work, and requests are accepted
  throughout.
- Socket removal and addition: flush of the departing socket, hold of its
  ports, a removal sweep in directed mode, error responses afterwards, and a
  removal without flush of a socket whose link goes down or times out.
- Per-line chaining in allocation order, reserved write-back and eviction pools,
  speculative memory reads discarded when an owner supplies dirty data, a
  64-line write buffer with forwarding, at most one write per line on AXI, and
  a write-response report for flushes.
- Address map with two copies switched by epoch, interleave of 1, 2, 4 or 8
  homes, MMIO and error decode, reverse decode for back-invalidation.
- RAS: timeouts on probe answers, pulls, acknowledgments and link credits on a
  programmable prescaled tick, termination of a lost socket's transactions,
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
make lint test elab formal mutants
```

through `bash .ci/run`, which runs each target in turn and ends with a line
`N passed, N failed` over them. `make test` runs the top-level and unit tests
on fixed seeds and prints one line per test and its own `N passed, N failed`
line. Other targets: `make perf` (latency, throughput, write-back stream,
probe-traffic and reconfiguration measurements), `make coverage` (line and
branch coverage of the RTL, outside CI), `make model` (outside CI),
`make synth` (full-size synthesis at the slow corner) and `make pnr`.

`make pnr` builds the reduced configuration that the open flow can take:
32 tracker entries (pools of 26, 2 and 4, sweep limit 8), 512 probe-filter sets
and 16 write-buffer lines. Everything else is as shipped.

## Measured results

| target (requirement) | measured | make target |
| --- | --- | --- |
| idle probe-filter miss, acceptance to AXI read address, at most 8 cycles | 8 cycles worst, broadcast and directed modes, shipped build | `make perf` (`perf_latency`) |
| directed mode, 4 sockets, random uncached reads, 60-cycle memory, at least 0.9 requests per cycle over 20,000 cycles | 1.000 requests per cycle (20,000 in 20,000 cycles), shipped build | `make perf` (`perf_throughput`) |
| probes in directed mode at most 10% of broadcast on an 80% private mix | 0.018 (287 directed against 15,806 broadcast probes) | `make perf` (`perf_probe`) |
| 8 ways disabled under full load within 300,000 cycles, no acceptance gap over 64 cycles | not met: the sweep finishes in 186,772 cycles at the shipped size on a filled filter under full read load, but the longest run in which a waiting request was not accepted is 183,741 cycles (512 sets: 15,665 and 12,628 cycles) | `make perf` (`perf_reconfig`), `make run-way_disable_full_load` |
| write-back stream against 60-cycle write responses, one line per cycle (write-bandwidth budget, design review R11) | not met: 0.50 lines per cycle (2,008 W beats in 4,000 cycles), shipped build | `make perf` (`writeback_stream`) |
| line and branch coverage of the RTL, at least 90% each | 91.6% of line points (532 of 581) and 91.1% of branch points (970 of 1,065), reduced build, merged from the 41 passing top-level runs, on the RTL with the counters but before the ordering, sweep and RAS logic was added; not remeasured since | `make coverage` |
| timing at 400 MHz, full size | 636,786 cells and 123,460 registers; the synthesis layout estimate meets 2,500 ps at the slow corner with 76 ps to spare, on this revision (latest path from an ingress response-buffer pointer to the tracker's error-log address); not laid out at full size | `make synth` |
| reduced build routed, no DRC, no negative slack at both corners | every net routed, 0 router DRC violations; worst setup +353.6 ps (WC) and +1,108 ps (BC), worst hold +15.4 ps (WC) and +20.4 ps (BC), on the RTL of an earlier revision | `make pnr` |
| routed netlist equal to the RTL | not met: the equivalence check gave no answer within its budget | `make pnr` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with
its reason. `dv/tests/known_issues.txt` holds the failing tests that
`make test` reports as known.

- The reconfiguration target is missed (see the results). On a full filter
  under full load every miss needs eviction room, which goes to whichever
  lookup is in P3 when an eviction entry frees, so some lookups replay for
  far longer than 64 cycles while the sweep's borrowed entries compete for
  the same room (design review R45). `perf_reconfig` and
  `way_disable_full_load` fail, also on the tracker checker's dwell bound.
- `writeback_stream` fails: the tracker sends one response per cycle and each
  write-back needs a pull and a done, so a stream of write-backs moves 0.50
  lines per cycle against the one line per cycle of the write-bandwidth
  budget. A second response lane into the egress is needed.
- `removal_broadcast`, `removal_dirty_atomics_broadcast`, `add_socket` and
  `remove_broadcast` fail: in broadcast mode, transactions allocated after a
  departing socket's ports are held still take their targets from
  `SOCKET_EN` and probe it after the removal ends (design review R47).
- `removal_lost_directed` fails: a line owned by a socket lost in directed
  mode, with no transaction in flight, is not written poisoned by the removal
  sweep (design review R44).
- `model_link_down_warmup` fails: a transaction looked up in broadcast or
  warm-up mode does not poison its line for an answer still owed by a lost
  socket, so the read gets stale data with status OK (design review R30).
- `link_down_pending_directed` fails: two sockets lost together run two
  removal sweeps back to back with `BUSY` high throughout, and the
  reconfiguration checker's sweep-order assertion fires on the second sweep.
  Whether the flow or the checker is wrong is not yet resolved.
- A socket removed with a flush in broadcast or warm-up mode can keep a line
  granted to it between the flush-cache probe and its answer (design review
  R43). No test covers it.
- The ingress data-slot guard decodes the tracker's and probe engine's
  expectation from the header in the cycle of the write, a path through a
  128-entry compare into the data-buffer arbiter. The full-size synthesis
  above covers it, but it has not been laid out.
- The global checker's probe-filter inclusion check follows the filter
  through the words written to its entry RAMs, decoded by the SECDED decoder,
  and not through the RAM arrays, so a stored word that changes without a
  write (an injected error) is not seen by it.
- Mutants: of the 30 drawn faults (`make mutants`), M30 is waived with its
  reason in the table and M08 survives (it changes only a signal that the
  bound tracker checker reads); the others are killed by their tests or
  proved equivalent by `dv/mutants/equiv.sh`.
- The protocol model runs in six scopes, because the whole protocol at its
  size does not finish in five minutes. What the scopes leave out is listed
  in the protocol model check (`doc/model_check.rst`). The RTL has not been
  reviewed against the rules that the models added to the specification
  (design review R27 to R31); their step lists are top-level tests
  (`model_*`), of which only `model_link_down_warmup` fails.
- The tracker's retirement bound is derived from bounded checks of 12 to 16
  cycles at 4 entries (`make formal`), not proved itself. The posted-write
  order is checked only 7 cycles deep and on the order unit alone, the sweep
  is proved on the sweep engine alone, and the limit of entries a sweep
  borrows is checked by simulation only (`doc/formal.rst`).
- Line and branch coverage is measured outside CI and was not remeasured on
  the merged RTL.
- The routed netlist is not proved equal to the RTL: the equivalence check
  gave no answer within its 3,000-second budget at the reduced size. It needs
  a unit-by-unit check with the hierarchy kept.
- The layout needed about 97,000 hold buffers, driven by the 50 ps minimum
  input delay against the clock-tree spread. The port delays must be agreed
  with the neighbouring blocks. The reduced build has not been laid out again
  since the ordering, sweep, RAS and counter logic was added.
