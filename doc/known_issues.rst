Known issues
============

Each line names a test, a missed target or a missing feature, and gives the
reason. A test named here still runs in ``make test``, and its failure is
reported without failing the run.

Missed targets and weaknesses
-----------------------------

- SRAM in macro bits: the RAM wrappers hold 4,895,744 bits, within the 5.1
  Mbit target, but the platform's 1R1W macros are 64 bits wide, so the
  145-bit table entries and 141-bit ring entries occupy 6,488,064 macro bits
  (``make synth``). A macro closer to the entry width, or packing two ways
  per word with the write mask, would recover most of it.
- Timing at full size rests on the synthesis estimate (``make synth``). The
  netlist as written, before buffering, misses by up to 300 ps on the 48-bit
  skip-ahead and boundary adds of window control. Window control is full
  width in the reduced-size layout, where it met timing (``make pnr``), but
  the 16-way key compare behind the RAM macros of a full-size bank has not
  been through layout.
- Impression and click counters cannot reach saturation in a top-level test
  (2^32 events). Their saturation is tested in ``unit:counter_bank`` by
  preloading the RAM model.
- The whole top-level testbench is one module, and Verilator compiles it
  slowly with C++ optimization on, so ``make coverage`` compiles without it.

- The layout runs at a reduced size that still synthesizes to 70,542 cells,
  above the 40,000 at which a unit-by-unit layout is expected. About 45,000
  cells (registers, window control, ingest, flush, ring and output) do not
  shrink with the table parameters.
- Equivalence of the routed netlist is proved in two steps, RTL to the
  synthesized netlist and that netlist to the routed one. A direct proof of
  the RTL against an earlier routed netlist ended not equivalent at
  ``o_s_axil_bresp[1]`` after 258 frames. Random co-simulation of the two
  netlists showed no difference, and the cause has not been found.

- The end-to-end conservation sum is proved only through its six boundary
  equations. Its direct bounded check at depth 24 contains no counted event,
  and induction on it did not finish in ten minutes (``make formal``).

- The conservation proof of the side ring (``formal/gtw_side_ring.sby``,
  task ``prove``) does not finish: its induction step was stopped undecided
  at 270 s, so ``make formal`` fails on it. Its cover task passes, and the
  same property runs as a concurrent assertion in every top-level test.

Failing tests
-------------

None at present.
