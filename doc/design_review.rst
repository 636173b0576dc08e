Design review
=============

The plan was reviewed before design work from the requirements and the plan
alone, and again later from the same two documents. Each
row is a case that broke the plan, with its severity, the fix or the reason
for none, and the test or run that covers it. Test names are those of
``make test`` (``unit:`` and ``top:`` prefixes).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Two updates to one key a few cycles apart: the second reads the
       bucket before the first has written it, so counts are lost or the key
       takes a second way. The same bucket index in the other parity table
       forwards the wrong window's entry.
     - serious
     - Every write between an update's read and its tag stage is merged into
       its view of the bucket, matched on parity, sub-table and bucket.
     - ``unit:counter_bank`` (every spacing 1 to 8, both parities),
       ``top:same_bucket``, the bank proof of ``make formal``
   * - DR2
     - A current-window record still in a lane at a close is either written
       after the flush or waits behind a held ``w+2`` record that waits for
       the flush, and the port hangs. A level force-close request closes
       ``w+1`` early.
     - serious
     - Records are classified at the enqueue point against the live
       boundaries in every cycle they wait. Held records carry no parity.
       The drain watches queues, crossbar and bank stages. A force-close names
       its window and a stale one is ignored.
     - ``top:force_close_flush``, ``unit:lane_classifier``,
       ``unit:window_ctrl``, the window control proof of ``make formal``
   * - DR3
     - 12,288 keys in two sub-tables of 512 four-way buckets spill about
       0.4% of keys, and a linear hash on consecutive IDs spills over 1%.
     - serious
     - Two sub-tables of 256 eight-way buckets and a nonlinear multiply and
       xor-shift hash.
     - ``top:table_pressure`` (no spill in 36,864 keys)
   * - DR4
     - Every source idles out and the pass minimum keeps its all-ones start,
       so every later event is late.
     - serious
     - A pass with no active source leaves the watermark unchanged. Enable
       with no enabled source is refused.
     - ``top:wm_timeout``, ``top:enable_refusals``, ``unit:wm_tracker``
   * - DR5
     - Disable and enable reloads the boundaries and renames window 5's
       table. A length write mid-flush is accepted. A drain under traffic
       never ends.
     - serious
     - Enable loads the boundaries only from idle, configuration writes need
       disabled and idle, drain only while disabled.
     - ``top:modes``, ``top:enable_refusals``, ``unit:regs``,
       ``unit:window_ctrl``
   * - DR6
     - After a long quiet gap, or with an origin far behind the stream, every
       event is early and no window closes.
     - serious
     - Skip-ahead by a shift-and-add search with one window-end record for
       the skipped range. Enable refuses length 0, lateness not below the
       length, and boundary overflow.
     - ``top:skip_gap``, ``top:enable_refusals``, ``unit:window_ctrl``
   * - DR7
     - Two flush reads issued on consecutive cycles both see room for one
       bucket, and up to sixteen entries arrive for eight places.
     - moderate
     - Credits reserve a full bucket for every read in flight.
     - ``unit:flush_scanner`` (long output back-pressure),
       ``top:output_backpressure``
   * - DR8
     - A source rejoins below the others after the scan has passed it, and
       the window closes while it is behind.
     - moderate
     - A watermark written to a source already visited is folded into the
       running minimum.
     - ``unit:wm_tracker``, ``top:wm_timeout`` (rejoin)
   * - DR9
     - Two backlogged lanes, one combining: ties always go to the reference
       and the served records reach 198 against 99.
     - moderate
     - Service counted in records for every served lane, entries of at most
       two records, no merge for a lane ahead of the granted one.
     - ``unit:bank_xbar``, ``top:storm``, the crossbar proof of
       ``make formal``
   * - DR10
     - A full-table flush with corrections taking every other beat outlasts
       the gap before window ``w+2``.
     - moderate
     - Corrections get one beat in eight during a flush, and the
       specification states the window-length condition.
     - ``unit:out_merger``, ``top:line_rate_uniform``
   * - DR11
     - A round of 64 watermarks at the mean rate overflows four-entry lane
       FIFOs.
     - moderate
     - Twelve-entry watermark FIFOs per lane.
     - ``top:wm_rounds``, ``unit:wm_tracker`` (64 back to back)
   * - DR12
     - The host stalls the output longer than the idle timeout, every source
       ages out and the first port released closes windows on one source.
     - moderate
     - The age tick holds while the block holds a port not ready.
     - ``top:idle_stall``, ``unit:wm_tracker``
   * - DR13
     - Combined and merged entries dropped at a full ring are counted as one
       event each, and conservation fails.
     - moderate
     - Drop, spill and correction counters count events.
     - ``top:table_overflow``, ``unit:side_ring``
   * - DR14
     - Whole datagrams of 46 records back to back give 8 to 13 back-pressure
       cycles per 100K with eight-entry queues.
     - moderate
     - None. The depth of eight is the requirement's, sized from Bernoulli
       arrivals. The datagram case is measured and reported beside it.
     - ``top:line_rate_datagram`` (35 back-pressure cycles in 103,285)
   * - DR15
     - A 330-bit ring entry leaves 0.2% SRAM margin.
     - minor
     - Ring entries of 141 bits.
     - ``make synth`` (SRAM bits)
   * - DR16
     - Grant, cross-lane merge and a 42-bit sum in one cycle come to about
       2.7 ns of 3.0.
     - minor
     - The merge sum is formed in the bank's first stage.
     - ``make synth`` (worst slack)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - An event for the current window reaches its lane during the
       skip-ahead search, is queued with the current parity, and is counted
       in the window that the skip opens.
     - serious
     - Lanes are frozen for two cycles before the commit, and the skip is
       abandoned unless both tables are still empty with nothing in flight.
     - ``top:skip_race``, ``unit:window_ctrl``
   * - R2-2
     - One lane sends one-record heads and another two-record heads. The
       reference rule credits the two-record lane double and the served
       spread grows without limit.
     - serious
     - Grants go to the smallest service count in records, then the oldest
       head. The counts of backlogged lanes stay within two of each other.
     - ``unit:bank_xbar`` (mixed storm), the crossbar proof of
       ``make formal``
   * - R2-3
     - A lane that used a bank alone builds up a large negative lag and then
       starves when another lane joins.
     - serious
     - A lane that is not backlogged has its service count raised to the
       smallest count among backlogged lanes.
     - ``unit:bank_xbar`` (late joiner), the crossbar proof of
       ``make formal``
   * - R2-4
     - A long flush gives the ring one beat in eight, so spills from a full
       next table overflow the ring while the output has room.
     - moderate
     - While the ring is more than half full, corrections go first.
     - ``top:spill_flush``, ``unit:out_merger``
   * - R2-5
     - A second run with an earlier origin, enabled from idle without a
       reset, keeps the old effective watermark, so every event is late.
     - moderate
     - Enable from idle clears the effective watermark and restarts the scan.
     - ``top:restart_origin``, ``unit:wm_tracker`` (restart)

Table storage review
--------------------

The change to the counter bank's table storage (one RAM word per bucket
written one way at a time, no stored valid bit, and a count stage that adds
a registered base and increment) was reviewed before its RTL from the
requirements and the changed Counter bank and Flush scanner sections of the
microarchitecture. The pipeline was modelled cycle by cycle and
compared with a sequential d-left model over every update spacing from 1
to 6 and random runs with saturation and spills, with no mismatch. The
SRAM budget was recomputed (600 macros, 4,915,200 bits, within 5.1 Mbit
only because the valid bit is gone).

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TS1
     - A window of 1,500 keys flushed with the output always ready: a
       bucket with entries holds its whole-bucket slot for two cycles more
       than its entries, so reads stall while the output idles, and the
       flush takes about 2,260 to 2,400 cycles against the specification's
       2,112. Buckets holding 2, 0, 0 entries in turn take 2,732 cycles for
       1,366 keys.
     - moderate
     - Returning buckets are compacted into an entry FIFO of 32 entries, and
       a read is issued only while the FIFO has room for a whole bucket for
       it and for every read in flight.
     - ``unit:flush_scanner`` (flush duration), ``top:flush_duration``
   * - TS2
     - One key updated at cycles 0, 1 and 4: the update at 4 must see the
       write of the update at 1, which had merged the one at 0. If the S1
       merge applied the same-edge write after the S4 write, that update's
       events would be lost.
     - minor
     - The text states the order: the newer write is merged last in S1 and
       in S2.
     - ``unit:counter_bank`` (merge order), the bank proof of
       ``make formal``
   * - TS3
     - The requirements name four-way buckets. With the specification's
       hash, 512 four-way buckets per sub-table spill about 3 keys in 1,000
       at 12,000 keys per window.
     - minor
     - Eight-way buckets are kept, and the reason is given in the
       microarchitecture and here (see DR3).
     - ``top:table_pressure``

Heavy-hitter engine
-------------------

The engine's plan was reviewed from the requirements, the plan and
Gigha-TWA's interface specification. Its detailed design (the engine's
interface specification and unit contracts) was reviewed again before its
RTL landed, from the same documents and the changed text. Test names with
the ``hh:`` prefix are the engine's top-level tests.

Review of the plan
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HH1
     - P=1, T=8: key X gets 8 impressions in pane c, the last two still
       queued at the close. They are written to c's slot but summed over
       the new current pane's mask, so X never reaches T and report c
       misses it with no flag.
     - serious
     - The admission mask follows the update's own pane ``q`` (panes
       ``q-P+1`` to ``q+1``).
     - ``unit:hh_sketch_bank``, ``hh:review_own_pane_admission``,
       ``hh:short_panes``
   * - HH2
     - A skip from pane 10 (slot 2) to pane 20 (slot 4): pane 20's events go
       to slot 2 while the masks read slot 4, report 20 is empty, and slot 2
       keeps stale counts that later add into pane 26. The same after a
       drain and an enable from idle.
     - serious
     - Each parity's pane, slot and masks are registered from window
       control's pane of that parity, which a load, an enable from idle and
       a skip all set.
     - ``hh:review_skip_slots``, ``hh:skip``, ``hh:drain``
   * - HH3
     - Storm on one bank with the hold after 16 waiting cycles: probes take
       544 cycles and the clear 8,704, far past the 4,096-cycle report
       bound, and pane ``c+2`` events wait in the lanes.
     - serious
     - A probe or clear step that has waited two cycles makes the bank hold
       its crossbar grant in the third, so a saturated bank gives one cycle
       in four.
     - ``unit:hh_sketch_bank`` (hold spacing, clear of 512 cells under
       load), ``hh:storm``, ``hh:report_duration``
   * - HH4
     - P=2: a full candidate table in pane c refuses key X, hot in panes c
       and c+1. Only report c is flagged, and report c+1 misses X with no
       flag.
     - serious
     - A refusal for pane ``q`` marks the reports of panes ``q`` to
       ``q+P``.
     - ``hh:review_refusal_marks``, ``hh:full_table``
   * - HH5
     - P=2, T=100: X is probed at entry 5, evicted, re-admitted at entry 20
       by a pane ``c+1`` event before the probes reach 20, and probed again,
       so it is reported twice and the real fourth key is lost.
     - serious
     - The valid bits are copied at the hand-over and only those entries
       are probed.
     - ``unit:hh_reporter``, ``hh:review_evict_readmit``
   * - HH6
     - An event accepted 100 cycles before the watermark that completes a
       close may be counted or dropped as late, so an exact estimate check
       fails for its key and every key sharing its cells.
     - moderate
     - The model and the NumPy checker carry a lower and an upper value per
       slot, accept an estimate between them and apply the must-report rule
       to the lower count.
     - every ``hh:`` data test, ``dv/scripts/hh_groupby.py``
   * - HH7
     - T lowered from 100 to 50 mid-pane: X, whose last update saw 80
       against 100, is missed by report c with no flag. A weight-select
       write makes queued records count with a weight that depends on grant
       time.
     - moderate
     - A report uses the T of its hand-over, a lowered T marks the reports
       whose windows can hold such a key, and the weight select is
       configuration.
     - ``hh:review_threshold_lowered``, ``hh:threshold_change``,
       ``hh:registers``
   * - HH8
     - K written to 0 or 40 while enabled is accepted, and the next report
       writes no results or overruns the 32-entry array.
     - minor
     - K outside 1 to the largest K gets SLVERR.
     - ``hh:registers``, ``hh:topk_change``, ``unit:hh_regs``
   * - HH9
     - 128 probe results in 32 cycles against a sorted array that takes one
       per cycle need a buffer of about 96 entries (6,700 flops).
     - minor
     - One probe at a time, banks in turn, so results return at most one
       per cycle.
     - ``unit:hh_reporter``, ``hh:report_duration``, ``make synth-hh``

Review of the detailed design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HD1
     - P=2, T=100: key X has 90 events in the window of pane 10 and is not
       a candidate. T is written to 50 so that it takes effect in the cycle
       of the hand-over of pane 10. The report takes T=50, but the pane is
       no longer waiting, so the lowering marks only panes 11 to 13 and
       report 10 misses X with no flag.
     - moderate
     - The oldest pane not handed over counts the pane handed over in that
       cycle, a hand-over takes its mark together with any mark set in the
       same cycle, and a skip or load clear wins over a set.
     - ``hh:threshold_change`` (write swept around the hand-over),
       ``unit:hh_reporter``
   * - HD2
     - P=6, disabled, DRAIN, then ENABLE between drain rounds (a resume):
       the repeated drain keeps closing panes under live traffic with no
       watermark, so events are dropped as late.
     - moderate
     - An accepted enable ends the drain, and DRAIN_DONE stays low.
     - ``hh:review_drain_enable``, ``hh:drain``, ``unit:hh_regs``
   * - HD3
     - The drain's report count was stated three ways (two, at least one,
       up to 2P+1).
     - minor
     - One rule: panes close one at a time while some slot holds data,
       judged after the report before, so at most P+1 reports and none
       without data.
     - ``hh:drain``
   * - HD4
     - A refusal of pane ``q`` cannot affect report ``q+P``, because the
       last update counting a key in that window is of a later pane and is
       admitted or refused on its own, so the rule flags one report more
       than needed.
     - minor
     - None. The plan's rule (HH4) is kept. It is safe and only flags one
       report more.
     - ``hh:review_refusal_marks``
   * - HD5
     - The pane-length condition of 4,320 cycles left out the time from a
       close to the hand-over (queued events of the pane, the bank pipeline
       and two quiet cycles), about 60 to 80 cycles.
     - minor
     - The condition is 4,400 cycles, with 80 cycles from a close to the
       hand-over stated.
     - ``hh:line_rate_uniform``, ``hh:line_rate_zipf``
   * - HD6
     - TOP_K's range was stated as 1 to 32 while the array holds the build's
       largest K (4 at the formal size). REFUSALS was described as keys,
       while every refused update counts.
     - minor
     - The range is 1 to the largest K of PARAMS_1, and REFUSALS counts
       updates.
     - ``hh:registers``, ``unit:hh_regs``
   * - HD7
     - The reason given for a clear never meeting an update was wrong: for
       P=6 the cleared slot is in report ``c+1``'s keep mask and in report
       ``c``'s own mask.
     - minor
     - The text gives the real reason, which is ordering: the clear starts
       after the last probe, and the next report and pane ``c+2`` wait for
       it.
     - ``unit:hh_sketch_bank`` (clear and probe ordering)

Distinct-user counter
---------------------

The counter's plan was reviewed from the requirements and the plan alone.
Its detailed design (the counter's interface specification and its package
of record layouts) was reviewed again from the requirements, the plan,
Gigha-TWA's interface specification and that text, while its units were
being written. The first unit, the user hash, was merged before the review
ended, and none of the findings touched it. The other units, the top-level
tests and the proofs were merged after the findings were applied. In the second review the constants, the field widths, the
flush and window-length budgets and the SRAM bits were recomputed and found sound.
The heavy-hitter engine's specification and the derivation of Gigha-TWA's
close latency were not part of that review. Test names with the ``du:``
prefix are the counter's top-level tests.

Review of the plan
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DU1
     - Windows 10 and 11 open and empty. A straggler of window 10 leaves
       lane 0 for a queue of parity 0 in cycle t, and in cycle t+1 the
       watermark passes both windows. The has-data flags are clear, the
       skip opens windows 50 and 51, and the straggler is counted in
       window 50.
     - serious
     - A skip needs no event of either parity in a lane queue, the crossbar
       or a bank stage, as well as clear has-data flags, and an event that
       reaches the end of its lane during the skip cancels it. The top
       wires the user hash, classifier, queue, crossbar and bank busy
       signals into window control.
     - ``du:watermarks`` (stragglers swept over the cycles around a skip),
       ``du_conservation:windows`` (a skip is handed over with nothing of
       either parity inside)
   * - DU2
     - V=20 and Z=74.13 give E=635, so the estimate is LC[20]=653. With one
       event counted and one dropped as late near the close, V=19, E=639
       and LC[19]=666, outside the range [643, 653] of the estimates
       without and with both events, while a wrong 650 would pass.
     - serious
     - The model keeps a lower and an upper value per register. The
       checker requires exported registers, V and Z within them, and the
       estimate equal to the specified function of the record's own V and
       Z.
     - the model of every ``du:`` test and ``dv/scripts/du_groupby.py``,
       ``du:linear_counting``
   * - DU3
     - A result record ahead of its export records: the estimate is ready
       about 38 cycles after the campaign's last read, so about 8.8 Kbit of
       registers must wait, or the walk stalls and a flush with export
       takes about 47,000 cycles.
     - minor
     - Export records leave as read, and each result follows the export
       records of the campaign seven campaigns later. The order is stated
       exactly and a small result queue sits beside the export path.
     - ``unit:du_estimator``, ``du:basic``, ``du:export_backpressure``,
       ``du:flush_duration``
   * - DU4
     - At the formal size, 2 campaigns of 16 registers over 2 banks with 4
       registers per word need 4 words per bank and parity, not 2. With 2
       words the campaigns alias.
     - minor
     - 4 words per bank and parity at the formal size.
     - every ``du_`` task of ``make formal``, which run at four words per
       bank and parity, and the formal-size builds of
       ``unit:du_register_bank`` and ``unit:du_estimator``

Review of the detailed design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DD1
     - Window 10 with data closes and its flush walks parity 0. A watermark
       then passes windows 11 and 12. Read as written, parity 0 counts as
       without data because no event of window 12 has arrived, so a skip
       could open window 20 on parity 0 while the walk still reads and
       clears it.
     - serious (text only)
     - None in the design, because window control starts a skip only with
       both parities open and no flush running, and a has-data flag stays
       set until its parity's release. The specification now states both.
     - ``du:review_skip_during_flush``
   * - DD2
     - Two events of the empty current window are accepted, ENABLE is
       cleared and DRAIN written while they are still in the user hash.
       The drain finds no data, sets DRAIN_DONE, and the events then reach a
       bank, so the counter never becomes idle.
     - moderate
     - A drain first waits until no record is left inside the block. The
       change is in the shared window control, so Gigha-TWA and the
       heavy-hitter engine drain the same way.
     - ``du:review_drain_in_flight``, ``unit:window_ctrl``
   * - DD3
     - Drain with an empty current window 7 and data in window 8: the rule
       "close the current window if it holds data" closes nothing, while
       window 8 cannot close before window 7.
     - moderate
     - The current window is closed when it or the next window holds data,
       which is what window control does.
     - ``du:review_drain_next_only``
   * - DD4
     - TREADY held low with the window-end record pending: one reader
       releases the parity as the record is made, another when it leaves,
       and STATUS and ingest differ.
     - moderate
     - The output has one register and no further stage. The parity is
       released in the cycle after the window-end record leaves the port.
     - ``du:review_release_stall``, ``unit:du_estimator``
   * - DD5
     - The record order named seven export records and campaigns 0 to 7,
       which the formal size (one export record per campaign, two
       campaigns) does not have.
     - moderate
     - The order is stated for any size: ``ceil(m/37)`` export records per
       campaign and a result lag of 8 campaigns.
     - formal-size build of ``unit:du_estimator``
   * - DD6
     - CLEAR_COUNT inside a window: the window-end events field could be
       read as cleared or kept.
     - moderate
     - CLEAR_COUNT clears the counters only, not the banks' event counts
       of the open windows.
     - ``du:review_clear_count``
   * - DD7
     - The window-length condition of 8,600 cycles left 56 cycles from a
       close to the hand-over, while eight queued entries may take 64
       cycles to reach their bank.
     - minor
     - The condition is 8,700 cycles, with 100 cycles from the close to
       the hand-over.
     - ``du:line_rate_uniform``, ``du:line_rate_zipf``
   * - DD8
     - Watermarks pass the five user-hash stages, so Gigha-TWA's close
       latency of 224 cycles does not carry over.
     - minor
     - The counter's close latency is stated as 232 cycles, and the model
       treats events within it as uncertain.
     - ``du:watermarks``
   * - DD9
     - The result and events fields of a skip record, when
       STATUS.FLUSHING rises and falls, and ``flush_scan`` for a window
       without data were not stated.
     - minor
     - Each is stated.
     - ``du:watermarks``, ``du:flush_duration``
   * - DD10
     - The ports were given only by reference to the heavy-hitter
       engine's specification.
     - minor
     - The counter's specification has its own port table.
     - none needed (text)

Review of the drain and status change
-------------------------------------

The change that holds IDLE and DRAIN_DONE until the correction ring and the
output merger are empty, and that keeps drain steps and IDLE waiting for the
watermark tracker, was reviewed after its RTL had been written. The review
used the requirements and the changed text of the three interface
specifications and of the microarchitecture, and worked each case cycle by
cycle against the timing stated there. These cases held:

* A drain with 40 late corrections held in the ring by a held output and
  data in the current window. The drain closes and flushes the window once
  the output moves, sets DRAIN_DONE only after the last correction has left
  the port, and the conservation sums hold when IDLE is read set.
* A drain written while a watermark that completes the close of the current
  window is still in the tracker. The close is taken first, with one cycle
  to spare, because window control sees the new value one cycle after the
  busy falls and the step waits two quiet cycles.
* A watermark that completes a close while the previous flush runs, followed
  by a disable and a drain. The pending close and its flush come before the
  drain judges the windows.
* Watermarks from 64 sources streaming while the block is enabled. IDLE
  stays low, but nothing that runs while the block is enabled reads it, and
  after a disable the tracker's busy falls within about 200 cycles.
* A disabled block with the output stalled for good. IDLE and DRAIN_DONE
  stay low, configuration writes get SLVERR and an enable resumes, as
  specified, until the output moves or a reset.
* The engine's report with the output held. The report, the drain and IDLE
  wait for the output, provided the reporter's done comes as DS7 asks.
* The counter's flush with export and the output held. The estimator's done
  follows its window-end record out of the port, so tying ``i_output_busy``
  low is safe there.
* A spill staged while a drain step closes its window. The window of a
  parity changes only at its release, which comes after a flush of at least
  16 keys.
* The first IDLE after reset. The new busy terms are all empty after reset,
  so IDLE still rises with INIT_DONE.

The rows below broke, or could not be verified from the text.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DS1
     - WINDOW_LEN 1,000, ORIGIN 0, LATENESS 0, only source 0 enabled,
       windows 0 and 1 empty and source 0 at 500. A watermark of 1,000 from
       source 0 is accepted just before a disable. The tracker's busy falls
       in cycle X, window control compares the new value in X+1, and table 0
       reads draining from X+2. ``o_idle`` is registered from the busy inputs
       and the table states alone, so IDLE reads set in X+1 and X+2 and then
       clear for the empty flush. An enable accepted in those cycles is an
       enable from idle that meets the close, and no text says whether the
       load or the close wins. A configuration write sent after a STATUS
       read that showed IDLE gets SLVERR if it lands in the flush. A skip
       earned in the same way opens the same gap.
     - moderate
     - The tracker's busy now falls one cycle after the effective watermark takes
       the new value, when window control's registered compares hold it, and
       IDLE also stays low in a cycle that starts a skip. IDLE therefore stays
       low from the watermark to the end of the close or skip.
     - ``top:idle_watermark_in_flight``, ``hh:idle_watermark_in_flight``,
       ``du:idle_watermark_in_flight``, ``unit:wm_tracker`` (busy falls in
       the cycle after the new value shows), ``wm_tracker:prove``
   * - DS2
     - WINDOW_LEN 1,000, ORIGIN 0, LATENESS 0, sources 0 and 1 at 2,500 and
       1,500, TICK_PERIOD 16, IDLE_TIMEOUT 245, windows 1 and 2 empty, and
       40 late corrections held by the output. Source 1's last watermark is
       taken in cycle 0, then the disable and the drain follow. The last step
       finds no data and waits for ``i_output_busy``. The output is released
       at cycle 3,960 and the ring is empty at about 4,000. Source 1 times
       out at about 3,925, and at a scan phase that raises the effective
       watermark to 2,500 at about 3,990, window 1 closes and its flush of
       about 20 cycles is still running when ``i_output_busy`` falls. The
       text says the step then ends the drain, and not that it checks the
       tables, flushes and ``i_pipeline_busy`` again, so DRAIN_DONE can
       rise with a table flushing and window 1's window-end record to come.
       A held output now makes this wait last as long as the output stays
       held.
     - moderate
     - None in the design. The drain's last step keeps every condition of a
       step (tables open, no flush, no load or skip, pipeline quiet) in each
       cycle that it waits for the output, so a close taken meanwhile starts
       a new step after its flush. The microarchitecture now says so.
     - ``unit:window_ctrl`` (drains with the output held past the last flush
       and random output stretches, a drain end only after a cycle with the
       output, pipeline and tables quiet), ``window_ctrl:prove``
   * - DS3
     - The same window settings with sources 0 and 1 at 2,500 and 900,
       TICK_PERIOD 16, IDLE_TIMEOUT 200 and data in window 0. Source 1's
       last watermark is taken in cycle 0. The drain closes window 0 and
       sets DRAIN_DONE at about cycle 2,200 with windows 1 and 2 empty.
       Source 1 times out at about 3,200, the effective watermark becomes
       2,500 and window 1 closes. Its window-end record leaves after
       DRAIN_DONE, CUR_WINDOW moves to 2, and IDLE is clear for about 20
       cycles while DRAIN_DONE stays set. A timeout up to about 130 cycles
       before the last step does the same, because the tracker's busy
       follows stored watermarks and not timeouts. The specification says
       the block is idle at DRAIN_DONE and not that a timeout can still
       close or skip empty windows after it, and the counter's test plan
       expects IDLE with every read of DRAIN_DONE.
     - minor
     - None. A disabled block keeps its watermark rules and idle timeout
       running. The specification now says that a drain waits for the
       watermarks taken and not for timeouts, so a timeout that falls due
       after DRAIN_DONE can still close or skip a window.
     - Not tested. No test lets a source time out after a drain.
   * - DS4
     - 64 sources, WINDOW_LEN 1,000, ORIGIN 0, LATENESS 0, windows 0 and 1
       empty. Source 17 holds the minimum at 900 and every other source is
       at 2,000 or more. The watermark of 1,100 that completes the close of
       window 0 is stored in the cycle in which the scan reads source 17.
       The tracker text covers a store before the scan reads its source
       (this pass) and a store to a source already read (next pass), but
       not a store in the cycle of the read. If that read returns 900 and
       the store sets the flag of this pass, the busy falls at the end of a
       pass that kept 900, and a drain can set DRAIN_DONE about 64 cycles
       before the next pass closes window 0.
     - moderate
     - None in the design. A watermark stored in the cycle in which the scan
       reads its source waits for the next pass. The microarchitecture now
       says so.
     - ``unit:wm_tracker`` (one watermark at each of the 64 scan positions
       for sources 0, 21 and 63), ``wm_tracker:prove``
   * - DS5
     - The STATUS paragraph keeps a record inside until the output has taken
       it, and a watermark until the effective watermark has been formed
       from it. Read as written, a watermark of 4,000 for a source stored at
       5,000 (counted in WM_REGRESSED), a watermark from a disabled source,
       a rejected record and a correction dropped at a full staging buffer
       never leave, so IDLE would never rise. A stored watermark whose
       source times out before the scan reads it (TICK_PERIOD 1,
       IDLE_TIMEOUT 1) is never in the minimum either, and with no other
       source active the pass does not write ``o_eff_wm`` at all. The
       tracker text does not say that its flags clear at the end of such a
       pass, which the drain and IDLE need.
     - minor
     - Text only. The specification now says that a rejected or dropped
       record, and an ignored or regressed watermark, leave the block where
       they are dropped. The tracker's flags clear at the read of the last
       source whether or not the pass found an active source, which the
       microarchitecture now states.
     - ``unit:wm_tracker`` (busy falls within ``2 * NUM_SOURCES + 4`` cycles
       of the last pop with timeouts and regressions in the traffic)
   * - DS6
     - IDLE now needs the tracker's busy low, which covers the lane FIFOs,
       the pick register and every stored watermark, and a disabled block
       takes no record. An enable from idle therefore never finds a
       watermark inside. The last bullet of the specification's Watermarks
       section (such a watermark is taken before or after the restart) and
       the tracker's handling of a pick through ``i_restart`` can no longer
       happen at the top level. By the same reading, the engine's
       conservation cover task can no longer reach its cover of a watermark
       in the tracker at a restart, so that task fails.
     - minor
     - The engine's cover of a watermark in the tracker at a restart is
       unreachable now and was removed. Its top-level tests assert instead
       that no restart meets a watermark in the pick register
       (``a_restart_without_pick``). The specification's bullet on a
       watermark inside at an enable from idle now says that this cannot
       happen. The tracker keeps its handling of a pick through a restart,
       which ``unit:wm_tracker`` still drives on each lane.
     - ``hh_conservation:cover``, ``a_restart_without_pick`` in every engine
       test, ``unit:wm_tracker``
   * - DS7
     - Engine disabled with ``P`` 1, data only in the slot of pane 7, no key
       at ``T`` and the output held. The drain closes pane 7, and its report
       writes only the report-end record while the slot clear runs. The
       engine ties ``i_output_busy`` low because its reporter reports done
       only after the output has taken the report-end record, but the
       reporter's section says only that it pulses ``o_done`` when the
       records and the clear have finished. If that pulse follows the load
       of the output register, the next step finds no slot with data and
       DRAIN_DONE and IDLE rise with the record still waiting. Unlike the
       counter's, the engine's interface specification says this only for a
       skip (in its Skip-ahead section), not for a report.
     - minor
     - Text only. The reporter pulses ``o_done`` only once the output has
       taken the report-end record. The microarchitecture now says so.
     - ``hh:drain_output_held``, ``hh:idle_watermark_in_flight``
   * - DS8
     - The counter's notes say that the tracker's busy joins
       ``i_pipeline_busy`` so that a skip never overtakes a straggler,
       while window control's skip text names only records of either parity
       in flight. If the skip waited for ``i_pipeline_busy``, 64 sources that
       each send a watermark every 1,000 cycles in turn would keep the
       tracker busy at all times, no skip would be taken, and after a gap
       of many windows the empty windows would close one at a time while the
       new events are early. The engine's section does not list the terms of
       ``i_pipeline_busy`` at all, so the tracker's busy in it cannot be
       checked there.
     - minor
     - Text only. The counter's notes now say that a skip waits for the parity
       busy flags and the live bits, not for ``i_pipeline_busy``, and window
       control's section lists the engine's busy terms.
     - ``top:skip_gap`` and ``du:watermarks``, which take skips with the
       tracker's busy in the pipeline-busy term
