Known issues
============

Each line names a test, a missed target or a weakness, and gives the reason.
A test named here still runs in ``make test``, and its failure is reported
without failing the run.

Missed targets and weaknesses
-----------------------------

- Timing at full size rests on the synthesis estimate (``make synth``), which
  keeps 330 ps of the period free for wires. The full-size block is not laid
  out, so its wires and the placement of its 600 macros are not measured.
- Impression and click counters cannot reach saturation in a top-level test
  (2^32 events). Their saturation is tested in ``unit:counter_bank`` by
  preloading the RAM model.
- No top-level test drops a late event with the ring loaded, so the cover
  point ``c_late_drop_ring_loaded`` is hit only by ``unit:side_ring``.
- The crossbar proof at four lanes (``bank_xbar:lanes4``) takes about two
  minutes, and once took just over its 600 s limit on a machine loaded by
  other jobs.
- The conservation proofs end with a base case of depth 1, so a fault shows
  as a failed induction step with no trace from reset. The conservation
  harness reads the bank's stage registers as well as its ports.
- The reduced-size layout synthesizes to 113,407 cells, above the 40,000 at
  which a block is laid out unit by unit, because only the tables, ring and
  source table shrink with the parameters. It routes and meets timing whole
  (``make pnr``).
- An earlier direct equivalence proof of the RTL against a routed netlist of
  an older reduced size ended not equivalent at ``o_s_axil_bresp[1]`` after
  258 frames. It was not reproduced: the direct proof passes at the old and
  the new size, also with unknown reference values left free, and the write
  response register is reset. That earlier run wrote its RTL reference after
  the layout, from the sources of that moment, which ``make pnr`` no longer
  does, but this was not shown to be the cause.

Failing tests
-------------

None at present.
