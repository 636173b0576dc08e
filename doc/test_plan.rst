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

Proofs
------

``make formal`` runs SymbiYosys on harnesses of immediate assertions at small
sizes. The same properties are bound into every top-level test as concurrent
assertions (``formal/gtw_props.f``).

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Property
     - Harness and size
     - Method
   * - No queue head waits more than 8 cycles, and two backlogged lanes are
       served within 4 records of each other over any interval
     - crossbar at 2 lanes and at 4 lanes, 2 banks
     - k-induction
   * - The effective watermark never decreases except at a restart
     - watermark tracker, 2 lanes, 2 sources
     - k-induction
   * - No close without its cause or while the other table is not open, and
       a table is flushed only after two quiet cycles of its parity
     - window control, window length 1 to 7
     - k-induction
   * - Bank contents equal an abstract map through forwarding, no key in two
       ways, spill exactly when both buckets are full
     - counter bank, 2 buckets of 2 ways, 5 keys
     - k-induction
   * - No parity tag in flight and no bank access while the flush owns a
       table
     - whole block at the formal size
     - k-induction
   * - Events are conserved at every boundary: port, lanes, lane exit,
       queues, crossbar and banks
     - whole block at the formal size
     - k-induction
   * - Events offered to the side ring equal events corrected, dropped and
       held
     - side ring, 2 lanes, 2 banks, ring of 2 x 2
     - k-induction, undecided (see the known issues)
   * - Events accepted equal counted, late, early, spilled and in flight, as
       one sum
     - whole block at the formal size, 4 keys, times below 64
     - bounded, depth 24

The end-to-end sum follows from the six boundary equations, which are each
proved without a bound. The direct check of the sum is bounded at depth 24,
and the first event that can be counted appears at step 25, so that bounded
check reaches late events but no counted one. Deeper runs took over five
minutes a step.

``make mutants`` runs thirty deliberate one-line faults against their tests.
