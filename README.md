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
  writes, fences that hold later posted writes of their source, flushes
  answered after the write responses of the earlier posted writes, and the
  epoch flip as a fence for every source.
- Broadcast mode after reset, the warm-up flow to directed mode with
  flush-cache probes, directed probing from the probe filter, return to
  broadcast by command or on an uncorrectable probe-filter error.
- Probe filter of 8,192 sets by 16 ways in 4 banks, pipelined P0 to P3 with a
  lookup port and an update port, pending-allocation table, victim choice and
  back-invalidation with eviction entries, SECDED correction and detection.
- Per-line chaining in allocation order, reserved write-back and eviction pools,
  speculative memory reads discarded when an owner supplies dirty data, a
  64-line write buffer with forwarding and at most one write per line on AXI.
- Address map with two copies switched by epoch, interleave of 1, 2, 4 or 8
  homes, MMIO and error decode, reverse decode for back-invalidation.
- APB registers, command interface with refusals, interrupt, an error log
  with overflow, port, tracker index and a count per error code, and 21
  performance counters of 48 bits with freeze, clear and a tear-free read of
  both halves.
- RAS: timeouts on probe answers, pulls, acknowledgments and link credits on a
  programmable prescaled tick, termination of a lost socket's transactions,
  poisoning of lines whose owner was lost in flight and through every merge,
  a guard that keeps unexpected data out of the data slots, and a sync flood
  that stops memory writes and probes.

Not built yet: way disable in directed mode (the sweep), socket removal and
link-down termination, timeouts and poisoning of a lost socket's lines.
- APB registers, command interface with refusals, error log, interrupt and
  sync-flood request, 21 performance counters of 48 bits with freeze, clear
  and a tear-free read of both halves.
- Way disable in directed mode: a sweep through the filter pipeline evicts the
  entries of the disabled ways in borrowed general tracker entries, with half
  of both filter ports while it has work, and requests are accepted
  throughout.
- Socket removal and addition: flush of the departing socket, hold of its
  ports, a removal sweep that evicts every entry listing it, error responses
  afterwards, and removal without flush of a socket whose link goes down.

Not built yet: posted-write, flush and fence ordering beyond answering the
request, link-down termination, timeouts and poisoning of a lost socket's
lines.

## Building and testing

The test command that CI runs is

```
make lint test elab formal mutants
```

through `bash .ci/run`, which runs each target in turn and ends with a line
`N passed, N failed` over them. `make test` runs the top-level and unit tests on fixed seeds and prints
one line per test and its own `N passed, N failed` line. Other targets:
`make perf` (latency, throughput, write-back stream and probe-traffic
measurements), `make coverage` (line and branch coverage of the RTL, outside
CI), `make model` (outside CI), `make synth`
(full-size synthesis at the slow corner) and `make pnr`.

`make pnr` builds the reduced configuration that the open flow can take:
32 tracker entries (pools of 26, 2 and 4, sweep limit 8), 512 probe-filter sets
and 16 write-buffer lines. Everything else is as shipped.

## Measured results

| target (requirement) | measured | make target |
| --- | --- | --- |
| idle probe-filter miss, acceptance to AXI read address, at most 8 cycles | 8 cycles worst, broadcast and directed modes, shipped build | `make perf` (`perf_latency`) |
| directed mode, 4 sockets, random uncached reads, 60-cycle memory, at least 0.9 requests per cycle over 20,000 cycles | 1.000 requests per cycle (20,000 in 20,000 cycles), shipped build | `make perf` (`perf_throughput`) |
| probes in directed mode at most 10% of broadcast on an 80% private mix | 0.018 (287 directed against 15,806 broadcast probes) | `make perf` (`perf_probe`) |
| write-back stream against 60-cycle write responses, one line per cycle (write-bandwidth budget, design review R11) | 0.50 lines per cycle (2,008 W beats in 4,000 cycles), shipped build | `make perf` (`writeback_stream`) |
| line and branch coverage of the RTL, at least 90% each | 91.0% of line points (514 of 565) and 90.7% of branch points (950 of 1,047), reduced build, merged from the 39 passing top-level runs (performance measurements and random-start runs not included) | `make coverage` |
| 8 ways disabled under load within 300,000 cycles, no acceptance gap over 64 cycles | not measured: the way-disable sweep is not built | none |
| 8 ways disabled under load within 300,000 cycles, no acceptance gap over 64 cycles | not yet measured on a full filter at the shipped size. Shipped size under random traffic that leaves few entries in the disabled ways: 46,072 cycles from the command to `BUSY` clear, longest acceptance gap 5 cycles (run before the sweep kept its borrowed entries, not rerun since). 16 probe-filter sets with a full filter under read load: 587 cycles, longest gap 5 cycles | `make run-way_disable_shipped`, `make run-way_disable_full` |
| timing at 400 MHz, full size | 419,694 cells and 80,194 registers; the synthesis layout estimate meets 2,500 ps at the slow corner with 20 ps to spare (RTL of an earlier revision; not laid out at full size) | `make synth` |
| posted-write order unit alone at full size, 2,500 ps at the slow corner | 52,210 cells and 8,705 registers; the synthesis layout estimate meets 2,500 ps with 30 ps to spare (the full design has not been synthesized with it) | `make synth TOP=vhn_trk_order` |
| reduced build routed, no DRC, no negative slack at both corners | every net routed, 0 router DRC violations; worst setup +353.6 ps (WC) and +1,108 ps (BC), worst hold +15.4 ps (WC) and +20.4 ps (BC), on the RTL of an earlier revision | `make pnr` |
| routed netlist equal to the RTL | not met: the equivalence check gave no answer within its budget | `make pnr` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with
its reason. `dv/tests/known_issues.txt` holds the failing tests that
`make test` reports as known.

- `link_down` and the other link-down and timeout tests fail: the removal
  that follows a lost socket is not built, so `SOCKET_EN` keeps the lost
  socket. The lost socket's transactions are terminated, but the lines it
  owns with no transaction in flight are poisoned only by that removal.
- `model_link_down_warmup` fails: a transaction looked up in broadcast or
  warm-up mode does not poison its line for an answer still owed by a lost
  socket, so the read gets stale data with status OK.
- The ingress data-slot guard decodes the tracker's and probe engine's
  expectation from the header in the cycle of the write, a path through a
  128-entry compare into the data-buffer arbiter that has not been timed.
- `way_disable` fails: `CMD_SET_WAYS` that disables a way is refused in
  directed mode, because the way-disable sweep is not built. The
  reconfiguration target (8 ways in 300,000 cycles, no acceptance gap over 64
  cycles) is therefore not measured. A review of the two-port probe filter
  found that the sweep's budget no longer fits beside full request load
  without a share of both filter ports (design review R21).
- Socket removal (`CMD_REMOVE_SOCKET` is refused) is not built.
- Link-down termination and timeouts are not built. A socket lost in directed
  mode has the entries that list it evicted, but a dirty line it owned is not
  written to memory poisoned (design review R44).
- A socket removed with a flush in broadcast or warm-up mode can keep a line
  granted to it between the flush-cache probe and its answer (design review
  R43).
- The reconfiguration target (8 ways in 300,000 cycles, no acceptance gap over
  64 cycles) is not yet met on a full filter under full load. Some lookups
  replay for want of eviction room for over 4,096 cycles, against the tracker
  checker's dwell bound (design review R45).
- Posted-write, flush and fence ordering (FLUSH and FENCE are answered at
  once) and the epoch flip as a fence are not built. Flush completion needs a
  write-response report from the memory path, which has no port yet.
- Socket removal (`CMD_REMOVE_SOCKET` is refused), posted-write, flush and
  fence ordering (FLUSH and FENCE are answered at once) and the epoch flip as
  a fence are not built. Flush completion needs a write-response report from
  the memory path, which has no port yet.
- The tests of posted-write order, the epoch switch, socket removal and
  socket addition (`dv/tests/tests_order.mk`) fail until those features are
  built, each with its reason in `dv/tests/known_issues.txt`. Until then the
  reference model checks posted-write, fence, flush and epoch-switch order in
  those tests only; `+ORDER_CHECKS=1` turns the checks on in any other test.
- The global checker's probe-filter inclusion check follows the filter
  through the words written to its entry RAMs, decoded by the SECDED decoder,
  and not through the RAM arrays, so a stored word that changes without a
  write (an injected error) is not seen by it.
- Mutants: of the 30 drawn faults (`make mutants`), 19 are killed by
  their tests, 9 are proved equivalent by `dv/mutants/equiv.sh`, M30
  is waived with its reason in the table, and M08 survives (it changes
  only a signal that the bound tracker checker reads).
- `writeback_stream` fails: the tracker sends one response per cycle and each
  write-back needs a pull and a done, so a stream of write-backs moves 0.50
  lines per cycle against the one line per cycle of the write-bandwidth
  budget.
- The performance counters are checked by the `apb` test (one load in
  broadcast mode, freeze, clear, and a carry between the two halves of a
  preset counter) and by a bound checker that recounts every counter from its
  event signals in every test. No top-level test yet compares every counter
  with the testbench's own count of the events.
- The routed netlist is not proved equal to the RTL: the equivalence check
  gave no answer within its 3,000-second budget at the reduced size. It needs
  a unit-by-unit check with the hierarchy kept.
- The layout needed about 97,000 hold buffers, driven by the 50 ps minimum
  input delay against the clock-tree spread. The port delays must be agreed
  with the neighbouring blocks.
- The double-bit ECC path is tested in the probe-filter unit test only: no
  top-level test injects an error, because the filter's RAM is not reachable
  from the ports.
- Design review case R11 (write-back stream at one line per cycle against
  60-cycle write responses) has no committed test.
- The protocol model runs in six scopes, because the whole protocol at its
  size does not finish in five minutes. What the scopes leave out is listed
  in the protocol model check (`doc/model_check.rst`). The step list
  `model_queued_eviction` (design review R28) is not yet a committed test,
  and the RTL has not been reviewed against the rules that the models added
  to the specification (design review R27 to R31).
