# Gigha-TWA

Gigha-TWA is a tumbling-window counter reduction engine for an ad-click
analytics NIC. It takes event records from two 512-bit AXI4-Stream ports (two
records per beat, four lanes), counts impressions, clicks and cost per ad ID
in each window, and writes the results and any corrections to one 256-bit
AXI4-Stream output. Windows close on a watermark rule. Software sees the block
through AXI4-Lite registers. The design is SystemVerilog for one 333 MHz clock
on ASAP7.

This is release 1.1. It adds the heavy-hitter engine, a second top level
beside Gigha-TWA that reuses its ingest, queue, crossbar, watermark and window
units (see [Heavy-hitter engine](#heavy-hitter-engine)). Gigha-TWA keeps its
size and behaviour, apart from the corrections listed under
[Changes in release 1.1](#changes-in-release-11).

```
 port 0 ──► lane 0 ─┐                         ┌─► bank 0 ─┐
 (512 b)  ► lane 1 ─┤   lane queues (4 x 4,   ├─► bank 1 ─┤  flush scanner ─┐
 port 1 ──► lane 2 ─┤   8 deep) + crossbar    ├─► bank 2 ─┼─────────────────┤
 (512 b)  ► lane 3 ─┘                         └─► bank 3 ─┘                 ├─► output merger ─► 256 b out
     │ watermarks, force-close                    │ spills                  │
     ▼                                            ▼                         │
 watermark tracker + window control       late and spill ring (1,024) ──────┘
                     AXI4-Lite registers and counters
```

## Features

- Four lanes at one record per cycle each, two records per cycle sustained.
- Key hash, bank select and window classification without a divider.
- Four counter banks, each a d-left table of two sub-tables of 256 eight-way
  buckets per window parity, one RAM word per bucket, with one
  read-modify-write per cycle and forwarding between updates to the same
  bucket.
- 16,384 keys per window, two windows open, ping-pong tables.
- Fair crossbar that merges equal keys from different lanes.
- Watermark tracking for 64 sources with idle timeout, regression filter and
  monotonic effective watermark. Force-close by an event two windows ahead,
  skip-ahead over empty windows, drain on request.
- Late events, early events and spills leave as correction records through a
  1,024-entry ring. Nothing stalls ingest for the ring.
- 48-bit event counters, queue peak occupancy and status on AXI4-Lite, with a
  C header in `include/gtw_regs.h`.

## Record format

An input record is 32 bytes, little endian. Versions 1 and 2 differ only in
bytes 20 to 31. Gigha-TWA and the heavy-hitter engine ignore the campaign
and user ID of version 2.

| Bytes | Version 1 | Version 2 | Values |
|---|---|---|---|
| 0 | version | version | 1 or 2 |
| 1 | type | type | 1 impression, 2 click, 3 watermark |
| 2-3 | source ID | source ID | watermark source, 0 to 63 |
| 4-7 | ad ID | ad ID | key |
| 8-13 | event time | event time | ms (the watermark for type 3) |
| 14-15 | reserved | reserved | 0 |
| 16-19 | cost | cost | micro-units |
| 20-21 | reserved | campaign | 0 in version 1 |
| 22-23 | reserved | reserved | 0 |
| 24-31 | reserved | user ID | 0 in version 1 |

Every output beat is one 32-byte record whose first byte gives its kind:
result (1), window end (2), late correction (3), early correction (4) or spill
correction (5). The interface specification in `doc/interface.rst` gives the
field layouts, the window and watermark rules and the register map.

## Queue depth

Each lane has one queue per bank. The depth follows the back-pressure
analysis of per-output queues under Bernoulli load in "Fair Queueing for
Input-Buffered Switches with Back Pressure" (section 2). For ``N`` inputs at
load ``p`` per input, equation (6) gives the mean total occupancy of one
queue group as ``(N-1)/N * p^2 / (2(1-p))``. With four lanes at ``p = 0.5``
this is 0.19 entries. Under Zipf keys the hottest bank runs near ``p = 0.65``,
which gives 0.45 entries. Iterating the paper's Markov chain for the group
total (binomial arrivals, one departure per cycle) gives a probability of
2.3e-6 that a group holds nine or more entries at ``p = 0.5``, and 2.1e-4 at
``p = 0.65``. A single queue of a group can only overflow when the whole
group holds nine, so eight entries per queue meet the target of no
back-pressure under uniform keys, with margin for skew.

## Heavy-hitter engine

The heavy-hitter engine (`gtw_hh_top`) is a second top level beside
Gigha-TWA and works without it. It takes the same event records on the same
two ports, counts every event per ad ID in a count-min sketch whose cells hold
one counter per pane, and keeps per bank a table of candidate keys whose
estimate has reached a threshold `T`. When a pane closes, it writes the `K`
candidates with the largest estimates over the sliding window of the last `P`
panes to its own 256-bit output, followed by a report-end record. It has its
own AXI4-Lite registers. Ingest, lane queues, crossbar, watermark tracker,
window control, FIFOs and the RAM wrapper are Gigha-TWA's units.

```
 port 0 ──► lane 0 ─┐                         ┌─► sketch bank 0 ─┐
 (512 b)  ► lane 1 ─┤   lane queues (4 x 4,   ├─► sketch bank 1 ─┤
 port 1 ──► lane 2 ─┤   8 deep) + crossbar    ├─► sketch bank 2 ─┼─► reporter (top-K) ─► 256 b out
 (512 b)  ► lane 3 ─┘   with per-bank hold    └─► sketch bank 3 ─┘
     │ watermarks, force-close                        ▲ probes, slot clears
     ▼                                                │
 watermark tracker + window control ── hand-over ─────┘
                     AXI4-Lite registers and counters
```

- Four sketch banks, each four rows of 512 cells of eight 32-bit pane slots,
  one RAM per row written one slot at a time, with a saturating
  read-modify-write per cycle and forwarding at every spacing.
- Sliding windows of 1 to 6 panes over eight pane slots. Panes follow
  Gigha-TWA's window, watermark, force-close and skip rules. Late and early
  events are dropped and counted.
- A 32-entry candidate table per bank. A key is admitted when its estimate
  over its own pane's window reaches `T`, and evicted at a report when its
  estimate over the next window falls below `T`. A key whose true count over
  the window is at least `T` is a candidate at the report unless the report
  is marked incomplete.
- Reports rank by estimate, then by the smaller ad ID, write up to 32 results
  (`TOP_K`) and end with a report-end record that counts the keys above `T`
  and flags a skip or an incomplete report. A report and its slot clear take
  at most 4,096 cycles with 128 candidates at any ingest load, because a bank
  holds its crossbar grant for the report after two waiting cycles.
- Result records are of kind 0x11 and report-end records of kind 0x12, so
  one parser reads both blocks' streams. 24 48-bit counters, status and queue
  peaks are on AXI4-Lite, with a C header in `include/gtw_hh_regs.h`.

The engine's specification is `doc/hh_interface.rst`. Its units are described
in `doc/microarchitecture.rst` and its tests, proofs and cover points in
`doc/test_plan.rst`.

## Build and test

You need Verilator, slang, Yosys with its slang front end, SymbiYosys with
Yices and Bitwuzla, Python 3 with NumPy, and the simulator and synthesis
tools listed in `tools/`. The test command is:

```
make ci
```

It runs the steps below in order for both blocks, prints the wall time of
each, stops at the first failure and ends with one summary line. The times
are from one run on 8 cores from a clean clone with an empty home folder,
27 minutes (1,627 s) in all.

| Step | What it checks | Time |
|---|---|---|
| `make lint` | Verilator and slang on the full-size, formal-size and layout-size builds of both blocks | 13 s |
| `make test` | unit and top-level tests of both blocks on fixed seeds, from random initial state, with the proved properties as assertions and the cover points bound | 289 s |
| `make elab` | the elaborated designs for latches, loops and undriven or multiply driven nets | 1 s |
| `make mutants` | that every one of the thirty deliberate faults of each block's mutant table fails its test, or is proved equivalent or waived with its reason | 224 s |
| `make coverage` | at least 90% of each block's lines and branches over its unit and top-level tests in Verilator, and a hit of every cover point of the test plan | 594 s |
| `make formal` | every proof and cover task of `doc/test_plan.rst`, four at a time | 506 s |

`.ci/run` installs whatever open tool is missing, from Debian's packages with
`apt-get`, and NumPy through `pip` when `python3` is not the system Python,
and then runs `make ci`. A tool that it cannot install stops it with one line
that names the tool. Logs go to `build/`, or to the folder given with
`BUILD=`.

These targets run outside CI, as release checks:

- `make synth` and `make synth-hh` synthesize the full-size Gigha-TWA and
  engine and check the area and timing targets.
- `make pnr` and `make pnr-hh` lay out the reduced size of each block and
  check routing, timing, equivalence and the gate-level test.

Tool-specific commands live in `tools/`, which also says which tool runs each
step. Known issues are listed in `doc/known_issues.rst`.

## Results

Figures from the runs of the named make targets on release 1.1.

### Gigha-TWA

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flops, full size | at most 45,000 | 39,300 | `make synth` |
| SRAM, bits of the macros instantiated | at most 5.1 Mbit | 4,915,200 (600 macros of 128 x 64) | `make synth` |
| Setup slack at 3.0 ns, slow corner, synthesis estimate of the layout | at least 300 ps | +346.3 ps | `make synth` |
| Worst endpoint at 3.0 ns before buffering, slow corner | at least -100 ps | +14.8 ps | `make synth` |
| Peak queue occupancy, uniform and Zipf keys | derived depth 8 | 4 and 5 | `make test` (`top:line_rate_uniform`, `top:line_rate_zipf`) |
| Back-pressure cycles, uniform keys, 200K events | 0 | 0 | `make test` (`top:line_rate_uniform`) |
| Back-pressure cycles, Zipf keys, 200K events | at most 1% | 0 | `make test` (`top:line_rate_zipf`) |
| Back-pressure cycles, datagrams of 46 records | reported | 30 of 103,274 (0.029%), peak occupancy 8 | `make test` (`top:line_rate_datagram`) |
| Spread of records served, storm | at most 4 | 3 | `make test` (`top:storm`) |
| Longest head wait, storm | at most 8 cycles | 5 | `make test` (`top:storm`) |
| Spilled keys at 12,288 keys per window | below 1 in 10,000 | 0 of 36,864 | `make test` (`top:table_pressure`) |
| Close latency after the completing watermark | at most 224 cycles | 106 | `make test` (`top:watermark_skew`) |
| Flush of 1,500 keys, output always ready | at most 2,112 cycles | 2,058 | `make test` (`top:flush_duration`) |
| Flush of a full table (16,384 keys) | at most 18,789 cycles | 16,394 | `make test` (`top:flush_duration`) |
| Line and branch coverage of the RTL | at least 90% | 99.6% and 99.3% | `make coverage` |
| Cover points of the test plan hit | 17 | 17 | `make coverage` |
| Mutants killed | 30 | 30 of 30 | `make mutants` |
| Layout at reduced size: setup slack, slow and fast corner | at least 0 | +0.164 ns, +1.117 ns | `make pnr` |
| Layout at reduced size: hold slack, slow and fast corner | at least 0 | +0.059 ns, +0.025 ns | `make pnr` |
| Layout at reduced size: unrouted nets, DRC violations | 0, 0 | 0 of 186,408, 0 | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist, top-level data test from X | pass | pass | `make pnr` |

`make pnr` lays out a reduced size (`layout/gtw_layout_top.sv`) that keeps
every full-size width and way count: both ports and all four lanes, eight-way
buckets in packed words, full entries and counters, full window control,
queue depth 8 and a flush FIFO of 32. Only counts and depths shrink: two
banks of four buckets, four sources, a watermark FIFO of 4 and a ring of 4 x
32 entries. Four buckets of 1,152 bits are the smallest tables above the
4,096-bit limit under which arrays stay in flops, so the tables and the ring
are still built from macros. The block synthesizes to 113,332 cells and 156
macros.

The full-size block is not laid out, so `make synth` builds for 89% of the
period and judges the slack of its layout estimate against the whole 3.0 ns
(see `tools/README.rst`).

### Heavy-hitter engine

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flops, full size | at most 45,000 | 37,582 | `make synth-hh` |
| SRAM, bits of the macros instantiated | at most 5.1 Mbit | 2,097,152 (256 macros of 128 x 64) | `make synth-hh` |
| Setup slack at 3.0 ns, slow corner, synthesis estimate of the layout | at least 300 ps | +302.2 ps | `make synth-hh` |
| Worst endpoint at 3.0 ns before buffering, slow corner | at least -100 ps | +89.4 ps | `make synth-hh` |
| Peak queue occupancy, uniform and Zipf keys | derived depth 8 | 7 and 7 | `make test` (`hh:line_rate_uniform`, `hh:line_rate_zipf`) |
| Back-pressure cycles, uniform keys, 200K events at `P` of 1, 3 and 6 | 0 | 0 at each `P` | `make test` (`hh:line_rate_uniform`) |
| Back-pressure cycles, Zipf keys, 200K events at `P` of 1, 3 and 6 | at most 1% | 0 at each `P` | `make test` (`hh:line_rate_zipf`) |
| Overestimate mean and largest, uniform keys, `P` of 1, 3 and 6, with the mean count-min figure | reported | 2.6 and 16 (15.1), 22.0 and 53 (45.5), 43.8 and 84 (87.7) | `make test` (`hh:line_rate_uniform`) |
| Overestimate mean and largest, Zipf keys, `P` of 1, 3 and 6, with the mean count-min figure | reported | 0.6 and 6 (14.8), 2.6 and 10 (44.7), 4.0 and 24 (84.2) | `make test` (`hh:line_rate_zipf`) |
| Report and clear with 128 candidates, output ready, one bank saturated by ingest | at most 4,096 cycles | 2,332 | `make test` (`hh:report_duration`) |
| Report of an empty pane with a clear slot | under 64 cycles | 5 | `make test` (`hh:report_duration`) |
| Longest report under a hot-key storm and under spread keys on one bank | at most 4,096 cycles | 1,748 and 2,088 | `make test` (`hh:storm`) |
| Spread of records served, storm | at most 4 | 4 | `make test` (`hh:storm`) |
| Longest head wait, storm, without and with held cycles | at most 8 and 11 cycles | 6 and 9 | `make test` (`hh:storm`) |
| Line and branch coverage of the RTL | at least 90% | 100.0% and 99.9% | `make coverage` |
| Cover points of the test plan hit | 16 | 16 | `make coverage` |
| Mutants | 30 killed, or proved equivalent, or at most 2 waived | 27 killed, 1 proved equivalent, 2 waived (reset values that no output shows) | `make mutants` |
| Layout at reduced size: setup slack, slow and fast corner | at least 0 | +0.284 ns, +1.345 ns | `make pnr-hh` |
| Layout at reduced size: hold slack, slow and fast corner | at least 0 | +0.059 ns, +0.005 ns | `make pnr-hh` |
| Layout at reduced size: unrouted nets, DRC violations | 0, 0 | 0 of 116,437, 0 | `make pnr-hh` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr-hh` |
| Synthesized netlist, top-level data test from X, control outputs known from reset | pass | pass | `make pnr-hh` |

`make pnr-hh` lays out a reduced size (`layout/gtw_hh_layout_top.sv`) that
keeps every datapath width, four rows, eight slots, both ports and four
lanes, and shrinks only counts and depths: two banks of 32 cells per row, 8
candidates per bank, four sources, a watermark FIFO of 4 and a largest `K`
of 32. Its sketch rows are still built from macros. The engine synthesizes
to 88,161 cells and 32 macros.

The overestimate is the reported estimate less the true count over the
window, from `dv/scripts/hh_groupby.py`. The count-min figure beside it is
`e x N_bank / 512`, where `N_bank` is the weighted count of the key's bank
over the window.

### Formal proofs

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Proof and cover tasks of both blocks | all pass | 35 of 35 (22 of Gigha-TWA, 13 of the engine), 506 s on 8 cores | `make formal` |

## Changes in release 1.1

- The heavy-hitter engine is new, with its specification, tests, proofs,
  coverage, mutant table, synthesis and reduced-size layout.
- The crossbar has a per-bank hold input, which the engine uses to give a
  bank cycle to a report. Gigha-TWA ties it low.
- The watermark tracker lost a watermark popped in the cycle before a
  restart (an enable that starts a new run): it was neither stored nor
  counted. It now keeps that watermark through the restart and judges it
  against the cleared table. The engine's conservation proof found this.
  `unit:wm_tracker` restarts in the cycle after a pop on each lane.
- The interface specification states that the order of the result records
  within a window is free, what STATUS and the output show of the start and
  end of a flush, how many staged entries the correction ring takes per cycle
  and when it drops one, that the record counters count a record as it
  enters the two-record output stage, that a skip does not hold back the
  next close, and how a watermark inside the block at a restart is taken.
  The top-level model checks STATUS reads and drops against these rules, and
  two new tests run with the output stalled: `top:flush_status` and
  `top:late_drop`, which drops 563 of 1,600 late events, exactly those beyond
  the 1,037 that the block holds, and hits `c_late_drop_ring_loaded` at the
  top level.
- The crossbar proofs are inductive in one step. `bank_xbar:lanes4` needs
  about 50 s of processor time instead of about two minutes.
- The RAM wrapper reads a single macro row directly instead of through an
  unreset row register, which changes only builds with one macro row, such
  as the reduced-size layout. The reduced-size netlist changed with it, and
  its layout at the earlier placement density of 0.60 no longer routed. It
  now places the cells at a density of 0.50 and routes (see
  `doc/known_issues.rst`).
- With the tracker correction, `make synth` gives the same 39,300 flops and
  600 macros, and moves the slack by the estimate from +330.1 ps to
  +346.3 ps and the worst netlist endpoint from +48.6 ps to +14.8 ps. Both
  still meet their targets.
