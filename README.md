# Gigha-TWA

Gigha-TWA is a tumbling-window counter reduction engine for an ad-click
analytics NIC. It takes event records from two 512-bit AXI4-Stream ports (two
records per beat, four lanes), counts impressions, clicks and cost per ad ID
in each window, and writes the results and any corrections to one 256-bit
AXI4-Stream output. Windows close on a watermark rule. Software sees the block
through AXI4-Lite registers. The design is SystemVerilog for one 333 MHz clock
on ASAP7.

This is release 1.0.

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

An input record is 32 bytes, little endian.

| Bytes | Field | Values |
|---|---|---|
| 0 | version | 1 |
| 1 | type | 1 impression, 2 click, 3 watermark |
| 2-3 | source ID | watermark source, 0 to 63 |
| 4-7 | ad ID | key |
| 8-13 | event time | ms (the watermark for type 3) |
| 14-15 | reserved | 0 |
| 16-19 | cost | micro-units |
| 20-31 | reserved | 0 |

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

## Build and test

You need Verilator, slang, Yosys with its slang front end, SymbiYosys with
Yices and Bitwuzla, Python 3 with NumPy, and the simulator and synthesis
tools listed in `tools/`. The test command is:

```
make ci
```

It runs the steps below in order, prints the wall time of each, stops at the
first failure and ends with one summary line. The times are from one run on
8 cores from a clean clone with an empty home folder, eight minutes in all.

| Step | What it checks | Time |
|---|---|---|
| `make lint` | Verilator and slang on the full-size, formal-size and layout-size builds | 6 s |
| `make test` | unit and top-level tests on fixed seeds, from random initial state, with the proved properties as assertions and the cover points bound | 70 s |
| `make elab` | the elaborated design for latches, loops and undriven or multiply driven nets | under 1 s |
| `make mutants` | that every one of the thirty deliberate faults of the mutant table fails its test | 16 s |
| `make coverage` | at least 90% of the RTL's lines and branches over the unit and top-level tests in Verilator, and a hit of every cover point of the test plan | 213 s |
| `make formal` | every proof and cover task of `doc/test_plan.rst`, four at a time | 182 s |

`.ci/run` installs whatever open tool is missing, from Debian's packages with
`apt-get`, and NumPy through `pip` when `python3` is not the system Python,
and then runs `make ci`. A tool that it cannot install stops it with one line
that names the tool. Logs go to `build/`, or to the folder given with
`BUILD=`.

These targets run outside CI, as release checks:

- `make synth` synthesizes the full-size design and checks the area and
  timing targets.
- `make pnr` lays out the reduced-size block and checks routing, timing,
  equivalence and the gate-level test.

Tool-specific commands live in `tools/`, which also says which tool runs each
step. Known issues are listed in `doc/known_issues.rst`.

## Results

Figures from the runs of the named make targets on release 1.0.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flops, full size | at most 45,000 | 39,300 | `make synth` |
| SRAM, bits of the macros instantiated | at most 5.1 Mbit | 4,915,200 (600 macros of 128 x 64) | `make synth` |
| Setup slack at 3.0 ns, slow corner, synthesis estimate of the layout | at least 300 ps | +330.1 ps | `make synth` |
| Worst endpoint at 3.0 ns before buffering, slow corner | at least -100 ps | +48.6 ps | `make synth` |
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
| Line and branch coverage of the RTL | at least 90% | 99.8% and 99.5% | `make coverage` |
| Cover points of the test plan hit | 17 | 17 | `make coverage` |
| Mutants killed | 30 | 30 of 30 | `make mutants` |
| Formal proofs and covers | all pass | 22 of 22, 182 s on 8 cores | `make formal` |
| Layout at reduced size: setup slack, slow and fast corner | at least 0 | +0.128 ns, +1.281 ns | `make pnr` |
| Layout at reduced size: hold slack, slow and fast corner | at least 0 | +0.055 ns, +0.024 ns | `make pnr` |
| Layout at reduced size: unrouted nets, DRC violations | 0, 0 | 0 of 179,963, 0 | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist, top-level data test from X | pass | pass | `make pnr` |

`make pnr` lays out a reduced size (`layout/gtw_layout_top.sv`) that keeps
every full-size width and way count: both ports and all four lanes, eight-way
buckets in packed words, full entries and counters, full window control,
queue depth 8 and a flush FIFO of 32. Only counts and depths shrink: two
banks of four buckets, four sources, a watermark FIFO of 4 and a ring of 4 x
32 entries. Four buckets of 1,152 bits are the smallest tables above the
4,096-bit limit under which arrays stay in flops, so the tables and the ring
are still built from macros. The block synthesizes to 113,407 cells and 156
macros.

The full-size block is not laid out, so `make synth` builds for 89% of the
period and judges the slack of its layout estimate against the whole 3.0 ns
(see `tools/README.rst`).
