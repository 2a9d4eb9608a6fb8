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
                           ┌─────────────── reverse decode ────────────────────────────────────────┐
                           ▼                                                                       │
 ports ──► ingress ──► address map ─────────────► tracker ◄── lookups, updates ──► probe filter    │
 0..7       │ │ │      (2 stages)                 │ │ ▲ 128 entries                8,192 x 16      │
            │ │ │                                 │ │ │                              │ victims     │
            │ │ │                                 │ │ │                              ▼             │
            │ │ │                                 │ │ └─── evictions ────────────── BIE ───────────┘
            │ │ │                                 │ │
            │ │ └─ acks ───► probe engine ◄─ jobs ┘ │
            │ │                                     └── reads, writes ─────────┐
            │ │                                                                ▼
            │ └─ data ─────► data buffer ◄─────────────────────────────────► memory path ◄──► AXI4 to DDR5
            │                   │                                            write buffer
            │                   ▼                                               ▲
            └─ merge data ─► atomics/IO ────────────────────────────────────────┘

 ports ◄── egress ◄── probes (probe engine), responses (tracker), line data (data buffer)

 APB ──► registers, counters ──► reconfiguration, RAS
```

The design is documented in `doc/` in reStructuredText. The interface
specification gives everything seen at the ports and registers and is the
authority for the reference model and the tests. The microarchitecture
describes the units, pipelines and flows, and the design review keeps the
failing cases that shaped the design. Formal verification gives the proofs
and what they leave out, and the protocol model check gives what the models
of the socket protocol and the probe-filter pipeline (in `dv/model/`) cover.
Software sees the registers through the header `sw/vhn_regs.h`. The tools
behind each make target, with their versions, are listed in `tools/`.

## Features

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
  eviction entries, SECDED correction and detection. The tracker's pickers
  for the two filter ports alternate sweep ops with the others and eviction
  lookups with request lookups, keep each class pointer on its head until it
  is taken, and owe a head whose bank has no room that bank's next room.
- Way disable by command. In directed mode a sweep through the filter
  pipeline evicts the entries of the disabled ways in borrowed general
  tracker entries, with half of both filter ports while it has work, and
  requests are accepted throughout, because a borrow made while requests wait
  for room gives them the next freed entry. In broadcast mode only the enabled ways
  change, because warm-up clears the filter.
- Socket addition, and socket removal with a flush of the departing socket,
  a hold of its ports, a removal sweep in directed mode and error responses
  afterwards. A socket whose link goes down or times out is removed without
  flush. The departing socket's cache requests are refused from the command
  on, so the flush covers every line granted to it, and broadcast probes
  leave it out from the hold of its ports. The removal sweep of a socket lost in directed
  mode runs to its end after an uncorrectable filter error.
- Two response lanes from the tracker to the egress (data pulls beside all
  other responses), so a stream of write-backs moves one line per cycle.
- Per-line chaining in allocation order, reserved write-back and eviction pools,
  speculative memory reads discarded when an owner supplies dirty data, a
  data buffer of two one-write one-read banks, so memory data never waits
  for a reader, a 64-line write buffer with forwarding, at most one write per line on AXI, and
  a write-response report for flushes.
- Address map with two copies switched by epoch, each of four DRAM ranges
  with an interleave of 1, 2, 4 or 8 homes and two MMIO ranges, error
  decode, and reverse decode for back-invalidation.
- RAS with timeouts on probe answers, flush-cache answers, pulls,
  acknowledgments and link credits on a programmable prescaled tick, termination of a lost
  socket's transactions, poison of lines owned or owed by a lost socket,
  poison kept through every merge, a guard that keeps unexpected data out of
  the data slots with every unexpected response counted, sync flood that
  stops memory writes and probes without taking a socket whose probe it holds
  for lost, and an error log with overflow, port,
  tracker index and a count per error code.
- APB registers, command interface with refusals, interrupt, and 21
  performance counters of 48 bits with freeze, clear and a tear-free read of
  both halves.

## Ports

The ports of `vhn_top` are listed bit by bit in the interface specification
(Ports). Each socket-port signal is a vector of eight lanes, one per port,
with port 0 the on-die mesh and ports 1 to 7 the socket links.

| group | ports | width | direction |
| --- | --- | --- | --- |
| clock and reset | `clk`, `rst_n` (active low, asynchronous) | 1 | in |
| requests | `req_in_valid`, `req_in_flit` | 1, 69 per lane | in |
| | `req_in_credit` | 1 per lane | out |
| responses to the home | `rsp_in_valid`, `rsp_in_hdr`, `rsp_in_data`, `rsp_in_mask` | 1, 26, 512, 64 per lane | in |
| | `rsp_in_credit` | 1 per lane | out |
| probes | `prb_out_valid`, `prb_out_flit` | 1, 50 per lane | out |
| | `prb_out_credit` | 1 per lane | in |
| responses from the home | `rsp_out_valid`, `rsp_out_hdr`, `rsp_out_data` | 1, 26, 512 per lane | out |
| | `rsp_out_credit` | 1 per lane | in |
| link state | `link_up` | 1 per lane | in |
| memory, AXI4 manager | `m_axi_ar*`, `m_axi_r*`, `m_axi_aw*`, `m_axi_w*`, `m_axi_b*` | 36-bit address, 8-bit IDs, 512-bit data, 1-bit RUSER and WUSER poison | both |
| registers, APB | `psel`, `penable`, `pwrite`, `paddr`, `pwdata`, `prdata`, `pready`, `pslverr` | 12-bit address, 32-bit data | both |
| status | `home_ready`, `irq_error`, `sync_flood_req`, `reconfig_busy` | 1 | out |

## Building and testing

Every step is a make target, run from the top of the repository. `make`
alone runs lint, test and elab.

| target | what it runs | CI |
| --- | --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped and the reduced build, with each waiver and its reason in `rtl/lint.vlt` | yes |
| `make test` | every top-level and unit test in the event simulator on its fixed seed, the longest first, with one line per test and a closing `N passed, N failed` line | yes |
| `make run-NAME` | the test NAME alone, with its log in `build/test/NAME.log` and the simulator's exit code in `build/test/NAME.rc` | no |
| `make perf` | the latency, throughput, probe-traffic, write-back stream and reconfiguration measurements, with their figures | through `make test` |
| `make elab` | the elaboration check of synthesis for unintended latches, combinational loops and undriven or multiply driven nets | yes |
| `make formal` | the proof and cover jobs of `dv/formal` | yes |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv`, each applied to its own copy of the RTL and run against the test named for it, and the proofs of the equivalent ones, failing on a survivor that the table does not waive and on a run without a result | yes |
| `make coverage` | line and branch coverage of the RTL on the Verilator build of the testbench (below) | yes |
| `make check-tools` | fails when the simulator or the synthesis tool is missing | yes |
| `make model` | the protocol model in six scopes and the probe-filter pipeline model | no |
| `make synth` | synthesis of the shipped build at the slow corner, with the cell count and the timing estimate | no |
| `make pnr` | synthesis, layout, sign-off checks and equivalence of the reduced build (below) | no |
| `make gate` | the reduced netlist in the simulator from unknown register values (below) | no |
| `make clean` | removes `build/` | no |

A test listed in `dv/tests/known_issues.txt` is reported as known and does
not fail `make test` or `make coverage`, and a listed proof does not fail
`make formal`. CI runs `bash .ci/run` on a clean clone. The script runs the
tool check, lint, test, elab, formal, mutants and coverage in three chains
side by side (coverage alone, the tests alone, and the other targets in
turn), reports each target with its time, and ends with a line
`N passed, N failed` over the targets.

No top-level test is simulated twice at the same size in a CI run. CI calls
`make test SKIP_COVERED=1`, which leaves to `make coverage` every top-level
test that the coverage build runs at the test's own size and seed, and
`make coverage` fails on an unexpected test failure as `make test` does.
`make test` alone still runs every test.

| tests | run in CI by | size |
| --- | --- | --- |
| unit tests of the probe filter and the tracker | the event simulator (`make test`) | their own |
| performance measurements, and `way_disable_full_load` and `way_disable_small_pools`, which run the reconfiguration measurement at 512 sets | the event simulator (`make test`) | their own |
| runs from random register values | the event simulator (`make test`) | reduced |
| the removal under load (`remove_load_*`), whose load the reduced pools cannot reach | the event simulator (`make test`) | their own |
| known issues | the event simulator (`make test`) | their own |
| top-level tests that ask for another size (for example `way_disable_shipped`, `stress_3`, `perf_counters`) | the event simulator at their own size, and Verilator (`make coverage`) at the reduced size | both |
| every other top-level test | Verilator (`make coverage`) | reduced |

`make coverage` builds the top-level testbench at the reduced size in
Verilator, runs on it every top-level test that is not a performance
measurement (or the body of one at another size), a run from random register
values, a removal under load or a known issue, and merges the runs that pass.
The test bodies of each file run from an initial block of their own
(`run_group_test` in `dv/tb/tb.sv`), so that Verilator compiles them as
separate functions in parallel files. A test that asks for a smaller filter
is told its set count (`+FILTER_SETS`), which a test whose length grows with
the filter uses to keep its lines in that many sets. The target fails when
the line or branch figure is below 90% or cannot be read, and lists every
cover property of the bound checkers as hit or missed
(`build/coverage/covers.txt`). The exclusions, each with its reason, are in
`dv/tests/coverage.vlt`.

`make pnr` lays out a reduced build, and the shipped size is synthesized and
timed only (`make synth`). The probe filter is reduced to 512 sets, the tracker
to 32 entries (pools of 26, 2 and 4, sweep limit 8) and the write buffer to
16 lines. Everything else is as shipped. Synthesis and the router keep the
units listed in `PNR_UNITS` of the Makefile (the top-level units, the
tracker's entry, allocation, ordering, result, lane and pick blocks, and the
write buffer) as modules of their own, so that the equivalence check proves
each unit against its own RTL and the top only wires them. The routed
netlist is then proved against the synthesized one, flat, because the router
adds ports to the units. After extraction, `syn/signoff.tcl`
writes the worst setup and hold slack at both corners, the same on the input
and output ports, the recovery and removal slack on the registers' reset
pins, the count of unrouted signal nets and the design-rule count of the
routed database to `6_signoff.rpt`, and `make pnr` fails on any miss.

`make gate` synthesizes the same reduced build and runs the netlist in the
simulator from unknown register values, through reset and the `smoke` test,
and fails if any control output (credits, valids, AXI and APB handshakes,
`home_ready`, `irq_error`, `sync_flood_req`, `reconfig_busy`) is unknown on a
clock edge after the first reset. The platform has no simulation models for
its RAM macros, so in this run the RAM wrappers `vhn_ram_sp` and `vhn_ram_1r1w`
are kept as boxes and simulated from their RTL models. The target runs outside CI.

## Measured results

| target (requirement) | measured | make target |
| --- | --- | --- |
| idle probe-filter miss, acceptance to AXI read address, at most 8 cycles | 8 cycles worst, broadcast and directed modes, shipped build | `make perf` (`perf_latency`) |
| directed mode, 4 sockets, random uncached reads, 60-cycle memory, at least 0.9 requests per cycle over 20,000 cycles | 0.982, 0.984 and 0.984 requests per cycle on three seeds (19,643, 19,678 and 19,677 requests in 20,000 cycles), shipped build, sockets 4 to 7 removed, each socket acknowledging its data 2 cycles after taking it, and 11% to 12% of the data responses following their predecessor's home tag, so the tracker's entries free out of order | `make perf` (`perf_throughput`, `perf_throughput_2`, `perf_throughput_3`) |
| probes in directed mode at most 10% of broadcast on an 80% private mix | 0.017 (273 directed against 15,890 broadcast probes) | `make perf` (`perf_probe`) |
| 8 ways disabled under full load within 300,000 cycles, no acceptance gap over 64 cycles | met at the shipped size on a filled filter under full read load: with the throughput memory the sweep finishes in 164,452 cycles and the longest run in which a waiting request was not accepted is 35 cycles; with a memory that takes one read in 8 cycles and sets 0 to 1,023 filled, 43,906 to 43,958 cycles and 17 to 23 cycles on four seeds; at 512 sets 11,150 and 28 cycles, and at 512 sets with the reduced pools 15,901 and 30 cycles | `make perf` (`perf_reconfig`, `perf_reconfig_trickle` to `perf_reconfig_trickle_4`), `make run-way_disable_full_load`, `make run-way_disable_small_pools` |
| write-back stream against 60-cycle write responses, one line per cycle (write-bandwidth budget, design review R11) | 1.000 lines per cycle (4,000 W beats in 4,000 cycles), shipped build | `make perf` (`writeback_stream`) |
| line and branch coverage of the RTL, at least 90% each | 94.2% of line points (784 of 832) and 94.5% of branch points (1,483 of 1,570), reduced build, merged from the 292 passing coverage runs; 63 of 63 cover points hit | `make coverage` |
| timing at 400 MHz (2,500 ps at the slow corner), full size | 697,017 cells, 126,507 registers and 88 RAM macros (64 single-port of 2,048 x 39 for the probe filter, 8 single-port of 64 x 256 for the write buffer and 16 one-write one-read of 64 x 64 for the data buffer), area 325,711 um²; synthesis's layout estimate meets 2,500 ps with the 100 ps setup uncertainty of the constraints held back and 43 ps to spare beyond it, latest path from a tracker entry's state register into another entry's `linked` register; not laid out at full size | `make synth` |
| reduced build routed, no DRC, no negative slack at both corners | met: every net routed, 0 router DRC violations and 0 on the DRC check of the routed database, 1,251,168 instances (752,633 of them fill), 98,288 registers, 80 RAM macros (64 single-port of 128 x 64 for the probe filter and 16 one-write one-read of 64 x 64 for the data buffer), 92,870 um² at 42% utilization; with the 100 ps setup uncertainty in force, worst setup slack +254.78 ps (WC) and +1,204.85 ps (BC), worst hold slack +55.18 ps (WC) and +21.18 ps (BC), on the ports setup +492.78 ps (inputs) and +630.73 ps (outputs) at WC, hold +63.53 ps and +159.42 ps at WC and +49.57 ps and +100.70 ps at BC, reset recovery +1,245.77 ps (WC) and removal +150.48 ps (BC); worst setup endpoint a tracker entry's `linked` register | `make pnr` |
| routed netlist equal to the RTL | on the layout above, equal in two steps with exit code 0 of the checker in all 26 checks: the synthesized reduced netlist against the RTL in 25 unit checks (the longest, `vhn_ingress`, 21 s) and the routed netlist against the synthesized one, flat (26 s) | `make pnr` |
| reduced netlist from X: control outputs known after reset, one top-level test | `smoke` passed on the netlist with every control output known on all 737 clock edges after reset | `make gate` |

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a
weakness, with its reason. `dv/tests/known_issues.txt` holds the failing
tests and proofs that `make test`, `make coverage` and `make formal` report
as known.

- Random loss stress (`stress_ras`, 68 seeds in the suite). Tracing its
  failures has found six design faults, all fixed and covered by directed
  tests: R55, R63, R66, R82 and R93 in earlier rounds, and R100 in the
  latest one (a poisoned read whose requester was itself the lost socket
  wrote its line to memory poisoned although another socket had answered
  keeping the line in E, so a good line became uncorrectable,
  `ras_lost_reader_kept_e_*`). The other failures were faults of the
  reference model (R57 to R60, R64, R65, R67 to R74, R77 to R81, R83, R89,
  R90, R92, R94, R97, R98, R101, R102, R104 to R109) or of the loss stress's
  own checks (R91, R99, R103, R119, R120). Seeds 101 to 160 were run
  outside CI in earlier rounds. In the latest round seeds 201 to 460 were
  run outside CI in the event simulator at the reduced size (258 runs, 8
  to 40 commands, 24 to 96 lines, gaps of 600 to 1,500 cycles, sync flood
  on 95 of them, `+LOSS_FLOW=1` on 113, and 16 sets at the shipped tracker
  size on 7), with sockets lost by link loss and by every kind of timeout
  in broadcast, warm-up and directed mode and in the middle of way-disable
  sweeps, removals, warm-ups and epoch switches. 221 passed. Seeds 301 to
  470 were run on the coverage build, which draws other random runs from
  the same seeds (170 runs, 8 to 30 commands, 24 of them with 16 sets), and
  163 passed. 300 runs of 30 other randomized loss tests (seeds 201 to 210:
  `sync_flood`, `link_down`, removal, flush-timeout, `lost_writer` and
  `remove_load` tests) in the event simulator and 70 on the coverage build
  passed except `link_down_broadcast` seeds 201 and 209 (model fault R97).
  Every seed that failed is in the suite (`stress_ras_25` to
  `stress_ras_68`, `link_down_broadcast_2` and `_3`). The testbench's
  random runs moved when test groups were added, so each seed now draws
  another run than the one that failed. On this revision `stress_ras_3`
  and `stress_ras_48` failed in the event simulator on faults of the
  reference model, now fixed (a reused record kept a lost socket's answer
  as keeping the line, a partial write whose only dirty answers the home
  may have dropped was required to be clean, and a lost socket's `NC_READ`
  looked up after the loss was required to read clean), and `stress_ras_34`
  on the coverage build on another (poisoned dirty data that a lost
  socket's unperformed write may have collected marked the home's copy
  poisoned while another request owned the record), also fixed. The 149
  tests of the loss-stress and RAS groups were run in the event simulator
  with the model fixes of R132 and R133 (147 passed, `stress_ras_47` and
  `stress_ras_55` failed) and, separately, with those of R135 and R136
  (147 passed, `stress_ras_7` and `stress_ras_13` failed). With all four
  fixes together only those four seeds were run in the event simulator,
  and CI runs the reduced-size seeds on the coverage build. On the
  coverage build the four seeds and, with the fixes of R132 and R133, the
  RAS groups passed. Each of the four had been traced to a fault of the
  reference model in which the home's status is one that the interface
  specification requires or allows. On the coverage build `stress_ras_27`
  and `lost_writer_offsets_posted` fail (see `dv/tests/known_issues.txt`
  for each status and cycle). The last is a fault of the loss stress's
  posted-write window, and the first a fault of the reference model
  (R121, open). Traced model faults R131 and R134 are fixed as well, so
  `stress_ras_19` and `stress_ras_14` pass. The seeds that reached R122 and R123 no longer
  do, so a directed test of each is owed. No data
  corruption or hang of the design was found in this round. One read of wrong data with good status after a
  sync-flood reset (seed 110, in an early round) was never traced and was
  not seen again.
- After a socket is lost, the reference model accepts either status where
  the interface specification leaves it free (no probe to the lost socket
  seen before the loss, a request picked before the end of its removal, a
  read looked up while the testbench does not know the probe mode, a line
  the lost socket was reading). After a loss many reads are therefore
  checked only for their data (4,704 in one stress run). A timeout is seen
  at the ports only through `irq_error`, so a test with `CTRL.IRQ_EN` clear
  must report the lost socket to the model itself, and the model drops the
  answers taken on the edge before `irq_error` rose, which is exact only
  when the timeout enters an empty error log.
- A read whose requester is lost before its data response leaves names the
  lost socket as owner in directed mode, so the next read of the line is
  poisoned although memory holds good data. The home cannot tell whether the
  response reached the socket, so the line is treated as owned.
- After an uncorrectable filter error ends directed mode while a lost
  socket's removal sweep runs, no request is accepted until that sweep ends
  (about 46,000 cycles at the shipped size, design review R56). Only a
  double fault reaches this.
- The probe-filter port pickers' bounds are proved by k-induction at 4
  entries (`pick-update`, `pick-lookup`): an op is taken within 2N(G + 1)
  cycles on the update port and 8(N - E)(G + 1) on the lookup port, where G
  is the longest run of cycles in which a bank is without room, and on the
  lookup port the cycles in which the filter refuses a held offer are not
  counted. `bankroom-gap` proves G at most 12 on the filter outside a
  clear, so the waits hold only outside a clear. 12 is not shown to be the
  smallest such bound. The picker harness assumes that an entry keeps asking
  until it is taken, while the tracker can withdraw a request through
  `pf_room_wait`.
- The reconfiguration measurement at the reduced pools
  (`way_disable_small_pools`) runs only in the event simulator. On the
  coverage build of an earlier revision its sweep was still running after
  400,000 cycles, and the cause was not found. A sweep could then starve
  for its first borrowed tracker entry while entries retired one at a time
  (design review R85 and R86, fixed), which may have been that cause. With
  the fix the measurement finished in 15,734 cycles in the event simulator
  and in 15,872 cycles on the coverage build (built from the revision
  before the removal-hold change of R88, which takes no part in a
  way-disable sweep), with a longest acceptance gap of 28 cycles, on an
  earlier revision. On this revision it finishes in 15,733 cycles in the
  event simulator (`make run-way_disable_small_pools`).
- The tracker's retirement bound (T9, every entry retires within 628
  cycles of its allocation) is proved by k-induction at 4 entries
  (`tracker-retire`) with answers within one cycle, banks that always have
  room, no lookup replay and no lost port. It takes the properties of the
  `tracker-work` job (T1 to T5, T7, T8, W1) and the order unit's O2 as
  assumptions, each proved in its own job. The tracker harness lets the
  atomic unit hold a lost merge's cancel for at most 3 cycles. `aio-prove`
  shows this on the atomic unit for the 2 merges of that harness, assuming
  one merge per general entry. At the shipped size a cancel can wait behind
  the pulled data of many merges. L1 remains a bounded check.
- Structure: `vhn_trk_entry.v` is about 1,000 lines (about 490 of logic,
  370 of them the phase machine), and `vhn_mem_wbuf.v` (669) and
  `vhn_mem.v` (646) are not split. `vhn_trk_rsp`, `vhn_trk_order` and
  `vhn_mem_wbuf` keep their own one-hot loops, and `vhn_trk_rsp` its literal
  widths.
- Full-size synthesis meets 2,500 ps by its layout estimate with 43 ps
  beyond the 100 ps held back (`make synth`), on a path from a tracker
  entry's state register into another entry's `linked` register. Earlier
  revisions of the RTL met with 3 ps and 50 ps to spare on other paths.
  Synthesis spends spare time on area, so the figure shows only that the
  paths meet, and untouched paths move by tens of picoseconds between runs.
  The margin is thin.
- The second response lane, the eviction-room order, the bank-room offers
  and the owed heads of the filter port pickers changed the architecture
  without a separate design review beyond rows R11, R45 and R61.
- The write-back stream runs each response lane at exactly one response per
  cycle, so it has no slack. With write responses much slower than 60 cycles
  the 64-line write buffer becomes the limit again.
- The global checker's probe-filter inclusion check follows the filter
  through the words written to its entry RAMs, decoded by the SECDED decoder,
  and not through the RAM arrays, so a stored word that changes without a
  write (an injected error) is not seen by it. `ras_poison_merge` caches no
  line in its directed phase, so it makes no inclusion check.
- The `TRK_FULL` and `REQ_STALL` counters are checked against bounds, not
  exact counts, because the specification gives no port-visible time for a
  request's entry into the REQ buffer or its pick. The acceptance-gap figure
  counts only cycles in which no port got a REQ credit, so one starved port
  is not caught by it.
- After a loss the reference model keeps a record per tracker index
  (htag) and per request tag, and each record reused across transactions
  has been a source of wrong predictions (design review R64, R65, R67, R70).
  The model now predicts a read only from memory reads and probes begun
  after its request arrived.
- Mutants (`make mutants`, deliberate test bugs applied to copies of the
  RTL): 53 rows, one drawn line at least in every unit file. 42 are killed,
  10 proved equivalent and M30 waived. Each equivalent's line was read and
  is live logic (reset values that are reloaded or masked before use, loop
  passes past the end of a vector, defaults that every index overrides). M08 left the table with its line, the unused `upd_owed`
  of the tracker entry, and M14 and M17 with theirs when the data buffer's
  banks became one-write one-read. Four checker rules were added for drawn mutants
  that no test caught: the tracker's pickers hold an offer until it is taken
  (`vhn_trk_pick_chk`), the sweep is busy only after a start, a port's
  response idle flag is high exactly when the port holds none of its
  responses (M55), and neither response lane of the tracker is held back
  while a port has room for its response and the other lane has none
  waiting for that port (M64). `ras2_lost_acks_buffered` takes a port down
  while acknowledgments wait in its RSP buffer, and its own count of
  unexpected responses also finds M55 without the checker rule (five
  acknowledgments counted as unexpected). The rules
  R27 to R31 were also taken out of a copy of the RTL one at a time
  (`bash dv/mutants/run.sh dv/mutants/rules.tsv`, outside CI): 10 caught,
  4 waived with their reasons.
- The protocol model runs in six scopes, because the whole protocol at its
  size does not finish in five minutes. What the scopes leave out, and where
  the RTL implements each rule that the models added (R27 to R31), is in
  the protocol model check (`doc/model_check.rst`). The wording of R29
  (transactions allocated before the warm-up clear) differs from the RTL,
  which decides by whether the lookup came before the clear; no port shows
  the difference.
- The order unit raises the hold of a performed posted write again after two
  epoch flips, because the write keeps its epoch bit until it retires. The
  tracker reads the hold only in the order wait, which the write has left
  before it is performed, so the raised hold is never read.
- A sync flood masks the probe timeout per socket: while any probe to a
  socket is held by the flood, no probe wait on that socket times out, also
  one whose probe left before the flood, because the entries do not record
  which of their probes have left. A warm-up or removal waiting for a flush
  answer when the flood rises waits until reset, also for a socket that has
  failed. Both follow the interface specification (Sync flood).
- The data buffer's two same-row waits (a read of a slot whose memory data is
  presented in that cycle, and socket data for a slot that a reader
  presents) were not reached in the random, stress or throughput runs in
  which they were counted, so simulation does not exercise them. The data
  buffer's checker asserts that a read and a write of one row never meet.
- The tracker's dwell, order-hold, work and retirement rules
  (`vhn_trk_dwell_chk`) do not count memory waits, a
  sync flood or a timeout turned off, and bound the rest by the timeouts'
  period plus 4,096 cycles of scheduling per state or per older entry. The
  4,096 cycles are the testbench's own figure, since the specification
  gives none. A request's wait for its victim's eviction and a lookup's
  wait for eviction room are waits on other entries, which can be younger,
  so these rules do not hold them to the entry's own bound. The end of the
  eviction wait is tied to the eviction by its own rule, but a room order
  that never grants is caught only by the retirement bound of `TRK_N`
  periods, which is itself a figure of the testbench: an entry that waits
  on one eviction after another can have more entries ahead of it over its
  life than can be live at once. The testbench's own limit on the life of
  a request at the ports (20,000 cycles unless a test sets another) counts
  memory and eviction waits, so a test of a slower memory or of evictions
  behind silent sockets raises it, as `progress_slow_memory` and
  `evict_wait_silent` do.
- The socket model does not follow two rules of the interface
  specification: it sends `RD_EXCL` from E and O as well as from I and S
  (Rules for sockets), and after a restart it sends again a write-back whose
  data a probe took before the reset, answering the home's pull with a
  cancel (Credits and the restart handshake). The random stimulus uses
  neither, and which directed tests reach them was not traced.
- CI: the last full `bash .ci/run`, on a clean clone of this revision's
  code with an empty HOME, passed every target in 79.3 minutes on 8 cores,
  which misses the half hour that the requirements aim at by far: lint,
  elaboration, the 31 proofs, the mutants (42 killed, 10 proved
  equivalent, one waived), 95 tests in the event simulator and 292
  coverage runs. The coverage chain took the whole time, its Verilator
  build alone about 26 minutes while the event simulator's runs loaded
  the machine to about 45. An earlier revision took 44.2 minutes.
  The testbench draws its random stimulus
  from the simulator's own generator, so a test on the coverage build is
  another
  random run than the event simulator's with the same seed. The top-level tests that run only in Verilator lose the
  event simulator's four-state checks there, so X faults in them are caught
  only by the random-start runs and `make gate`. The SECDED encoder and
  decoder are continuous assignments, which carry no line points.
- Layout: `make pnr`, its equivalence check, `make gate` and `make synth`
  were run on the RTL of this revision. Synthesis's own estimate of the
  reduced build misses by 162 ps on tracker entry-to-entry paths that cross
  kept module borders, while the routed result meets with 254.78 ps to
  spare, so the estimate is not a sign-off figure. Hold at the fast corner
  has +21.18 ps and reset removal +150.48 ps. Synthesis in `make pnr` keeps 98 register
  bits that are constant and not reset (the zero upper bits of the probe
  engine's `done_tid_q`, for example) at that value. The port delays are the
  budget that the interface specification gives the neighbouring blocks
  (Port timing). They count from the clock's arrival at a register of the
  reset synchronizer, so each corner times them with its own tree latency,
  and a neighbour whose registers sit elsewhere in the tree sees its margin
  change by up to the skew of the tree (103.56 ps at the slow corner and
  53.64 ps at the fast one in an earlier routed reduced build). The routed
  netlist is proved in two steps (`tools/README.rst`), because the router
  adds ports to the units. `make gate` runs only `smoke`, with the RAM
  wrapper from its RTL model and without the global checker's probe-filter
  inclusion check. The layout's routing and report steps need about 6 GB,
  so they are not run beside the coverage build, which needs about 15 GB.
