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

``make formal`` proves, at small sizes, the crossbar's head-wait and fairness
bounds, the watermark's monotonicity, the close rule and the flush hand-over
of window control, and the counter bank against an abstract map. The same
properties are bound into the simulation as concurrent assertions. ``make
mutants`` runs thirty deliberate one-line faults against their tests.
