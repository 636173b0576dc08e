Test plan
=========

Every test runs in ``make test`` on a fixed seed, from a random two-state
initial state, with the RTL assertions on. Unit tests check one unit against a
reference written in their own testbench. Top-level tests drive the block at
its ports through bus models and check every output record against the
transaction-level model and, for data tests, against an independent NumPy
group-by of the event file (``dv/scripts/groupby.py``). The top-level tests
were written from the interface specification without reference to the RTL.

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
     - ``unit:side_ring``
   * - ``c_output_stall_in_flush``
     - Output TVALID held without TREADY during a flush
     - ``top:output_backpressure``, ``unit:out_merger``
   * - ``c_cost_saturated``
     - A result record with the saturated cost flag
     - ``top:cost_saturation``

No top-level test drops a late event, so ``c_late_drop_ring_loaded`` is hit
only by the unit test of the side ring.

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
     - k-induction, depth 4 and 10
   * - The effective watermark never decreases except at a restart
     - watermark tracker, 2 lanes, 2 sources
     - ``wm_tracker:prove``
     - k-induction, depth 2
   * - No close without its cause or while the other table is not open, and
       a table is flushed only after two quiet cycles of its parity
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
   * - Events accepted equal counted, late, early, spilled and in flight, as
       one sum
     - whole block at the formal size
     - ``conservation:total``
     - k-induction, depth 1

Each harness also has a cover task (``bank_xbar:cover_lanes2`` and
``bank_xbar:cover_lanes4`` for the crossbar, ``cover`` for the others) that
must reach every cover statement of the harness, at depths from 8 to 30.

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

``make ci`` runs ``make formal``, every task, four at a time.

``make mutants`` runs thirty deliberate one-line faults against their tests.
