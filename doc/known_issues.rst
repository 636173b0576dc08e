Known issues
============

Each line names a feature not built, a missed target, a weakness or a test,
and explains it. A test named here still runs in ``make test``, and its
failure is reported without failing the run.

Missed targets and weaknesses
-----------------------------

- Timing at full size rests on the synthesis estimate (``make synth``).
  Synthesis builds the netlist for 0.89 of the 3.0 ns period, and the setup
  slack of its layout estimate is judged against the whole period, with at
  least 300 ps required. Gigha-TWA meets this by 47.7 ps. The full-size block
  is not laid out, so its wires and the placement of its 600 macros are not
  measured.
- Impression and click counters cannot reach saturation in a top-level test
  (2^32 events). Their saturation is tested in ``unit:counter_bank`` by
  preloading the RAM model.
- The crossbar and conservation proofs end with a base case of depth 1, so a
  fault shows as a failed induction step with no trace from reset. The
  conservation harness reads the bank's stage registers as well as its ports.
- The end-to-end conservation proof (``conservation:prove``) needs about
  230 s of processor time, and has the least margin of the proofs on a busy
  machine. With other jobs keeping the load average near 45 on eight cores,
  it ran past the 900 s limit of ``make formal`` among four tasks at a time,
  and passed in 817 s when run alone.
- The reduced-size layout synthesizes to 113,448 cells, above the 40,000 at
  which a block is laid out unit by unit, because only the tables, ring and
  source table shrink with the parameters. It is laid out whole
  (``make pnr``) and routes with little room, so the layout places the cells
  at a density of 0.50, where the hold buffers on the input ports leave
  global routing enough capacity near the pin edges, and global routing
  takes half of the M5 capacity over the macros and within 1 um of them,
  where the macros' pins and straps leave detailed routing little room.
- A direct equivalence proof of the RTL against a routed netlist of an
  older reduced size once ended not equivalent at ``o_s_axil_bresp[1]``
  after 258 frames, and its cause is not known: the direct proof passes at
  the old and the new size, also with unknown reference values left free,
  and the write response register is reset.
- A source timeout that falls due after DRAIN_DONE can still close or skip
  a window, as the specification allows, because a drain waits for the
  watermarks taken and not for timeouts. No test lets a source time out
  after a drain in any of the three blocks.

Heavy-hitter engine
-------------------

- Timing at full size rests on the synthesis estimate (``make synth-hh``),
  checked as for Gigha-TWA. The engine meets the requirement by 4.8 ps. The
  full-size engine is not laid out.
- The register block repeats a drain request when a drain done comes while a
  slot holds data. The engine's window control closes panes until no slot
  holds data, so the repetition never fires in the engine and is reached only
  in ``unit:hh_regs``.
- A refusal of an update of pane ``q`` marks the reports of panes ``q`` to
  ``q+P`` incomplete, one report more than a refusal can affect (design
  review finding HD4). The rule is kept because it never leaves a report
  unmarked that needs the mark.
- The sketch bank's properties in the top-level tests read the RAM model's
  array, which exists only in the flop build of the RAM wrapper, so a
  top-level test built with ``GTW_RAM_MACROS`` cannot bind them.
- The engine's proofs end with a base case of depth 1, as Gigha-TWA's do.
  The sketch bank proofs take up to about 170 s of processor time each, and
  up to 466 s of wall time with other jobs keeping the load average near 50
  on eight cores, inside the 900 s limit of ``make formal``.
- The engine model's count of drain reports counts the report of a close
  that a watermark accepted before the disable causes, so
  ``hh:idle_watermark_in_flight`` leaves that check off and checks the one
  report of pane 0 directly.
- The soak test ``hh:random_soak`` checks the report-duration bound only on
  reports whose output stayed ready, about a third of its reports, and the
  report guarantee only on reports not marked incomplete, about 60% of them.
- Two cover points, ``c_hh_lowered_marks_waiting`` and
  ``c_hh_threshold_at_handover``, are hit once each over the engine's tests,
  and a copy of 128 candidates is reached at the top level only by
  ``hh:report_duration``. ``c_hh_evict_readmit`` is hit by ``hh:p_sweep``,
  ``hh:threshold_change`` and ``hh:topk_change``, not by the review test
  aimed at it, whose model checks pass.

Distinct-user counter
---------------------

- Timing at full size rests on the synthesis estimate (``make synth-du``),
  checked as for Gigha-TWA, and the counter meets the requirement by 39.5 ps.
  The read address of a full-size bank RAM drives all 64 macro rows, and its
  slack before buffering depends on how many other loads share the crossbar
  valid that selects it. The bank's stage 1 registers therefore load without
  an enable.
- The user hash holds 160 flops per stage and 800 per lane, 3,200 in all,
  against the 2,000 that the flop budget of the design gave the four lanes.
  The block's 25,582 flops are well within 45,000.
- With the export bit set, every campaign of a window with data is exported,
  7,168 export records per window, also for campaigns without events. The
  walk cannot know that a campaign is empty before its last read, and the
  export leaves as it is read.
- No formal task reaches a skip cancelled by a straggler: at the formal size
  the search had not got there after three minutes. ``du:watermarks`` sweeps
  stragglers around a skip in simulation, and the conservation proof's
  ``windows`` task proves that a skip is handed over with nothing of either
  parity inside. A release at the top level is likewise covered only on the
  bank (``du_ownership:cover``).
- The equivalence proof of mutant D17 (an estimator stage tag reset to one)
  is the slowest of the counter's mutant proofs. With the coverage and formal
  steps running beside it on eight cores it ran past the 600 s limit of the
  mutant runner and was reported as a survivor, so ``make ci`` runs the
  mutants before those steps.
- The coverage step of ``make ci`` took 3,896 s, because ``du:drain_random``
  runs its 100 rounds for 2,495 s in the coverage build, whose testbenches
  are compiled without optimization, and it starts after the counter's other
  runs.
- The proof ``du_conservation:total`` is the slowest of the counter, about
  200 to 320 s of wall time with four tasks at a time, and up to 590 s in a
  ``make ci`` run beside the coverage step, inside the 900 s limit of
  ``make formal``.
- When a watermark passes several windows while a flush runs, a close that
  became pending during the flush takes effect when it ends, ahead of a
  skip. ``du:review_skip_during_flush`` therefore accepts either closes of
  empty windows or one skip record, as long as every window is covered
  exactly once.
- The counter's line and branch figure counts its own units
  (``rtl/gtw_du_*.sv``). The shared units it reuses are counted in
  Gigha-TWA's and the engine's figures.

Features not built
------------------

- The time-decayed duplicate-click filter is not built. It is an in-line
  companion block that passes both ingest streams on, beat for beat, with
  duplicate clicks removed or marked. It is the last companion block of the
  family, and no specification, RTL or test of it exists in this release.
