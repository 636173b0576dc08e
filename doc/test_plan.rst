Test plan
=========

Every test runs in ``make test`` on a fixed seed, from a random two-state
initial state, with the RTL assertions on. Unit tests check one unit against a
reference written in their own testbench. Top-level tests drive the block at
its ports through bus models and check every output record against the
transaction-level model and, for data tests, against an independent NumPy
group-by of the event file (``dv/scripts/groupby.py``). The model also
checks every STATUS read against the flush rules: at most one table is
draining or flushing, IDLE is set only with both tables open, and once a
table that was seen flushing reads open again, the window-end record of its
window is at most two records from the port. At the end of a run without
spills it fails a late or early event dropped while the ring always kept
four entries free. The top-level tests were written from the interface
specification without reference to the RTL.

The record version tests also write every accepted record to the event file
as it arrived. The group-by then applies the record checks itself (TKEEP,
version 1 or 2, type, and the reserved bytes of the record's version), sums
only the events that pass, and compares its own reject counts with the
counters, so a fault shared by the model and the block still shows.

Use cases
---------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Requirement
     - Tests
     - Measured figure
   * - Exact counts at line rate, uniform keys
     - ``top:line_rate_uniform``
     - 200,000 events in six windows, back-pressure cycles (target 0), peak
       queue occupancy
   * - Exact counts at line rate, Zipf keys
     - ``top:line_rate_zipf``
     - back-pressure cycles (target at most 1%)
   * - Datagram-shaped traffic
     - ``top:line_rate_datagram``
     - back-pressure cycles, reported beside the Bernoulli runs
   * - Hot campaign storm
     - ``top:storm``, ``unit:bank_xbar``
     - served-record spread (target 4), head wait (target 8 cycles)
   * - Watermarks and late data
     - ``top:watermarks``, ``top:watermark_skew``, ``top:wm_rounds``,
       ``top:wm_timeout``, ``top:idle_stall``, ``top:skip_gap``,
       ``top:skip_race``, ``top:restart_origin``
     - close latency (bound 224 cycles), back-pressure during a round of 64
   * - Table pressure
     - ``top:table_pressure``, ``top:table_overflow``, ``top:spill_flush``
     - spilled keys at 12,288 keys per window (target below 1 in 10,000)
   * - Exact counts with records of versions 1 and 2 mixed at line rate
     - ``top:version_mix``
     - 24,000 events in four windows with half of all records in version 2
       and random campaign and user fields, back-pressure cycles (target 0)

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Tests
   * - Event exactly at a window boundary and exactly at the watermark
     - ``top:window_boundary``
   * - Four lanes on one bucket back to back, and one key at every spacing
     - ``top:same_bucket``, ``unit:counter_bank``
   * - Force-close while the previous flush runs, with current records held
       behind it
     - ``top:force_close_flush``
   * - Cost, impression and click saturation
     - ``top:cost_saturation``, ``unit:counter_bank`` (impressions and clicks
       are preloaded in the RAM model, because 2^32 events cannot be sent)
   * - Flush under long output back-pressure
     - ``top:output_backpressure``, ``unit:flush_scanner``
   * - Flush duration at 500 to 16,384 keys and with buckets holding 2, 0, 0
       entries in turn, against the specification's limit
     - ``top:flush_duration``, ``unit:flush_scanner``
   * - Flush with the output stalled: the table state and the result counter
       while the flush waits, and the window-end record within two records
       of the table reading open, for a window with keys and an empty one
     - ``top:flush_status``
   * - Late events at four per cycle with the output stalled: none dropped
       while the ring has room, then exactly those beyond the ring, the
       staging buffers and the way to the output
     - ``top:late_drop``, ``unit:side_ring``
   * - Correction ring and output merger with the output held for 2,000
       cycles and then let out one beat at a time, with and without new
       entries: ``o_busy`` high in exactly the cycles in which an entry
       accepted by the unit has not yet been taken at its output, checked
       against the testbench's own count
     - ``unit:side_ring``, ``unit:out_merger``
   * - Sixteen keys filling one bucket pair, two more spilling, and a burst
       of all eighteen from four lanes with one cost saturating, while the
       other table flushes
     - ``top:bucket_fill``, ``unit:counter_bank`` (merge order, a write and a
       read of one bucket word in one cycle, a clear beside updates of the
       other parity)
   * - Events of zero cost, and keys whose only events cost nothing
     - ``top:zero_cost``
   * - Reset alone, in traffic, mid-flush and with the output stalled, then an
       access on every port in the first cycle after reset
     - ``top:reset_traffic``, ``top:reset_modes``
   * - Enable, disable, resume, drain and configuration writes at the wrong
       time
     - ``top:modes``, ``top:registers``, ``unit:regs``
   * - Every enable refusal
     - ``top:enable_refusals``, ``unit:regs``
   * - Version 2 records with a nonzero byte 22 or 23, version 1 records
       with a nonzero byte in 20 to 31 (each byte) or with the version 2
       fields, versions 0, 3 and 255, and records with two faults counted
       under the first check that fails, around valid events of both
       versions, with rejected watermarks that must not close a window
     - ``top:version_reject``
   * - Enable with TVALID held on both ports, from reset and after drains
       that move the origin below the old current window or into it with
       shorter windows: TREADY low up to the enable response, no fall within
       8 cycles of its rise, and every event counted once in the new run's
       windows
     - ``top:enable_stream``
   * - Drain written while records of an empty current window are still in
       the ports and lanes, with the disable in the cycle of their beat or up
       to two cycles later and the drain write started 0 to 15 cycles after
       it, also with a next-window beat waiting in its lanes for a flush:
       every event counted in its window, the window-end record out when
       DRAIN_DONE reads set, and the block idle with the counters conserved
     - ``top:drain_in_flight``, ``unit:window_ctrl`` (no drain close or
       DRAIN_DONE while ``i_pipeline_busy`` is high, and a drain behind 1 to
       20 busy cycles that must close and flush the window whose records land
       as busy falls)
   * - Drain written 0 to 1,200 cycles into the flush of window 0 while the
       force-close of window 1 waits behind it and four window 3 events
       wait in their lanes: the results and window-end records of windows 0
       and 1, an empty window-end record for window 2, window 3's four
       results and window-end record, then DRAIN_DONE with CUR_WINDOW 4,
       STATUS 0x0D, one force-close and the counters against the model
     - ``top:drain_pending_close``, ``unit:window_ctrl`` (a drain behind a
       pending force-close whose records land in the next window but one)
   * - Data in the next window only, with the output held through the
       disable, the drain and 4,000 cycles of STATUS reads: DRAIN_DONE and
       IDLE low, CUR_WINDOW 2 and nothing out while held, then window 0's
       empty window-end record first and STATUS 0x0D once released
     - ``top:drain_output_held``
   * - Window control with ``i_output_busy`` high in random stretches of 1
       to 600 cycles and held over drains, flushes and idle periods:
       ``o_drain_done`` rises only after a cycle with ``i_output_busy``,
       ``i_pipeline_busy`` and both live bits low, ``o_idle`` only after a
       cycle with ``i_output_busy`` low, and a drain behind a held output
       closes every window that holds data, closes no other and ends within
       two cycles of the output's fall
     - ``unit:window_ctrl`` (each check must meet its case with the output
       held and with random stretches)
   * - STATUS read back to back from six read phases around the end of the
       table clear after reset: 0xF0 before INIT_DONE and 0x05 from the
       first read with it, never INIT_DONE with a clearing table or with
       IDLE low
     - ``top:status_after_clear``, ``unit:window_ctrl``
   * - ORIGIN 2^48 - 9,007 and LATENESS 300: a watermark that skips to
       window 4, events of windows 4 and 5, a disable and a drain that leave
       boundaries past 2^48, then a run from idle at a low origin: no
       assertion, every record exact, CUR_WINDOW 6 with its start
     - ``top:drain_top_of_range``, ``unit:window_ctrl`` (boundaries held at
       all ones and classification exact around them)
   * - Forty late events with the output held, then a disable, a drain and
       4,000 cycles of STATUS reads: IDLE and DRAIN_DONE low while the
       corrections wait, then DRAIN_DONE with IDLE, CUR_WINDOW 0 and every
       late event corrected once the output is released
     - ``top:drain_corrections_held``
   * - Sixty rounds from idle, each with a random window length, lateness,
       origin and one to four sources, random events of the late, current,
       next and future windows, closing, partial, regressed and skipping
       watermarks and output back-pressure, then a disable and a drain when
       quiet, with beats in flight, during a flush, behind a pending
       force-close, with beats held in lanes, during a skip or with
       corrections waiting: every event once in its window, conservation
       at the first idle read, no record out after DRAIN_DONE,
       STATUS 0x0D, CUR_WINDOW by the drain rule, and a run after the last
       drain
     - ``top:drain_random``
   * - No events and watermarks from all four sources that close window 0,
       then a disable 0 to 200 cycles after their beats and a drain:
       CUR_WINDOW 1 when DRAIN_DONE reads set and unchanged 2,000 cycles
       later, no record out after DRAIN_DONE, STATUS 0x0D
     - ``top:drain_watermark_in_flight``
   * - Forty keys of window 0 closed by the watermark with the output held,
       3,000 cycles of held output, then one record let out every 300
       cycles, with STATUS read in every cycle the register port takes a
       read: IDLE low in every read formed while a result or the window-end
       record is still to leave, set within 100 cycles of the last record
       and in every read after it, table 0 flushing while held
     - ``top:idle_output_held``
   * - No events and watermarks of all four sources in two beats of one
       cycle that close the empty window 0, with STATUS read in every cycle
       the register port takes a read, once with the block left enabled
       and once each with a disable 0, 2, 8, 20, 40 and 70 cycles after the
       beats and a drain: IDLE set before the beats, IDLE and DRAIN_DONE low
       in every read issued after the beats until the window-end record has
       left, IDLE set after it, DRAIN_DONE only with IDLE, no record out
       after the first read with DRAIN_DONE, STATUS 0x0D and CUR_WINDOW 1
     - ``top:idle_watermark_in_flight``
   * - Twenty-four results of window 0 held behind the output with forty
       late corrections of window 0 in the correction ring, a disable and a
       drain, 3,000 cycles of held output, then one record let out every 40
       cycles with STATUS read in every cycle the register port takes a
       read: the first read with DRAIN_DONE or IDLE after the last record,
       nothing out after it, EVENTS_CORRECTED + DROPPED_LATE = EVENTS_LATE
       at that read with the output stopped, no event dropped, STATUS 0x0D
       and CUR_WINDOW 1
     - ``top:drain_corrections_merger``
   * - One watermark raising the minimum, judged at each of the 64 scan
       positions for sources 0, 21 and 63, and one held in the pick register
       through a restart: the tracker's busy high from the offer and falling
       in the cycle after the effective watermark takes the new value, at
       most ``2 * NUM_SOURCES + 4`` cycles after the pop
     - ``unit:wm_tracker`` (in all its tests, busy also high while a
       watermark is offered or in the pick register, and, in every cycle with
       busy low after ``2 * NUM_SOURCES + 1`` cycles in which no source left
       the enabled active set, the effective watermark at least the minimum
       of the testbench's own source table)
   * - Register map, reset values, strobes and SLVERR cases
     - ``top:registers``, ``unit:regs``, and the header check of
       ``make test``

Cover points
------------

The events below are cover properties on the ports of the units and of the
block (``dv/top/gtw_cover.sv``). They are bound into every top-level test
through the property list, and ``make coverage`` also binds them into the
unit tests. ``make coverage`` adds up the hits of each cover point over all
tests and fails if one of them is never hit. The last column names the tests
that hit it most.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Event
     - Tests that hit it
   * - ``c_force_during_flush``
     - A force-close request for the current window while the other table
       drains or flushes
     - ``top:force_close_flush``, ``unit:window_ctrl``
   * - ``c_skip_commit``
     - A skip-ahead committed
     - ``top:skip_gap``, ``top:skip_race``, ``unit:window_ctrl``
   * - ``c_skip_abandon``
     - A skip-ahead abandoned after its freeze, with ingest open
     - ``top:skip_race``, ``unit:window_ctrl``
   * - ``c_drain_done``
     - A drain request completed
     - ``top:modes``, ``top:reset_modes``, ``unit:window_ctrl``
   * - ``c_wm_regression``
     - A watermark lower than its source's stored one
     - ``top:wm_rounds``, ``unit:wm_tracker``
   * - ``c_idle_timeout``
     - A source made inactive by its idle timeout
     - ``top:wm_timeout``, ``top:idle_stall``, ``unit:wm_tracker``
   * - ``c_queue_full_stall``
     - A lane's last stage held because its queue is full
     - ``top:storm``, ``top:same_bucket``, ``unit:lane_classifier``
   * - ``c_early_event``
     - An early event sent to the side ring
     - ``top:output_backpressure``, ``unit:lane_classifier``
   * - ``c_queue_combine``
     - An enqueue added into the tail entry of a queue
     - ``top:line_rate_zipf``, ``unit:lane_queues``
   * - ``c_merge_three_lanes``
     - A crossbar update that merges three lanes
     - ``top:line_rate_zipf``, ``unit:bank_xbar``
   * - ``c_merge_four_lanes``
     - A crossbar update that merges four lanes
     - ``top:storm``, ``top:cost_saturation``, ``unit:bank_xbar``
   * - ``c_bucket_back_to_back``
     - Two updates to the same bucket of one parity in consecutive cycles
     - ``top:same_bucket``, ``unit:counter_bank``
   * - ``c_bank_spill``
     - An update spilled from a bank with both buckets full
     - ``top:table_overflow``, ``top:spill_flush``, ``unit:counter_bank``
   * - ``c_spill_correction``
     - A spill correction record on the output
     - ``top:table_overflow``, ``top:spill_flush``
   * - ``c_late_drop_ring_loaded``
     - A late event dropped while the ring is more than half full
     - ``top:late_drop``, ``unit:side_ring``
   * - ``c_output_stall_in_flush``
     - Output TVALID held without TREADY during a flush
     - ``top:output_backpressure``, ``top:flush_status``, ``unit:out_merger``
   * - ``c_cost_saturated``
     - A result record with the saturated cost flag
     - ``top:cost_saturation``

Proofs
------

``make formal`` runs SymbiYosys on harnesses of immediate assertions at small
sizes. The same properties are bound into every top-level test as concurrent
assertions (``formal/gtw_props.f``). The induction depth is the number of
steps of the base case and of the induction step.

.. list-table::
   :header-rows: 1
   :widths: 34 28 18 20

   * - Property
     - Harness and size
     - Task
     - Method
   * - No queue head waits more than 8 cycles, and two backlogged lanes are
       served within 4 records of each other over any interval
     - crossbar at 2 lanes and at 4 lanes, 2 banks
     - ``bank_xbar:lanes2``, ``bank_xbar:lanes4``
     - k-induction, depth 1
   * - The effective watermark never decreases except at a restart
     - watermark tracker, 2 lanes, 2 sources
     - ``wm_tracker:prove``
     - k-induction, depth 6
   * - While the tracker's busy is low, the effective watermark is at least
       the smallest stored watermark of the enabled active sources, once no
       source has left that set and the enables have held for
       ``2 * NUM_SOURCES + 1`` cycles
     - watermark tracker, 2 lanes, 2 sources
     - ``wm_tracker:prove``
     - k-induction, depth 6
   * - No close without its cause or while the other table is not open, a
       table is flushed only after two quiet cycles of its parity, and
       ``o_drain_done`` rises and ``o_idle`` is set only after a cycle with
       ``i_output_busy`` low
     - window control, window length 1 to 7
     - ``window_ctrl:prove``
     - k-induction, depth 4
   * - Bank contents equal an abstract map through forwarding, no key in two
       ways, spill exactly when both buckets are full
     - counter bank, 2 buckets of 2 ways, 5 keys
     - ``counter_bank:prove``
     - k-induction, depth 1
   * - No parity tag in flight and no bank access while the flush owns a
       table
     - whole block at the formal size
     - ``ownership:prove``
     - k-induction, depth 1
   * - Events are conserved at every boundary: port, lanes, lane exit,
       queues, crossbar and banks
     - whole block at the formal size
     - ``conservation:prove``
     - k-induction, depth 1
   * - Events offered to the side ring equal events corrected, dropped and
       held
     - side ring, 2 lanes, 2 banks, ring of 2 x 2
     - ``side_ring:stages``, ``side_ring:ring``, ``side_ring:output``,
       ``side_ring:step``, ``side_ring:ghost``, ``side_ring:prove``
     - k-induction, depth 1
   * - The side ring's busy is high exactly while an entry offered and not
       dropped at a full staging buffer has not been taken at the output
     - side ring, 2 lanes, 2 banks, ring of 2 x 2
     - ``side_ring:busy``
     - k-induction, depth 1
   * - Events accepted equal counted, late, early, spilled and in flight, as
       one sum
     - whole block at the formal size
     - ``conservation:total``
     - k-induction, depth 1

Each harness also has a cover task (``bank_xbar:cover_lanes2`` and
``bank_xbar:cover_lanes4`` for the crossbar, ``cover`` for the others) that
must reach every cover statement of the harness, at depths from 8 to 30.

The crossbar proofs hold in one induction step because the harness bounds,
for every lane, its head age plus the grants that it must still let pass:
at most one per record of difference to each lane whose service count is
below its own, and one to each lane at its own count that wins the tie.
Every grant to another lane lowers this sum, so age and sum together stay at
most 2 for two lanes and 6 for four, and the wait bound follows. As in the
conservation proofs below, a fault shows as a failed induction step.
``bank_xbar:lanes4`` needs about 50 s of processor time. Run four tasks at a
time by ``make formal`` on eight cores, it took 41 s beside the other three
crossbar tasks, and 193 s in a run of every Gigha-TWA task while other jobs
kept the load average near 45, well inside its 600 s limit. ``bank_xbar:lanes2``
takes a few seconds.

Both conservation sums are proved in steps, because one induction over
many ten-bit sums did not finish in ten minutes. For the side ring, ghost
counters follow the events held by each part of the unit: the lane stages,
the spill stages, the ring, the read in flight and the output buffer. The
``stages``, ``ring`` and ``output`` tasks prove that each part holds what
entered it less what left it, with the fill and pointer invariants of that
part, each assuming that the other parts' invariants held in the cycle
before, which is sound by induction on time. The ``step`` task proves that in
any one cycle the part counts together change by the events offered less
those corrected and dropped, ``ghost`` proves from it that the part counts
add up to the unit's count, and ``prove`` assumes all of these in the same
cycle and proves that events offered equal events corrected, dropped and
held. For the end-to-end sum, ``conservation:prove`` proves the six boundary
equations, the balance of each lane queue and the equations that tie the
block's queue counts to those of the single queues, and
``conservation:total`` assumes them in the same cycle and proves the sum
over the whole block. No step assumes a later one. With a base case of
depth 1, a fault shows as a failed induction step rather than a trace from
reset.

The side ring's ``busy`` task counts entries rather than events. Its ghost
count takes the entries offered, less those that find their staging buffer
full and those taken at the output. Assuming the lemmas of the three groups
in the same cycle, it proves that the staging fills, the ring occupancy, the
read in flight and the output buffer together hold this count, and that busy
is high exactly when the count is not zero. The same check runs in every
top-level test as ``a_ring_busy``.

The tracker harness keeps its own copy of the pick register and the source
table, filled from the watermarks popped, and checks it against the
tracker's. The wait in the busy property covers the newest pass in the
effective watermark, which can have read a source before it left the set.
With a wait one cycle shorter the property fails from reset.

``make ci`` runs ``make formal``, every task, four at a time.

``make mutants`` runs thirty deliberate one-line faults against their tests.
The line of M04, a compare of the drain's last window in window control,
left the design with the drain rule that judges the open windows at every
step, so M04 left the table and M31, a new draw in control logic, took its
place.

Heavy-hitter engine proofs
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 28 18 20

   * - Property
     - Harness and size
     - Task
     - Method
   * - A report probes every entry of its copy exactly once and no other
       entry, and writes its report end before the done pulse
     - reporter, 2 banks of 4 candidates, ``K`` up to 4
     - ``hh_reporter:prove``
     - k-induction, depth 1
   * - With the output always ready and each bank taking a waiting probe
       within four cycles, a report with ``N`` entries in its copy pulses
       done within ``4N + 23`` cycles of the hand-over (55 at most), and a
       skip within 3
     - reporter, 2 banks of 4 candidates, ``K`` up to 4
     - ``hh_reporter:bound``
     - k-induction, depth 1
   * - An output record keeps TVALID and TDATA until TREADY, results come in
       rank order at or above ``T``, and the report end follows exactly
       ``min(K, above T)`` results and counts them
     - reporter, 2 banks of 4 candidates, ``K`` up to 4
     - ``hh_reporter:prove``
     - k-induction, depth 1
   * - Events and records are conserved at every boundary: port, lanes, lane
       exit, queues, crossbar, sketch banks and watermark FIFOs
     - engine at the formal size
     - ``hh_conservation:prove``
     - k-induction, depth 1
   * - Every watermark that the tracker takes is counted as stored or
       regressed
     - engine at the formal size
     - ``hh_conservation:marks``
     - k-induction, depth 1
   * - Events accepted equal counted, late, early and in flight, and records
       accepted equal events in, rejected, watermarks and in flight, each as
       one sum
     - engine at the formal size
     - ``hh_conservation:sums``, ``hh_conservation:total``
     - k-induction, depth 1
   * - The cells equal an abstract map through the merge at every spacing
       and across slots, and every write value, sum, minimum over rows and
       probe result is the map's
     - sketch bank, 2 rows of 4 cells, 4 candidates, 2 lanes, ``P`` from 1
       to 6
     - ``hh_sketch_bank:prove``
     - k-induction, depth 1
   * - An update writes only the own slot of the pane registered for its
       parity, and a weight of zero writes nothing
     - sketch bank, 2 rows of 4 cells, 4 candidates, 2 lanes, ``P`` from 1
       to 6
     - ``hh_sketch_bank:prove``
     - k-induction, depth 1
   * - No key is in the candidate table twice, an insert takes the lowest
       free entry only for an absent key whose admission estimate reaches
       ``T``, a refusal comes exactly when the table is full and the key
       absent, and an eviction exactly when the keep estimate is below the
       report threshold
     - sketch bank, 2 rows of 4 cells, 4 candidates, 2 lanes, ``P`` from 1
       to 6
     - ``hh_sketch_bank:prove``
     - k-induction, depth 1
   * - Holds are at least four cycles apart, and a probe or clear step that
       waits is taken within four cycles
     - sketch bank, 2 rows of 4 cells, 4 candidates, 2 lanes, ``P`` from 1
       to 6
     - ``hh_sketch_bank:prove``
     - k-induction, depth 1
   * - A clear step never writes the own slot or an admission slot of an
       update inside the bank
     - sketch bank with the engine's clears
     - ``hh_sketch_bank:clears``
     - k-induction, depth 1
   * - The merge at spacings of one to three cycles, a clear merged into an
       update, every table action, a saturated slot and probe, waits of three
       cycles and a finished clear are reached
     - sketch bank with any clears and with the engine's clears
     - ``hh_sketch_bank:cover``, ``hh_sketch_bank:cover_clears``
     - cover, depth 20

The reporter harness stands in for the banks with the timing of the sketch
bank at 4 cells per row, and returns probe results with any key and
estimate. A probe result returns seven cycles after its go. The harness
assumes that a request that has waited three cycles is served in the fourth,
because the bank holds its grant after two, and that a bank reports a slot
clear done only while the clear runs and within 19 cycles of its start (four
cycles per cell and three for the pipeline). It also assumes that a report
is handed over only to an idle reporter that has finished its first clear,
as window control does and as the reporter asserts in every top-level test.
The bound tasks assume TREADY always high. The bound follows from these
figures. The last probe goes by cycle ``4N + 1``, the clear starts by
``4N + 3`` and ends by ``4N + 22``, and done follows in the next cycle, while
the records end by ``4N + 16``. ``hh_reporter:cover`` reaches a full copy, a
report cut to ``K`` results, a held result and a skip, and
``hh_reporter:cover_bound`` reaches done at exactly the bound with a full
copy.

The engine's formal size has 1 port, 2 lanes, 2 banks, queue depth 2, 2 rows
of 4 cells, 8 slots, 4 candidates per bank, ``K`` up to 4 and 2 watermark
sources (``formal/gtw_hh_formal_top.sv``). The conservation harness starts
the engine in reset and leaves every input free after that, register writes
and later resets included, so every setting of the registers (``P`` from 1
to 6 among them) is covered. As for Gigha-TWA, the conservation sums are
proved in steps. ``hh_conservation:prove`` and ``hh_conservation:marks``
prove their lemmas, ``hh_conservation:sums`` assumes them in the same cycle
and proves the balances summed over all queues and FIFOs, and
``hh_conservation:total`` assumes all of these and proves both sums over the
whole engine. ``hh_conservation:cover`` reaches counted, dropped and
rejected events and a judged watermark. A watermark in the tracker at a
restart can no longer be reached, because an enable from idle follows a
disable and IDLE waits for the tracker, so the engine's top-level tests
assert instead that no restart meets a watermark in the tracker's pick
register (``a_restart_without_pick``).

An enable that starts a new run restarts the watermark tracker one cycle
later, so a watermark popped in the cycle of the enable is in the tracker's
pick register during the restart. The tracker keeps it through the restart
and judges it against the cleared table, so the watermark balance that
``hh_conservation:marks`` proves holds through a restart, and
``unit:wm_tracker`` restarts in the cycle after a pop on each lane.

``hh_conservation:cover`` is the longest task at about 190 s of processor
time, and each induction of the engine takes at most 90 s. Both harnesses bind
the same properties into the engine's top-level tests
(``formal/gtw_hh_props.f``), with the report bound taken at the full size
(``4N + 4 x CELLS + 7``) and checked for every report during which TREADY
stays high.

The sketch bank harness compares the bank with an abstract map of every slot
of every cell. The counters keep their 32 bits and saturate at 2^32-1,
because the bank has no parameter that narrows them. At 4 cells per row the
map holds the whole sketch, so the keys of updates are left free, and every
key is symbolic rather than one of a few chosen keys. A shadow pipeline takes
the values of each operation from the map as it passes stage 1. The harness
checks the write value, the sums of every stage, the minimum over rows and
the probe result against these values, and the RAM contents against the map
except for the slot that stage 2 is writing. The map keeps a candidate table
of its own, which decides every insert, refusal and eviction, and the valid
bits and keys of the bank must match it.

The harness assumes what the other units of the engine guarantee. The bank
starts in reset, ``P`` is 1 to 6 while updates arrive, and the pane of a
parity and ``P`` change only while no update of that parity is inside the
bank. The crossbar grants nothing in a held cycle. A probe names a valid
entry with no probe of it in flight, keeps its request until it goes and
never overlaps a clear, and only one clear runs at a time. In
``hh_sketch_bank:prove`` a clear may take any slots at any time, so the merge
must also forward its zeros. ``hh_sketch_bank:clears`` allows only the clears
of the engine. A clear of every slot runs while no update is inside the
bank, and the clear of a report of pane ``c`` takes slot ``(c-P+1) mod 8``
while pane ``c+1`` is open on the other parity, with no update of the parity
of ``c`` and no change of pane or ``P`` until its last step has written. The
concurrent twins in the engine's tests check the same properties against the
RAM contents and the table of the bank itself.

Heavy-hitter engine tests
-------------------------

The engine's top-level tests drive ``gtw_hh_top`` through the bus models of
Gigha-TWA and check every record against a transaction-level model written
from the Heavy-hitter engine interface specification. Data tests also check
the reports against an independent NumPy computation over the event file
(``dv/scripts/hh_groupby.py``). They run as ``hh:<test>`` on fixed seeds,
with the properties of ``formal/gtw_hh_props.f`` bound as assertions. The
unit tests check one unit of the engine against a reference in their own
testbench.

In ``hh:version_mix`` and ``hh:version_reject`` the NumPy check also judges
every accepted record itself against the record checks, as for Gigha-TWA,
and takes its events from the records that pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``hh:smoke``
     - Two panes of heavy and light keys with ``P`` of 2, one reject of each
       reason and a late event, then a drain: results, report ends and
       counters
   * - ``hh:registers``
     - Identification and reset values, unmapped and read-only addresses,
       byte strobes, the limits of THRESHOLD and TOP_K, every enable
       refusal, a 48-bit origin, and configuration writes refused while
       enabled or not idle
   * - ``hh:reset_traffic``
     - Reset in traffic and while a report waits for the output, an access
       and an offered beat in the first cycle after it, then a clean run
   * - ``hh:window_rules``
     - Events at pane boundaries and at the watermark, with one late, one
       early and one event two panes ahead that force-closes
   * - ``hh:watermarks``
     - Skewed sources, a source that stalls, idles out and rejoins low, and
       ignored watermarks
   * - ``hh:force_close_report``
     - A force-close that arrives while the report before it waits for the
       output
   * - ``hh:skip``
     - Skip-ahead over empty panes, a skip that waits for an old slot to
       clear, marks removed by a skip, and a skip over 5,000 panes
   * - ``hh:drain``
     - Drains with data in one or both open panes, a drain requested while a
       close waits, an enable during a drain, and a drain with no data
   * - ``hh:short_panes``
     - Panes shorter than a report, so that closes wait for reports and
       events two panes ahead wait in their lanes
   * - ``hh:threshold_change``
     - ``T`` lowered in a pane, during a report and a few cycles either side
       of a hand-over, raised in between, and lowered on the idle engine
   * - ``hh:topk_change``
     - ``K`` written during a report taking effect at the next hand-over,
       values outside 1 to 32 refused, and ties at the ``K``-th place broken
       by ad ID
   * - ``hh:full_table``
     - More keys of one bank above ``T`` than its candidate table holds, the
       marks of the refusals, and the table filling again after evictions
   * - ``hh:saturation``
     - Slot counters preloaded near 2^32-1, saturated estimates and their
       flag
   * - ``hh:output_backpressure``
     - Random TREADY and long stalls of the report stream under a Zipf
       stream with faults
   * - ``hh:p_sweep``
     - ``P`` of 1, 3 and 6 over many panes, with each weight select
   * - ``hh:line_rate_uniform``
     - 200,000 events of 1,024 uniform keys at line rate for ``P`` of 1, 3
       and 6: no back-pressure, the fairness bounds, queue peaks and exact
       reports
   * - ``hh:line_rate_zipf``
     - The same with 12,288 Zipf keys, with back-pressure of at most 1%
   * - ``hh:storm``
     - All four lanes on one key, then Zipf keys all in one bank, with a
       report every pane
   * - ``hh:report_duration``
     - A report of 128 candidates under heavy ingest with one saturated bank
       against the limit of 4,096 cycles, then a report of an empty pane
   * - ``hh:review_own_pane_admission``
     - Events that reach their bank after their pane has closed are admitted
       against their own pane
   * - ``hh:review_skip_slots``
     - A skip maps its new pane to its own slot, and no slot keeps data from
       before the skip
   * - ``hh:review_refusal_marks``
     - A refusal of pane ``q`` marks the reports of panes ``q`` to ``q+P``
       and no later one
   * - ``hh:review_evict_readmit``
     - A key evicted by its probe and admitted again before the probes end
       is listed once and kept
   * - ``hh:review_threshold_lowered``
     - A lower ``T`` marks the reports from the oldest pane not handed over
       up to ``c+P``
   * - ``hh:review_drain_enable``
     - An enable between drain rounds ends the drain after the report in
       progress
   * - ``hh:version_mix``
     - 40,000 events of 2,048 Zipf keys at line rate with ``P`` of 2, half
       of all records in version 2 with random campaign and user fields,
       checked for exact reports and back-pressure of at most 1%
   * - ``hh:version_reject``
     - Version 2 records with a nonzero byte 22 or 23, version 1 records
       with a nonzero byte in 20 to 31, versions 0, 3 and 255, and records
       with two faults, counted per reason around heavy and light keys of
       both versions over two panes, with rejected watermarks that must not
       close a pane
   * - ``hh:drain_pending_close``
     - Events of panes 0 to 2, pane 0 closed by a watermark, and an event of
       pane 4 on every lane, which force-closes pane 2 behind the report of
       pane 1, with a disable and drain at 18 delays within that report
       (output ready, just before its end and with the output held), at
       ``P`` of 1 and 2: every report exact, ``P+2`` reports from pane 2 on
       (the force-close and ``P+1`` of the drain),
       DRAIN_DONE with IDLE, CUR_PANE, one force-close and the other
       counters
   * - ``hh:status_after_clear``
     - STATUS read back to back over five resets, one per read phase, around
       the end of the sketch clear: 0xF0 before INIT_DONE and 0x05 from the
       first read with it
   * - ``hh:drain_top_of_range``
     - ORIGIN 2^48 - 9,007, pane length 1,000, LATENESS 300 and ``P`` of 2:
       a watermark that skips to pane 4, events of panes 4 and 5 and a drain
       through pane 6, then a run from idle at a normal origin and an enable
       refused for overflow: no assertion, exact reports, the skip record,
       CUR_PANE and REFUSE 4
   * - ``hh:drain_random``
     - 120 rounds from idle, each with a random pane length, lateness,
       ``P``, ``T``, ``K`` and one to four sources, random events of the
       late, current, next and future panes, closing watermarks and idle
       gaps with random port and output back-pressure, then a disable and a
       drain when quiet, in a report with or without the output held, behind
       a pending force-close, with beats held, with no data, during a skip or
       just after a closing watermark: every report exact, CUR_PANE within
       the range the drain rule allows and unchanged after DRAIN_DONE, no
       record after it, STATUS 0x0D, and an exact short run after each
       drain
   * - ``hh:drain_watermark_in_flight``
     - No events, ``P`` of 1 and watermarks from all four sources that
       close pane 0, then a disable 0 to 200 cycles after their beats and a
       drain: CUR_PANE 1 and pane 0's empty report finished when DRAIN_DONE
       reads set, CUR_PANE unchanged 2,000 cycles later, no other report and
       no record after DRAIN_DONE, STATUS 0x0D
   * - ``hh:idle_watermark_in_flight``
     - No events, ``P`` of 1 and watermarks from all four sources that
       close pane 0, once with the engine left enabled and then with a
       disable 0 to 100 cycles after their beats and a drain, with STATUS
       read back to back throughout: 0x07 before the first beat, IDLE and
       DRAIN_DONE low from that beat until pane 0's empty report-end has
       left the port, then 0x07 (enabled) or 0x0D (drained) within 100
       cycles and from then on, no record after the first read with
       DRAIN_DONE, CUR_PANE 1 and no other report
   * - ``hh:drain_output_held``
     - Six keys above ``T`` in pane 0 with ``P`` of 2, the output held
       through the disable, the drain and 3,000 cycles, then one ready
       cycle every 300 cycles, with STATUS read back to back throughout:
       IDLE and DRAIN_DONE low until the last of the 14 records of the
       drain's two reports has left, then STATUS 0x0D within 4,096 cycles
       and from then on, no record after the first read with DRAIN_DONE,
       both reports exact and CUR_PANE 2
   * - ``hh:random_soak``
     - Two runs of random configuration (``P``, pane length, ``T``, ``K``,
       weights, origin, sources) over many panes, each mixing Zipf and
       uniform keys on both ports, late, early and rejected records, skewed,
       stalled and regressed watermarks, force-closes during a report,
       skip-aheads, a disable and resume, a drain ended by an enable, ``T``
       lowered and raised, ``K`` changed, refused writes and output
       back-pressure in random bursts, with every record, counter and status
       read checked
   * - ``unit:hh_sketch_bank``
     - The bank at three sizes against a reference sketch and table:
       thresholds, fill and refusal, eviction and re-admission order,
       saturation, a clear beside probes, update spacings and the hold rule
   * - ``unit:hh_reporter``
     - The reporter against a reference: probe issue, ranking, records, slot
       clears, has-data flags, incomplete marks, skips and restarts
   * - ``unit:hh_regs``
     - The register block against a model: map, reset values, strobes,
       configuration guards, enable refusals, drain passes, THRESHOLD and
       TOP_K, counters and peaks, and reset in traffic

Heavy-hitter engine cover points
--------------------------------

The events below are cover properties on the engine's units and its top
level (``dv/hh_top/gtw_hh_cover.sv``). ``make coverage`` binds them into the
engine's top-level build and its unit tests, adds up the hits of each over
the engine's tests and fails if one of them is never hit. The simulator runs
of ``make test`` do not bind them. A hold counts as on a saturated bank when
updates took the bank in both cycles that the probe or clear waited. The last
column names the tests that hit each event most.

The coverage run leaves out ``hh:line_rate_uniform`` and
``hh:line_rate_zipf``. In the coverage build the two take about as long as
all of the engine's other tests together, each about twice as long as the
longest of those. Without them the line and branch figures of every engine
file stay above the target and every cover point below is still hit. Both tests still run whole in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Event
     - Tests that hit it
   * - ``c_hh_refusal``
     - An update refused because the candidate table of its bank is full
     - ``hh:full_table``, ``hh:review_refusal_marks``,
       ``unit:hh_sketch_bank``
   * - ``c_hh_evict_readmit``
     - A key evicted by a probe and admitted again to its bank before the
       same report has finished
     - ``hh:p_sweep``, ``hh:threshold_change``, ``hh:topk_change``
   * - ``c_hh_hold_probe``
     - A hold of a saturated bank for a waiting probe
     - ``unit:hh_sketch_bank``, ``hh:p_sweep``, ``hh:short_panes``
   * - ``c_hh_hold_clear``
     - A hold of a saturated bank for a waiting slot clear
     - ``hh:p_sweep``, ``unit:hh_sketch_bank``,
       ``hh:output_backpressure``
   * - ``c_hh_full_copy``
     - A hand-over whose copy holds every candidate entry, 128 at full size
     - ``hh:report_duration``, ``unit:hh_reporter``
   * - ``c_hh_skip_end``
     - A report-end record with the skip flag on the output
     - ``hh:skip``, ``hh:short_panes``, ``hh:review_skip_slots``,
       ``unit:hh_reporter``
   * - ``c_hh_drain_three_reports``
     - The third hand-over of one drain
     - ``hh:p_sweep``, ``hh:drain``, ``hh:skip``,
       ``hh:review_drain_enable``
   * - ``c_hh_lowered_marks_waiting``
     - A lower ``T`` that lands while a closed pane waits for its hand-over,
       in a cycle without a hand-over
     - ``hh:review_threshold_lowered``
   * - ``c_hh_slot_saturated``
     - An update whose weight takes a slot counter past 2^32-1
     - ``hh:saturation``, ``unit:hh_sketch_bank``
   * - ``c_hh_output_stall``
     - Output TVALID held without TREADY during a report
     - ``hh:output_backpressure``, ``hh:drain``, ``unit:hh_reporter``
   * - ``c_hh_threshold_at_handover``
     - A new ``T`` that lands in the cycle of a report's hand-over
     - ``hh:threshold_change``
   * - ``c_hh_force_in_report``
     - A force-close request while a report runs
     - ``hh:short_panes``, ``hh:force_close_report``, ``hh:window_rules``
   * - ``c_hh_cell_spacing_1``
     - An update that reads a cell written by the update one cycle before
       it, forwarded from the RAM write stage
     - ``unit:hh_sketch_bank``, ``hh:storm``, ``hh:p_sweep``
   * - ``c_hh_cell_spacing_2``
     - The same at two cycles, forwarded from the write log
     - ``unit:hh_sketch_bank``, ``hh:storm``, ``hh:p_sweep``
   * - ``c_hh_cell_spacing_3``
     - The same at three cycles, read from the RAM after its write
     - ``unit:hh_sketch_bank``, ``hh:storm``, ``hh:p_sweep``
   * - ``c_hh_cell_spacing_4``
     - The same at four cycles
     - ``unit:hh_sketch_bank``, ``hh:storm``, ``hh:p_sweep``

Distinct-user counter tests
---------------------------

The counter's top-level tests drive ``gtw_du_top`` at full size through the
bus models of the engine's testbench and check every output record against a
transaction-level model written from the Distinct-user counter interface
specification. The model has its own user hash, its own estimator and its
own linear-counting table, and checks its hash, ``A`` and the table against
the examples and constants of the specification before every test. ``A`` is
computed as an exact fraction with 128-bit integers and rounded half up. The
tests run as ``du:<test>`` on fixed seeds (``dv/du_top/tests.txt``).

Because the registers are maxima, the model knows every register exactly at
a hand-over except for the events that may be counted or dropped as late. An
event is uncertain when it was accepted within the close latency (232 cycles)
before the close of its window, not counting the cycles in which its port
was held not ready. An event accepted before a drain write is sure when no
watermark or future event allowed its window to close before the drain,
because a drain judges the windows only once no record is left inside and,
without source aging, nothing else moves the watermark once ingest has
stopped. For each window and campaign the model keeps lower
registers, from the sure events only, and upper registers, which also take
the uncertain ones. It checks the following on every flush:

* every exported register lies between its lower and upper value;
* ``V`` of a result lies between ``V`` of the upper and of the lower
  registers, and ``Z`` likewise;
* the estimate and the flags follow from the record's own ``V`` and ``Z``,
  bit for bit, including the linear-counting switch and saturation;
* with ``EXPORT`` set, ``V`` and ``Z`` of a result equal those of the
  registers exported for its campaign just before, and a campaign without a
  result exports only zeros;
* a campaign whose lower and upper registers are equal gives exactly the
  model's result;
* the records come in the order of the specification, with export records in
  beat order, each result eight campaigns after its export records, results
  absent only where the upper registers are all zero, and the window-end
  record last;
* the window-end record names its window and start time, counts the results
  written, and counts events between the sure and the possible count, and a
  skip covers only windows without a sure event.

Hand-overs, flush done pulses and closes are taken from the observation
points. With the output ready since the hand-over, a flush with data must
end within 8,320 cycles and one without data within 31. When the counter is
idle after a drain, every counter of the record checks must equal the
model's, the output counters must equal the records seen, ``EVENTS_LATE``
and ``EVENTS_EARLY`` must lie within the model's bounds, the conservation
equations of the specification must hold, ``EVENTS_COUNTED`` must equal the
sum of the window-end events, and the back-pressure counters must equal the
cycles that the bus monitor saw. The bench also checks TKEEP, TLAST and the
stability of TDATA on the output, TVALID and TREADY during reset, and the
fairness bounds at the lane queues (a spread of at most 4 records served and
a head wait of at most 8 cycles).

Every STATUS read during a run is kept with the cycles of its address and
data handshakes and judged when the run ends, against the closes, hand-overs
and window-end records seen by then. The value may come from any cycle
from two cycles before the address handshake to one cycle after the data.
The model checks these fields:

* INIT_DONE is set, REFUSE is zero after the accepted enable, and the bits
  above DATA are zero;
* ENABLED follows the CTRL writes;
* each parity reads draining from the close of its window to the hand-over,
  flushing from the hand-over until the window-end record has left the
  port, and open otherwise, never clearing;
* FLUSHING is set from the hand-over of a flush or skip until its
  window-end record has left the port;
* DATA is set from the hand-over to the release of a window with a sure
  event, and can be set only from the first event that may count in a
  window to its release;
* IDLE is clear while a parity is not open, a window surely holds data or a
  record was accepted in the three cycles before, and set once every record
  has settled with nothing under way and no close allowed but not taken;
* DRAIN_DONE is clear from the enable until a drain, stays clear until
  every window that the drain closed has been released, is set at most
  100 cycles after the last flush under way at the drain has ended and
  every record has settled, and stays set until the next enable or drain;
* a read with DRAIN_DONE also shows IDLE and both parities open, with DATA
  and FLUSHING clear.

The tests ``du:watermarks`` and ``du:review_*`` also read STATUS throughout,
in the background or back to back.

CTRL.CLEAR_COUNT in a run restarts the model's expected counters. The model
takes the clear as exact, so a test clears only with no record on its way.
``EVENTS_COUNTED`` must then equal the window-end events less those counted
before the clear, and the counters line of the event file holds the values
read just before the clear added to those at the end, so that the group-by
sees the counts of the whole run.

Each data test writes ``du_<test>.events`` into the output folder and then
runs ``python3 dv/scripts/du_groupby.py`` on it, which decides the fate of
every record itself and recomputes the registers and the true distinct
counts with NumPy. The test fails if that check fails. The file has one item
per line, with the cycle of the observation point in decimal:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Meaning
   * - ``run ORIGIN WINDOW_LEN LATENESS TYPE_SEL EXPORT``
     - An enable from idle starts a run
   * - ``input CYCLE PORT KEEP HEX``
     - An accepted record half that is not absent, with its 32 TKEEP bits
       in 8 hex digits and the record in 64 hex digits
   * - ``close CYCLE WINDOW``
     - The current window moved past ``WINDOW``
   * - ``handover CYCLE WINDOW SCAN``
     - A flush (``SCAN`` 1) or skip (``SCAN`` 0) was handed over
   * - ``done CYCLE``
     - A flush or skip finished
   * - ``held CYCLE``
     - The first cycle with output TREADY low since the last hand-over
   * - ``record CYCLE HEX``
     - An output record that left the port
   * - ``counters C0 ... C24``
     - The counters read on the idle counter
   * - ``end`` or ``abort``
     - The run was checked, or was cut by a reset

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``du:basic``
     - Identification and size registers, then six campaigns of 1 to 3,000
       users in one window, with export off and on, each result exact
   * - ``du:registers``
     - Every register during the clear after reset, every word address
       after it and the whole map after an enable, each read against a
       model of the register section. Writes to every read-only and
       unmapped address get SLVERR and change nothing. Every configuration
       register takes all sixteen strobe patterns, and EXPORT written
       without byte 0 keeps its value. The enable is refused for each
       reason in turn while every later reason is also present, with
       ``origin + 4 * length`` one past and then at the 48-bit limit.
       Configuration writes and a drain with enable are refused while
       enabled and while disabled with data. The high words of EFF_WM and
       CUR_START read after their values cross a 2^32 boundary return the
       latched word, and CLEAR_PEAK clears QUEUE_PEAK after a burst to one
       bank whose peaks match the queues
   * - ``du:line_rate_uniform``
     - 200,000 events at line rate over nine windows with uniform campaigns
       and users, export off and on in two runs: no back-pressure, the
       fairness bounds, queue peaks against QUEUE_PEAK, every flush within
       its bound under load, and the relative error of the estimates
   * - ``du:line_rate_zipf``
     - The same with Zipf campaigns and uniform users (no back-pressure,
       export off), then Zipf campaigns and Zipf users over 65,536 users
       (back-pressure of at most 1%, export on)
   * - ``du:line_rate_few_campaigns``
     - 200,000 events at line rate over 16 uniform campaigns and six
       windows of 18,000 ms, uniform users and export off, so that each
       result counts about 2,000 users: no back-pressure, every result
       exact, at least three quarters of them in the raw HyperLogLog
       range, and the mean and RMS relative error of those estimates
   * - ``du:storm``
     - One user on all four lanes in random campaigns for 10,000 cycles,
       then 4,096 users of one bank for 10,000 cycles: fairness at every
       cycle, records served per lane and bank against the events accepted,
       and exact results
   * - ``du:user_patterns``
     - Sequential and strided users (strides 1 to 2^56), random users, and
       users one bit apart, in 19 campaigns, exact
   * - ``du:linear_counting``
     - Campaigns of 560 to 760 users, campaigns of 1 to 4 users, 96
       campaigns whose registers are set one by one through users made with
       the inverse hash so that ``E`` falls on both sides of 640, and
       uniform registers of 23 to 57 for estimates near and above 2^32
       (saturation)
   * - ``du:watermarks``
     - A straggler of an empty window sent 20 cycles before to 12 cycles
       after the skip's change of window, cycle by cycle at a fixed phase of
       the watermark scan, counted in its own window or dropped and never
       counted later; then 16 skewed sources with one that stalls and idles
       out, a force-close during a flush and a drain of two windows, with
       STATUS polled throughout. During the flush of window ``w``, events of
       ``w+1`` and then of ``w+2`` go to port 0, where those of ``w+2`` wait
       for the release, and an event of ``w+3`` goes to port 1. The flush
       must still run 248 cycles after that event is accepted, and
       CUR_WINDOW must then still read ``w+1``. Window ``w+1`` must close
       within two cycles of the flush done pulse, FORCE_CLOSES must read 1,
       and each of windows ``w+1`` to ``w+3`` must count every event sent
       for it
   * - ``du:mixed_checks``
     - An enable refused for ``TYPE_SEL`` zero, then ``TYPE_SEL`` 1, 2 and 3
       with every reject reason, version 1 events, campaigns of 1,024 and
       above and filtered types mixed into counted traffic, every counter
       exact
   * - ``du:export_backpressure``
     - Two windows with export records under random TREADY, long stalls and
       a hold of 20,000 cycles during a flush: nothing lost, order exact
   * - ``du:flush_duration``
     - 70,000 events at line rate with the output always ready, export off
       and on: each flush within 8,320 cycles of its hand-over, and an empty
       window's flush within 31
   * - ``du:reset_traffic``
     - Reset in traffic and while a flush waits for the output, a read and
       a refused configuration write in the first cycle after reset, the
       counters and registers at their reset values, and an exact run after
       the register clear
   * - ``du:review_skip_during_flush``
     - Window 10 with data closes, and 100 cycles into its walk a watermark
       passes windows 11 to 15. No hand-over may come during the walk,
       window 11 must close only once the flush has finished, and while the
       walk runs CUR_WINDOW reads 11 with parity 0 flushing. The window-end
       records must be those of 10 and 11 and then cover 12 to 15 each
       once, by a skip or by closes without data (the rules allow either,
       and the test reports which it saw). The first round then counts
       events of windows 16 and 17 in their own windows, and the second
       sends events of window 11 and of window 12 (which wait for parity 0)
       during the walk, each counted in its own window
   * - ``du:review_drain_in_flight``
     - Two events of the empty current window in one beat, ENABLE cleared
       in the same cycle up to 11 cycles later and DRAIN written 4 to 15
       cycles after the beat, while they are still in the user hash or
       further on. The drain must close window 0 with both events, DRAIN_DONE
       must not read set before that window-end record has left, and the
       counter must end idle with STATUS reading INIT_DONE, IDLE and
       DRAIN_DONE only
   * - ``du:review_drain_next_only``
     - A skip to window 7, data in window 8 only, then disable and drain,
       with export off and on: window 7 closes with a window-end record
       alone (no result or export record), then window 8 with its results,
       and the counter ends idle
   * - ``du:drain_pending_close``
     - Window 0 closed by a watermark and, 100 cycles into its walk, four
       events of window 3 that force-close window 1 behind the walk and wait
       in their lanes, with ENABLE cleared and DRAIN written 20, 4,000 and
       8,000 cycles later: the window-end records of windows 0 to 3 in
       order (window 2's alone), every result exact, one force-close, and
       the counter idle with CUR_WINDOW 4 and STATUS reading INIT_DONE, IDLE
       and DRAIN_DONE only
   * - ``du:status_after_clear``
     - STATUS read back to back over six resets, each one cycle later in
       phase, so that the reads fall in every cycle within 16 of the end of
       the register clear: 0xF0 before INIT_DONE and 0x05 from then on,
       INIT_DONE never before 8,192 cycles and never falling
   * - ``du:drain_top_of_range``
     - ORIGIN 2^48 - 9,007, WINDOW_LEN 1,000, LATENESS 300: a watermark that
       skips to window 4, events of windows 4 and 5, a disable and a drain,
       then a run from idle at ORIGIN 0: no assertion, the skip record of
       windows 0 to 3, exact windows 4 and 5, CUR_WINDOW 6 with its start
   * - ``du:drain_random``
     - 100 rounds from idle, each with a random window length, lateness,
       campaigns, export bit and one to four sources, random events of the
       late, current, next and future windows, closing watermarks and idle
       gaps with random port and output back-pressure, then a disable and a
       drain at the moments of ``hh:drain_random``: every result exact,
       CUR_WINDOW within the range the drain rule allows and unchanged
       after DRAIN_DONE, no record after it, STATUS read every 4 cycles
       against the model, and an exact short run after each drain
   * - ``du:drain_watermark_in_flight``
     - No events and watermarks from all four sources that close window 0,
       then a disable 0 to 200 cycles after their beats and a drain:
       CUR_WINDOW 1 and STATUS 0x0D when DRAIN_DONE reads set, CUR_WINDOW
       unchanged 2,000 cycles later and no record after DRAIN_DONE
   * - ``du:idle_watermark_in_flight``
     - No events and watermarks from all four sources that close window 0,
       once with the counter left enabled and then with a disable 0 to 100
       cycles after their beats and a drain, with STATUS read back to back
       throughout and judged by the model as well: 0x07 before the first
       beat, IDLE and DRAIN_DONE low from that beat until window 0's empty
       window-end record has left the port, then 0x07 (enabled) or 0x0D
       (drained) within 100 cycles and from then on, no record after the
       first read with DRAIN_DONE, and CUR_WINDOW 1
   * - ``du:drain_output_held``
     - Events of campaigns 1, 2, 3, 5 and 8 in window 0, the output held
       through the disable, the drain and 3,000 cycles, then one ready
       cycle every 300 cycles, with STATUS read back to back throughout and
       judged by the model as well: IDLE and DRAIN_DONE low until the
       window-end record has left after the five results, then STATUS 0x0D
       within 100 cycles and from then on, no record after the first read
       with DRAIN_DONE, every result exact and CUR_WINDOW 1
   * - ``du:review_release_stall``
     - The output takes the five results of window 0 and then holds TREADY
       low for 3,000 cycles with the window-end record waiting. Parity 0
       must read flushing, no event of window 2 may be counted, port 0
       must be held and the flush must not end. Once the record leaves,
       parity 0 must read open and the waiting events count in window 2.
       The test reports the last read that showed the parity flushing and
       the first that showed it open
   * - ``du:review_clear_count``
     - CTRL.CLEAR_COUNT with ENABLE after 1,200 settled events of window 0:
       every counter reads zero at once, the window-end record of window 0
       counts every event of the window, and the counters count only what
       came after the clear

Distinct-user counter proofs
----------------------------

Every proof runs in ``make formal`` at the formal size of the counter's
specification (one port, two lanes, two banks, two campaigns of 16
registers, four words per bank and parity). Each property is also written as
concurrent SVA and bound into the counter's top-level tests
(``formal/gtw_du_props.f`` and ``formal/gtw_du_walk_props.f``).

.. list-table::
   :header-rows: 1
   :widths: 34 28 18 20

   * - Property
     - Harness and size
     - Task
     - Method
   * - Every register of both parities equals an abstract map through the
       forwarding at every spacing. A walk read returns the map's word, an
       update writes its word with the register raised to the larger of its
       old value and the rank, and a walk clear writes zero.
     - register bank at the formal size, any bank index
     - ``du_register_bank:prove``
     - k-induction, depth 1
   * - The update path and the walk never use the RAM of one parity in the
       same cycle, no update inside the bank is of a parity that the flush
       owns, and the busy flags show every update inside. A parity is
       released with every word clear, and its data flag and event count
       follow the updates that reached the bank and clear only at the
       release.
     - register bank at the formal size under window control's hand-over
       rule and the estimator's walk
     - ``du_ownership:prove``
     - k-induction, depth 1
   * - No update reaches a bank or is written by one for a parity that the
       flush owns, a flush starts only after three quiet cycles of its
       parity, the walk reads and clears only the owned parity, and a
       release finds every word of the parity clear in every bank
     - counter at the formal size
     - ``du_ownership:top``
     - k-induction, depth 1
   * - Between a hand-over with data and its done pulse, the walk reads
       every word of the flushed parity exactly once, clears each word once
       and only after its read, and never reads or clears the other parity.
       A flush without data or a skip reads and clears nothing.
     - estimator at the formal size, banks answering every read in the
       next cycle with any registers
     - ``du_walk:prove``
     - k-induction, depth 1
   * - The quotient equals ``floor(A / Z)`` and the saturation flag is set
       exactly when it reaches ``2^Q``, for every nonzero ``Z``, with ``V``
       and ``Z`` returned as loaded
     - divider with 16-bit ``A`` of ``0x1B05`` (8-bit quotient, 12-bit
       ``Z``) and ``0xFFFF`` (16-bit ``Z``), and 20-bit ``A`` of ``0x16FC1``
       (16-bit quotient)
     - ``du_divider:exact``, ``du_divider:ones``, ``du_divider:long``
     - k-induction, depth 1
   * - The saturation flag of the full-size divider is set exactly when
       ``Z x 2^32 <= A``
     - divider at full size
     - ``du_divider:full``
     - k-induction, depth 1
   * - Events and records are conserved at every boundary: port, user
       hash, lanes, lane exit, queues, crossbar, register banks and
       watermark FIFOs
     - counter at the formal size
     - ``du_conservation:prove``, ``du_conservation:marks``
     - k-induction, depth 1
   * - Records accepted equal rejected records, watermarks, records not
       counted and events in, plus those in flight. Events in equal
       counted, late and early events plus those in flight.
     - counter at the formal size
     - ``du_conservation:sums``, ``du_conservation:total``
     - k-induction, depth 1
   * - The window-end record of a flush carries the events counted into its
       window, and that of a skip carries no events and no results. Nothing
       is counted into a parity between its window-end record and its
       release. A skip is handed over with no event of either parity in a
       queue, the crossbar or a bank stage (DU1).
     - counter at the formal size
     - ``du_conservation:windows``
     - k-induction, depth 1

The register bank harness keeps a map of every register of both parities.
An update is applied to the map when the crossbar hands it over, so it sees
every earlier update however closely it follows, and a shadow of the three
bank stages carries the map's word before and after each update. The
harness checks the write port against the word after, each walk read
against the map's word, and every RAM word against the map, where a word
with an update still in flight must equal the word before the oldest of
them. The update key is free within the update contract, so one induction
step covers every register and every spacing. Window control enters only
through its rules: both parities are owned until the clear after reset
ends, at most one parity is handed over at a time and only while the bank
shows it idle, and no update of an owned parity arrives. The ownership
harness restricts the walk to that of the estimator, and the bank's data
flags and event counts must equal the harness's own in every cycle. It also
proves that a parity without data holds zeros, which allows the estimator
to skip the walk. ``du_ownership:top`` starts the counter in reset with
every input free, and uses the lemmas of Gigha-TWA's ownership proof for
window control and the queues, with lemmas of its own for the estimator and
the walk position.

``du_register_bank:cover`` reaches two updates of one register one, two and
three cycles apart, and walk reads and clears beside updates.
``du_ownership:cover`` reaches releases after a walk and without one, and
``du_ownership:cover_top`` a hand-over and a walk clear beside an update. A
release at the top level was not reached within five minutes, so releases
are covered on the bank. The planted faults of these harnesses (forwarding
from stage 3 off, the log forward comparing only the address, the busy flag
missing stage 3, a clear dropped beside a read, the data flag cleared by
the other parity's release, the estimator deciding the walk from one bank,
and window control taking a parity while an update arrives) each made their
proof fail.

The walk harness tracks a read and a clear flag for every word from the
hand-over, tied to the walk position and the pending clear so that one
induction step suffices. The divider harness states the restoring-division
invariant after ``s`` steps: the quotient bits so far times ``Z``, plus the
remainder, equal the top ``s`` bits of ``A`` brought down onto ``A >> Q``,
with the remainder below ``Z``. The reduced widths keep the multiplication
small for the solver. At full size only the saturation step is proved, and
the simulation twin checks the full-size quotient in every top-level test.

The conservation sums are proved in steps, as for the engine.
``du_conservation:prove`` and ``du_conservation:marks`` prove the boundary
and part lemmas, ``du_conservation:sums`` assumes them in the same cycle and
sums the queues and FIFOs, and ``du_conservation:total`` proves both totals
over the whole counter. ``du_conservation:windows`` assumes these lemmas and
proves the window-end rules with its own lemmas: a per-parity count of
events reaching the banks, reset at the release, and ownership of the
flushed parity.

The cover tasks reach a full flush with export (``du_walk:cover``), a
saturated and an unsaturated division (``du_divider:cover``), and counted,
dropped, excluded and rejected events with a judged watermark
(``du_conservation:cover``). A skip cancelled by a straggler was not reached
by a cover task within three minutes at the formal size, so no formal task
covers it. ``du:watermarks`` sweeps stragglers around a skip in simulation.
Two faults were planted per harness on copies of the RTL (walk parity
inverted, clear address a word ahead, a saturation compare off by one, the
numerator bit one position off, the queue busy flag dropped from the skip
check, filtered records dropped by the user hash), and each made its proof
fail.

Distinct-user counter cover points
----------------------------------

The events below are cover properties on the counter's units and its top
level (``dv/du_top/gtw_du_cover.sv``). ``make coverage`` binds them into the
counter's top-level build and its unit tests, adds up the hits of each over
the counter's tests and fails if one of them is never hit. The simulator
runs of ``make test`` do not bind them. The last column names the tests that
hit each event most.

The line and branch figures of the counter count only its own units
(``rtl/gtw_du_*.sv``), because the units it shares with Gigha-TWA are
measured there. Each line of ``dv/du_coverage_exclusions.txt`` removes one
source line that no test can reach and gives the reason.

The coverage run leaves out ``du:flush_duration`` and
``du:line_rate_uniform``, two of its longest runs. Neither hits a line,
branch or event that the other tests miss, and both still run whole in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Event
     - Tests that hit it
   * - ``c_du_no_user``
     - An impression or click of version 1 leaving the user hash with the
       no-user exclusion
     - ``unit:du_user_hash``, ``du:mixed_checks``
   * - ``c_du_campaign_range``
     - An event leaving the user hash with the campaign range exclusion
     - ``unit:du_user_hash``, ``du:mixed_checks``
   * - ``c_du_filtered``
     - An event leaving the user hash with the type filter exclusion
     - ``du:mixed_checks``, ``unit:du_user_hash``
   * - ``c_du_word_spacing_1``
     - An update of the RAM word written by the update one cycle before it
       in the same bank, taken from the write stage into the maximum
     - ``unit:du_register_bank``, ``du:user_patterns``,
       ``du:linear_counting``
   * - ``c_du_word_spacing_2``
     - The same at two cycles, taken from the write stage in place of the
       RAM data
     - ``unit:du_register_bank``, ``du:user_patterns``,
       ``du:linear_counting``
   * - ``c_du_word_spacing_3``
     - The same at three cycles, taken from the write log
     - ``unit:du_register_bank``, ``du:user_patterns``,
       ``du:linear_counting``
   * - ``c_du_word_spacing_4``
     - The same at four cycles, read from the RAM after its write
     - ``unit:du_register_bank``, ``du:user_patterns``,
       ``du:linear_counting``
   * - ``c_du_walk_beside_update``
     - A walk read of the flushed parity and an update of the other parity
       in the same bank and cycle
     - ``du:line_rate_zipf``, ``unit:du_register_bank``,
       ``du:review_skip_during_flush``
   * - ``c_du_access_in_clear``
     - A register read or write answered while the banks clear their RAMs
       after reset
     - ``du:reset_traffic`` and every other top-level test
   * - ``c_du_refuse_type_sel``
     - An enable refused because ``TYPE_SEL`` is zero
     - ``unit:du_regs``, ``du:mixed_checks``
   * - ``c_du_skip_cancel``
     - A skip-ahead cancelled at its check because an event reached a lane
       queue or a bank during the search
     - ``du:watermarks``
   * - ``c_du_close_pending``
     - A close of the current window due while the other parity drains or
       flushes
     - ``du:watermarks``, ``du:review_skip_during_flush``
   * - ``c_du_force_in_flush``
     - A force request for the current window at window control while the
       other parity is flushing
     - ``du:watermarks``
   * - ``c_du_next_waits``
     - An event of window ``w+2`` held at the end of its lane because the
       parity of window ``w`` is not yet released
     - ``du:watermarks``, ``du:review_skip_during_flush``,
       ``du:review_release_stall``
   * - ``c_du_empty_flush``
     - A flush hand-over of a parity without data
     - ``unit:du_estimator``, ``du:watermarks``,
       ``du:review_skip_during_flush``
   * - ``c_du_skip_record``
     - A window-end record with the skip flag on the output
     - ``du:watermarks``, ``unit:du_estimator``,
       ``du:review_skip_during_flush``
   * - ``c_du_export_stall``
     - Output TVALID held without TREADY on an export record that is
       neither the first nor the last of its campaign
     - ``du:export_backpressure``, ``unit:du_estimator``,
       ``du:reset_traffic``
   * - ``c_du_result_lag_wait``
     - A divided result held at the head because the export records of the
       campaign ``L - 1`` later have not all left
     - ``du:watermarks``, ``du:export_backpressure``,
       ``du:line_rate_zipf``
   * - ``c_du_slots_full``
     - Every result slot in use, nine at full size
     - ``du:export_backpressure``, ``unit:du_estimator``, ``du:watermarks``
   * - ``c_du_linear_counting``
     - A result record with the linear counting flag on the output
     - ``du:line_rate_zipf``, ``du:export_backpressure``,
       ``unit:du_estimator``
   * - ``c_du_saturated``
     - A result record with the saturated flag on the output
     - ``unit:du_estimator``, ``du:linear_counting``
   * - ``c_du_no_zero_register``
     - A result record with ``V = 0`` and an estimate above ``5m/2``
     - ``unit:du_estimator``, ``du:line_rate_zipf``,
       ``du:linear_counting``

Distinct-user counter mutants
-----------------------------

``make mutants`` also runs the thirty deliberate faults of the counter's
table (``dv/mutants/du_mutants.tsv``). They were drawn at random from its
user hash, register bank, estimator, divider and registers, half of them in
control logic. Each fault is applied to a copy of the RTL and run against
the unit test of its unit. Twenty-seven are caught by their unit tests. The
other three change the reset value of a stage tag in the estimator's summing
pipeline. No port can show this, because every valid flag of the pipeline is
low until the tags are rewritten, and a Yosys equivalence proof shows each
one equal to the RTL at the estimator's ports (``dv/mutants/equiv/``). One
drawn fault was on a parameter check and did not build, so it left the table
and a new draw replaced it. No fault is waived.
