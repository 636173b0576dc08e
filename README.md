# Gigha-TWA

Gigha-TWA is a tumbling-window counter reduction engine for an ad-click
analytics NIC. It takes event records from two 512-bit AXI4-Stream ports (two
records per beat, four lanes), counts impressions, clicks and cost per ad ID
in each window, and writes the results and any corrections to one 256-bit
AXI4-Stream output. Windows close on a watermark rule. Software sees the block
through AXI4-Lite registers. The design is SystemVerilog for one 333 MHz clock
on ASAP7.

This is release 1.2.2. It holds three blocks: Gigha-TWA, the heavy-hitter
engine and the distinct-user counter (see [Distinct-user
counter](#distinct-user-counter)). Each companion block reuses Gigha-TWA's
ingest, queue, crossbar, watermark and window units and works without the
others. The changes since release 1.2 are listed under [Changes since release
1.2](#changes-since-release-12). The time-decayed duplicate-click filter, an
in-line companion block that passes both ingest streams on with duplicate
clicks removed or marked, is not built in this release and is listed among
the known issues.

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

Every output beat of Gigha-TWA is one 32-byte record whose first byte gives
its kind: result (1), window end (2), late correction (3), early correction
(4) or spill correction (5). The interface specification in
`doc/interface.rst` gives the field layouts, the window and watermark rules
and the register map.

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

## Distinct-user counter

The distinct-user counter (`gtw_du_top`) estimates how many different users
produced the impressions and clicks of each campaign in each tumbling
window. It takes version 2 records on the same two ports, keeps one
HyperLogLog sketch of 256 six-bit registers per campaign and window, and
when a window closes writes one result record per campaign that saw an
event, with the estimate and the sketch's `V` and `Z`. With the export bit
set it also writes the registers of every campaign, so that you can merge
sketches across windows or devices. It has its own 256-bit output and
AXI4-Lite registers.

```
 port 0 ──► user hash ─► lane 0 ─┐                          ┌─► register bank 0 ─┐
 (512 b)    (x4)       ► lane 1 ─┤  lane queues (4 x 4,     ├─► register bank 1 ─┤  walk, clears,
 port 1 ──►            ► lane 2 ─┤  8 deep) + crossbar      ├─► register bank 2 ─┼─► estimator ─► 256 b out
 (512 b)               ► lane 3 ─┘                          └─► register bank 3 ─┘   (9 dividers)
     │ watermarks, force-close                                                    ▲
     ▼                                                                            │ hand-over, release
 watermark tracker + window control ──────────────────────────────────────────────┘
                    AXI4-Lite registers and counters
```

- A user hash per lane: a nonlinear mixer of 64-bit adds, shifts and xors
  with no multiplier, in five pipeline stages of one add each. The register
  index is the top 8 bits of the hash and the rank the leading zeros of the
  rest, plus one.
- 1,024 campaigns, 256 registers each, in four banks chosen by the register
  index, so skewed campaigns spread evenly over the banks. Each bank has one
  RAM of 8,192 48-bit words per window parity, with a maximum
  read-modify-write per cycle and forwarding at every spacing.
- Windows, watermarks, force-close, skip-ahead and drain follow Gigha-TWA's
  rules. Late and early events are dropped and counted. A version 1 event,
  a campaign of 1,024 or more and a type not selected by `TYPE_SEL` are not
  counted, each under its own counter.
- The flush walks every campaign of the closed parity on its own RAM ports,
  so updates never wait for it, and clears each word behind its read.
  `V` and `Z` are exact, the raw estimate `floor(A / Z)` comes from nine
  interleaved restoring dividers without a divide operator, and the
  linear-counting table is generated by `dv/scripts/gen_du_lc_table.py`.
  A flush takes 8,232 cycles with the output ready, with or without export.
- Result (0x21), window-end (0x22) and export (0x23) records, in an order
  the specification fixes: each result follows the export records of the
  campaign seven campaigns later. 25 48-bit counters, status and queue
  peaks are on AXI4-Lite, with a C header in `include/gtw_du_regs.h`.

The counter's specification is `doc/du_interface.rst`. Its units are
described in `doc/microarchitecture.rst`, its tests, proofs and cover points
in `doc/test_plan.rst`, and its design reviews in `doc/design_review.rst`.

## Build and test

You need Verilator, slang, Yosys with its slang front end, SymbiYosys with
Yices and Bitwuzla, Python 3 with NumPy, and the simulator and synthesis
tools listed in `tools/`. The test command is:

```
make ci
```

It runs lint, elab, test and mutants in order for all three blocks,
stopping at the first failure, and then coverage and formal side by side,
each with its own log in `build/`, which it prints when both have finished.
It prints the wall time of each step and ends with one summary line. The
times are from one run on 8 cores from a clean clone with an empty home
folder, 78 minutes (4,686 s) in all. The two long steps share the cores, so
each takes longer than it would alone. The coverage step is the longest,
because the counter's randomized drain test (`du:drain_random`) takes 2,495 s
in the coverage build.

| Step | What it checks | Time |
|---|---|---|
| `make lint` | Verilator and slang on the full-size, formal-size and layout-size builds of the three blocks, and the generated constant table against its generator | 16 s |
| `make elab` | the elaborated designs for latches, loops and undriven or multiply driven nets | 1 s |
| `make test` | unit and top-level tests of the three blocks on fixed seeds, from random initial state, with the proved properties as assertions, run in parallel, and the self-test of the counter's NumPy checker. A failing test listed in `doc/known_issues.rst` is reported without failing the step | 257 s |
| `make mutants` | that every one of the thirty deliberate faults of each block's mutant table fails its test, or is proved equivalent or waived with its reason | 515 s |
| `make coverage` | at least 90% of each block's lines and branches over its unit and top-level tests in Verilator, and a hit of every cover point of the test plan, leaving out the data of a listed failing test | 3,896 s |
| `make formal` | every proof and cover task of `doc/test_plan.rst`, four at a time | 896 s |

`.ci/run` installs whatever open tool is missing, from Debian's packages with
`apt-get`, and NumPy through `pip` when `python3` is not the system Python,
and then runs `make ci`. A tool that it cannot install stops it with one line
that names the tool.

The make targets write their logs and outputs to `build/`, or to the folder
given on the command line (`make test BUILD=../gtw-build`). Given `TESTS`,
`make test` runs only the named tests
(`make test TESTS="top:line_rate_uniform unit:wm_tracker"`), and fails when
no test matches.

These targets run outside CI, as release checks. They need `FLOW_HOME` set
to the flow folder of OpenROAD-flow-scripts, whose ASAP7 platform they use.

- `make synth`, `make synth-hh` and `make synth-du` synthesize the
  full-size Gigha-TWA, engine and counter and check the area and timing
  targets. Each also runs its block's uniform line-rate test in the
  simulator for the peak queue occupancy, so it needs no earlier
  `make test`.
- `make pnr`, `make pnr-hh` and `make pnr-du` lay out the reduced size of
  each block and check routing, timing, equivalence and the gate-level test.
- `make du-accuracy` sweeps the counter's estimator with its hash over 100
  sketches at each of six sizes and checks the accuracy targets.

Tool-specific commands live in `tools/`, which also says which tool runs each
step. Known issues are listed in `doc/known_issues.rst`.

## Results

Figures from the runs of the named make targets on release 1.2.2.

### Gigha-TWA

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flops, full size | at most 45,000 | 39,241 | `make synth` |
| SRAM, bits of the macros instantiated | at most 5.1 Mbit | 4,915,200 (600 macros of 128 x 64) | `make synth` |
| Setup slack at 3.0 ns, slow corner, synthesis estimate of the layout | at least 300 ps | +347.7 ps | `make synth` |
| Worst endpoint at 3.0 ns before buffering, slow corner | at least -100 ps | +66.3 ps | `make synth` |
| Peak queue occupancy, uniform and Zipf keys | derived depth 8 | 5 and 5 | `make test` (`top:line_rate_uniform`, `top:line_rate_zipf`) |
| Back-pressure cycles, uniform keys, 200K events | 0 | 0 | `make test` (`top:line_rate_uniform`) |
| Back-pressure cycles, Zipf keys, 200K events | at most 1% of the cycles in which a port offered a beat | 0 | `make test` (`top:line_rate_zipf`) |
| Back-pressure cycles, datagrams of 46 records | reported | 33 of 103,281 (0.032%), peak occupancy 8 | `make test` (`top:line_rate_datagram`) |
| Spread of records served, storm | at most 4 | 3 | `make test` (`top:storm`) |
| Longest head wait, storm | at most 8 cycles | 5 | `make test` (`top:storm`) |
| Spilled keys at 12,288 keys per window | below 1 in 10,000 | 0 of 36,864 | `make test` (`top:table_pressure`) |
| Close latency after the completing watermark | at most 224 cycles | 106 | `make test` (`top:watermark_skew`) |
| Flush of 1,500 keys, output always ready | at most 2,112 cycles | 2,061 | `make test` (`top:flush_duration`) |
| Flush of a full table (16,384 keys) | at most 18,789 cycles | 16,394 | `make test` (`top:flush_duration`) |
| Line and branch coverage of the RTL | at least 90% | 99.6% and 99.0% | `make coverage` |
| Cover points of the test plan hit | 17 | 17 | `make coverage` |
| Mutants killed | 30 | 30 of 30 | `make mutants` |
| Layout at reduced size: setup slack, slow and fast corner | at least 0 | +0.136 ns, +1.136 ns | `make pnr` |
| Layout at reduced size: hold slack, slow and fast corner | at least 0 | +0.056 ns, +0.019 ns | `make pnr` |
| Layout at reduced size: unrouted nets, DRC violations | 0, 0 | 0 of 178,367, 0 | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist, top-level data test from X | pass | pass | `make pnr` |

The line-rate tests send watermarks from 64 sources in the same beats as the
events, one from each source per 1,024 cycles. All 64 fall due in the same
cycle, so each lane sends its 16 in its next 16 records in place of events,
a burst above one watermark per cycle that the watermark FIFOs absorb.

`make pnr` lays out a reduced size (`layout/gtw_layout_top.sv`) that keeps
every full-size width and way count: both ports and all four lanes, eight-way
buckets in packed words, full entries and counters, full window control,
queue depth 8 and a flush FIFO of 32. Only counts and depths shrink: two
banks of four buckets, four sources, a watermark FIFO of 4 and a ring of 4 x
32 entries. Four buckets of 1,152 bits are the smallest tables above the
4,096-bit limit under which arrays stay in flops, so the tables and the ring
are still built from macros. The block synthesizes to 113,448 cells and 156
macros.

The full-size block is not laid out, so `make synth` builds for 89% of the
period and judges the slack of its layout estimate against the whole 3.0 ns
(see `tools/README.rst`).

### Heavy-hitter engine

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flops, full size | at most 45,000 | 37,523 | `make synth-hh` |
| SRAM, bits of the macros instantiated | at most 5.1 Mbit | 2,097,152 (256 macros of 128 x 64) | `make synth-hh` |
| Setup slack at 3.0 ns, slow corner, synthesis estimate of the layout | at least 300 ps | +304.8 ps | `make synth-hh` |
| Worst endpoint at 3.0 ns before buffering, slow corner | at least -100 ps | +73.7 ps | `make synth-hh` |
| Peak queue occupancy, uniform and Zipf keys | derived depth 8 | 7 and 7 | `make test` (`hh:line_rate_uniform`, `hh:line_rate_zipf`) |
| Back-pressure cycles, uniform keys, 200K events at `P` of 1, 3 and 6 | 0 | 0 at each `P` | `make test` (`hh:line_rate_uniform`) |
| Back-pressure cycles, Zipf keys, 200K events at `P` of 1, 3 and 6 | at most 1% of the cycles in which a port offered a beat | 0 at each `P` | `make test` (`hh:line_rate_zipf`) |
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
| Layout at reduced size: setup slack, slow and fast corner | at least 0 | +0.245 ns, +1.148 ns | `make pnr-hh` |
| Layout at reduced size: hold slack, slow and fast corner | at least 0 | +0.060 ns, +0.011 ns | `make pnr-hh` |
| Layout at reduced size: unrouted nets, DRC violations | 0, 0 | 0 of 111,991, 0 | `make pnr-hh` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr-hh` |
| Synthesized netlist, top-level data test from X, control outputs known from reset | pass | pass | `make pnr-hh` |

The line-rate tests send watermarks from 64 sources in the same beats as the
events, one from each source per 512 cycles. All 64 fall due in the same
cycle, so each lane sends its 16 in its next 16 records in place of events,
a burst above one watermark per cycle that the watermark FIFOs absorb.

`make pnr-hh` lays out a reduced size (`layout/gtw_hh_layout_top.sv`) that
keeps every datapath width, four rows, eight slots, both ports and four
lanes, and shrinks only counts and depths: two banks of 32 cells per row, 8
candidates per bank, four sources, a watermark FIFO of 4 and a largest `K`
of 32. Its sketch rows are still built from macros. The engine synthesizes
to 86,247 cells and 32 macros.

The overestimate is the reported estimate less the true count over the
window, from `dv/scripts/hh_groupby.py`. The count-min figure beside it is
`e x N_bank / 512`, where `N_bank` is the weighted count of the key's bank
over the window.

### Distinct-user counter

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flops, full size | at most 45,000 | 25,582 | `make synth-du` |
| SRAM, bits of the macros instantiated | at most 5.1 Mbit | 4,194,304 (512 macros of 128 x 64; 3,145,728 bits of 48-bit words) | `make synth-du` |
| Setup slack at 3.0 ns, slow corner, synthesis estimate of the layout | at least 300 ps | +339.5 ps | `make synth-du` |
| Worst endpoint at 3.0 ns before buffering, slow corner | at least -100 ps | +49.2 ps | `make synth-du` |
| Peak queue occupancy, uniform keys and Zipf campaigns and users | derived depth 8 | 5 and 5 | `make test` (`du:line_rate_uniform`, `du:line_rate_zipf`) |
| Back-pressure cycles, uniform campaigns and users, 200K events, export off and on | 0 | 0 and 0 | `make test` (`du:line_rate_uniform`) |
| Back-pressure cycles, Zipf campaigns, 200K events | 0 | 0 | `make test` (`du:line_rate_zipf`) |
| Back-pressure cycles, Zipf campaigns and users, 200K events, export on | at most 1% of the cycles in which a port offered a beat | 0 | `make test` (`du:line_rate_zipf`) |
| Estimates of the RTL against the true distinct counts, mean and RMS relative error | reported | +0.46% and 4.68% (uniform, export off), +0.44% and 4.65% (uniform, export on), -0.65% and 4.21% (Zipf campaigns), -0.41% and 3.86% (Zipf users), +0.07% and 5.70% (few campaigns) | `make test` (`du:line_rate_uniform`, `du:line_rate_zipf`, `du:line_rate_few_campaigns`) |
| Every estimate equal to the model's from the record's own `V` and `Z` | all | all (36,765 of 36,765 results of the line-rate tests exact) | `make test` (`du:line_rate_uniform`, `du:line_rate_zipf`, `du:line_rate_few_campaigns`) |
| Estimator with the specified hash, RMS and mean relative error at n of 10 to 1,000,000, 100 sketches each, random and sequential user IDs | RMS at most 0.078 (1.2 x 1.04/sqrt(256)), mean within 3% | RMS 0.044 to 0.068, mean within 1.9% | `make du-accuracy` |
| Spread of records served, storm | at most 4 | 4 | `make test` (`du:storm`) |
| Longest head wait, storm | at most 8 cycles | 6 | `make test` (`du:storm`) |
| Flush with data, output always ready, full ingest load, export off and on | at most 8,320 cycles | 8,232 and 8,232 | `make test` (`du:flush_duration`) |
| Flush of a window without data | under 32 cycles | 7 | `make test` (`du:flush_duration`) |
| Line and branch coverage of the counter's own RTL | at least 90% | 100.0% and 99.8% | `make coverage` |
| Cover points of the test plan hit | 22 | 22 | `make coverage` |
| Mutants | 30 killed, or proved equivalent, or at most 2 waived | 27 killed, 3 proved equivalent (reset values of pipeline tags) | `make mutants` |
| Layout at reduced size: setup slack, slow and fast corner | at least 0 | +0.218 ns, +1.156 ns | `make pnr-du` |
| Layout at reduced size: hold slack, slow and fast corner | at least 0 | +0.055 ns, +0.020 ns | `make pnr-du` |
| Layout at reduced size: unrouted nets, DRC violations | 0, 0 | 0 of 110,167, 0 | `make pnr-du` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr-du` |
| Synthesized netlist, top-level data test from X, control outputs known from reset | pass | pass | `make pnr-du` |

The line-rate tests send watermarks from 64 sources in the same beats as the
events, one from each source per 512 cycles. All 64 fall due in the same
cycle, so each lane sends its 16 in its next 16 records in place of events,
a burst above one watermark per cycle that the watermark FIFOs absorb.

`make pnr-du` lays out a reduced size (`layout/gtw_du_layout_top.sv`) that
keeps every datapath width, 256 registers per sketch, eight registers per
word, four banks, both ports and four lanes, queue depth 8 and watermark
FIFOs of 12, and shrinks only counts: 32 campaigns and four sources. Each
bank RAM is 256 words of 48 bits, so it is still built from macros. The
counter synthesizes to 90,560 cells and 16 macros.

### Formal proofs

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Proof and cover tasks of the three blocks | all pass | 55 of 55 (23 of Gigha-TWA, 13 of the engine, 19 of the counter), 896 s on 8 cores beside the coverage step | `make formal` |

## Changes since release 1.2

- A drain judges the open windows before every close, so events that a
  pending force-close lets into a table after the drain request are closed
  and written too.
- A drain waits until the effective watermark has been formed from every
  watermark accepted before the disable, so a close that such a watermark
  causes comes before DRAIN_DONE, in all three blocks.
- In Gigha-TWA, IDLE and DRAIN_DONE stay low until the output has taken
  every result and correction. The correction ring and the output merger
  report busy for this, and the end of a drain waits for them while its
  steps do not.
- STATUS.INIT_DONE rises in the cycle in which both tables open, together
  with IDLE and the table states.
- Window boundaries, close thresholds and the sums added ahead for a close
  saturate at 2^48 - 1.
- The counter's register bank loads its stage 1 registers in every cycle.
- The specifications state the ingest TREADY cycles around an enable and a
  disable, the beats a port still takes after a lane stops, the watermark
  rate, the tick rule while disabled, same-source watermarks on several
  lanes, the saturation of the windows covered, bits outside register
  fields, the order of enable refusals, what a drain and IDLE wait for, and
  the time in which the effective watermark follows a change.
- Global routing of Gigha-TWA's reduced-size layout takes half of the M5
  routing capacity over the macros and in a margin of 1 um around them.
- `make synth`, `make synth-hh` and `make synth-du` run their block's
  uniform line-rate test themselves, so each can run on a clean checkout
  without an earlier `make test`.
