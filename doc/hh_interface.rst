Heavy-hitter engine interface specification
===========================================

The heavy-hitter engine finds the hottest ad IDs over a sliding window of
event time. It takes the same event records as Gigha-TWA on two 512-bit
AXI4-Stream ports, counts every event per ad ID in a count-min sketch whose
cells hold one counter per pane, and keeps per bank a small table of candidate
keys whose estimate has reached a threshold ``T``. When a pane closes, the
engine writes the ``K`` candidates with the largest estimates over the
sliding window that ends with that pane to a 256-bit AXI4-Stream output,
followed by a report-end record. Software configures and observes the engine
through its own AXI4-Lite registers.

The engine is a block of its own (``gtw_hh_top``) and works without
Gigha-TWA. It has one clock, ``i_clk`` (333 MHz), and one synchronous
active-low reset, ``i_rst_n``. Every rule below is stated for the full-size
parameters unless a parameter is named. Where a rule is the same as in the
Gigha-TWA interface specification, this document names that document's
section and states only what differs.

Ports
-----

The ports have the names, widths and directions of Gigha-TWA's ports
(Gigha-TWA interface specification, section Ports). The output stream
carries report records instead of results and corrections. TKEEP is all
ones and TLAST is high on every output beat.

=====================  =====  ======  ==============================================
Port                   Dir    Width   Description
=====================  =====  ======  ==============================================
``i_clk``              in     1       clock
``i_rst_n``            in     1       synchronous reset, active low
``i_s_axis_tdata``     in     2x512   ingest TDATA, one 512-bit word per port
``i_s_axis_tkeep``     in     2x64    ingest TKEEP
``i_s_axis_tlast``     in     2       ingest TLAST (ignored)
``i_s_axis_tvalid``    in     2       ingest TVALID
``o_s_axis_tready``    out    2       ingest TREADY
``o_m_axis_tdata``     out    256     report TDATA, one record per beat
``o_m_axis_tkeep``     out    32      report TKEEP, always all ones
``o_m_axis_tlast``     out    1       report TLAST, high on every beat
``o_m_axis_tvalid``    out    1       report TVALID
``i_m_axis_tready``    in     1       report TREADY
``i_s_axil_*``         in             AXI4-Lite inputs, as Gigha-TWA (12-bit addresses)
``o_s_axil_*``         out            AXI4-Lite outputs, as Gigha-TWA
=====================  =====  ======  ==============================================

Input records and ingest
------------------------

Input records, record checks, rejection reasons and TKEEP rules are those of
the Gigha-TWA interface specification, sections Input records and Ingest
flow control. The cost, campaign and user ID fields are ignored. TREADY falls
for the same causes as in Gigha-TWA, except that the flush is a report here
and no correction ring exists.

Key hash, banks and cells
-------------------------

The bank of an ad ID is ``h[1:0]`` of the 32-bit key hash ``h`` of the
Gigha-TWA interface specification, section Key hash and banks.

Each bank holds a sketch of four rows of 512 cells. Every cell holds eight
32-bit slot counters, one per pane slot. The cell of ad ID ``k`` in row
``r`` has the 9-bit index whose bit ``i`` is the parity (XOR of all bits) of
``k & M[r][i]``, with the constants below. All four cells of a key lie in the
key's bank.

====  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
Row   M[r][0]     M[r][1]     M[r][2]     M[r][3]     M[r][4]     M[r][5]     M[r][6]     M[r][7]     M[r][8]
====  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
0     428A2F98    71374491    B5C0FBCF    E9B5DBA5    3956C25B    59F111F1    923F82A4    AB1C5ED5    D807AA98
1     12835B01    243185BE    550C7DC3    72BE5D74    80DEB1FE    9BDC06A7    C19BF174    E49B69C1    EFBE4786
2     0FC19DC6    240CA1CC    2DE92C6F    4A7484AA    5CB0A9DC    76F988DA    983E5152    A831C66D    B00327C8
3     BF597FC7    C6E00BF3    D5A79147    06CA6351    14292967    27B70A85    2E1B2138    4D2C6DFC    53380D13
====  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========

The constants are hexadecimal. A build with fewer rows uses rows 0 up, and a
build with fewer cells uses index bits 0 up.

Panes
-----

Pane ``q`` covers the event times ``[origin + q * length, origin + (q+1) *
length)``, where ``origin`` and ``length`` are the ``ORIGIN`` and
``PANE_LEN`` registers. A pane of this engine is a window of Gigha-TWA:
classification, the close rule, force-close, pending closes, close latency,
skip-ahead and the handling of a close that arrives while a report runs
follow the Gigha-TWA interface specification, sections Windows and
Watermarks, with "window" read as "pane" and "flush" read as "report". The
engine keeps the current pane ``c`` and the next pane ``c+1`` open.

These rules differ:

* A late event (before pane ``c``) and an early event (pane ``c+3`` or
  later) are dropped and counted in ``EVENTS_LATE`` and ``EVENTS_EARLY``.
  No correction record exists.
* Pane ``q`` uses slot ``q mod 8`` of every cell.
* An event for pane ``c+2`` force-closes pane ``c`` and waits in its lane
  until the report of ``c`` has released the slot of pane ``c+2``.
* The skip-ahead needs every slot of every cell to be clear, not only the
  two open panes, and writes one report-end record with the skip flag.
* A drain closes panes one at a time, each with its report, until no slot
  holds data (see Drain).

The sliding window of pane ``c`` is the panes ``c-P+1`` to ``c``, where ``P``
is the ``PANES`` register (1 to 6). Report ``c`` is written when pane ``c``
closes, and covers that window.

Counting
--------

Every impression and click adds its weight to slot ``q mod 8`` of its four
cells, where ``q`` is its pane. The weight is 1 for an impression when bit 0
of ``WEIGHT_SEL`` is set, 1 for a click when bit 1 is set, and 0 otherwise.
A slot counter saturates at 2^32-1. An event of weight 0 changes no slot and
is never admitted, but is counted in ``EVENTS_COUNTED`` like every other
event that reaches a bank.

The estimate of ad ID ``k`` over a set of panes ``S`` is the smallest, over
the four rows, of the sum of the slots of ``S`` in the key's cell of that
row. It is a 35-bit value and is never below the key's true weighted count
over ``S``. An estimate is saturated when a slot counter at 2^32-1 is among
the slots summed in any of the four rows.

The slot contents do not depend on the order in which events are applied,
so at a report every estimate is fixed by the events counted. Because of
the close-latency rule of Gigha-TWA, an event accepted within 224 cycles
before the close of its pane may be counted or dropped as late. Either
outcome is correct, and the counters tell which happened in total.

Candidates and admission
------------------------

Each bank keeps a candidate table of 32 entries, each an ad ID and a valid
bit. A key is never in a table twice, and a key can only be in the table of
its own bank.

When an event of weight ``w > 0`` of ad ID ``k`` in pane ``q`` is counted,
the engine forms the admission estimate of ``k`` over panes ``q-P+1`` to
``q+1``, which includes the event. If it is at least ``T``:

* a key already in the table is left as it is;
* a new key takes a free entry (the lowest numbered) and counts in
  ``ADMISSIONS``;
* when the table is full, the update is refused, counted in ``REFUSALS``,
  and the reports of panes ``q`` to ``q+P`` are marked incomplete.

Events of one key that arrive together may be admitted as one update.
Which keys whose true count is below ``T`` become candidates (because their
estimate reaches ``T``) depends on the order of updates, and is free.

The admission rule gives this guarantee. A key whose true weighted count
over the window of pane ``c`` is at least ``T`` (as ``T`` stood at the
report's hand-over) is a candidate at the report of ``c``, unless the report
is marked incomplete.

Reports
-------

When pane ``c`` closes, window control hands the report to the reporter
after every event of pane ``c`` still inside the engine has been counted and
admitted. This is the hand-over. At the hand-over the reporter takes ``T``
and ``K`` and a copy of the valid bits of every candidate table. It then:

1. Probes every entry of the copy, one entry per cycle, bank after bank.
   A probe forms two estimates of its key: the report estimate over panes
   ``c-P+1`` to ``c``, and the keep estimate over panes ``c-P+2`` to
   ``c+2``. When the keep estimate is below ``T``, the entry is evicted and
   counts in ``EVICTIONS``. A key admitted after the hand-over is not
   probed in this report.
2. Ranks every probed key whose report estimate is at least ``T`` by report
   estimate, larger first, and among equal estimates by ad ID, smaller
   first.
3. Writes one result record for each of the first ``K`` ranked keys, in rank
   order with rank 1 first, and then one report-end record.
4. Clears slot ``(c-P+1) mod 8`` in every cell of every bank.
5. Releases the slot of pane ``c+2``, which opens pane ``c+2`` for events.

A report of pane ``c`` therefore never lists a key whose report estimate is
below ``T``, and lists every key of the guarantee above whose estimate is
larger than that of the ``K``-th result. Reports leave in pane order. The
report-end record of pane ``c`` follows the results of pane ``c`` and comes
before any record of a later pane.

A probe is ordered against the updates of its bank. An update applied
before a probe is in the probe's estimates, and an update after it sees the
eviction and may admit the key again.

Incomplete reports
~~~~~~~~~~~~~~~~~~

A report-end record has the incomplete flag set when its pane was marked by
either of these:

* A refusal of an update of pane ``q`` marks the reports of panes ``q`` to
  ``q+P``.
* A write to ``THRESHOLD`` that lowers ``T`` marks the reports of every pane
  from the oldest pane whose report has not been handed over yet up to pane
  ``c+P``, where ``c`` is the current pane when the write takes effect. The
  oldest such pane is the pane handed over in that very cycle, else a
  closed pane waiting for its hand-over, else ``c``. A report whose
  hand-over is in the cycle of the write therefore uses the new ``T`` and is
  marked.

A report that is not marked incomplete lists every key of the guarantee
that ranks among its first ``K``. A skip-ahead, and an enable that starts a
new run, remove every mark. A report that is marked counts in
``INCOMPLETE_REPORTS``.

Report duration
~~~~~~~~~~~~~~~

With the output always ready, a report takes at most 4,096 cycles from the
hand-over to the release, with up to 128 candidates in the copy and at any
ingest load. A probe or a slot clear uses a bank cycle that the crossbar
leaves idle. When one has waited for such a cycle for two cycles, the bank
holds its crossbar grant in the third, so a saturated bank gives at most one
cycle in four to the report, and the clear of 512 cells takes at most 2,060
cycles. The clear is skipped when no cell holds data in that slot. A report
with an empty copy and a clear slot takes under 64 cycles.

Pane ``c+2`` opens only after the report of pane ``c``. The hand-over
follows a close within 80 cycles once the pane's last queued events have
been counted and any skip before it has finished. With events arriving in
time order at ``R`` milliseconds of event time per cycle, events of pane
``c+2`` never wait when
``(PANE_LEN - LATENESS) / R`` is at least 4,400 cycles (the report duration,
the close latency and the time to the hand-over).

Skip-ahead
~~~~~~~~~~

A skip-ahead (Gigha-TWA interface specification, section Windows) happens
only when no slot of any cell holds data. Every candidate table is then
empty, because the report that cleared the last slot with data evicted every
key whose keep estimate had fallen to zero. The skip writes one report-end
record with the skip flag set, the first pane skipped in its pane field, the
number of panes skipped in its panes-covered field, and zero results and
candidates. No probe or clear is done.

A skip holds no slot, so it does not hold back the close of the new current
pane. While the output stalls the skip's record, that pane can close, and
its hand-over waits until the skip has finished.

Drain
~~~~~

Writing ``CTRL.DRAIN`` while the engine is disabled first waits until no
record accepted before the disable is left inside the engine. A watermark is
inside until the effective watermark has been formed from it, so a close that
it causes is taken before the drain judges the slots. It then closes
panes ``c``, ``c+1``, ``c+2`` and so on, one at a time, each with its report,
where ``c`` is the current pane once a close pending at the request has been
taken. A pane is closed only while some slot of some cell holds data, judged
after the report before it has finished. Reports of empty panes are needed
too, because each clears an old slot. A drain therefore writes at most
``P+1`` reports, and none when no slot holds data. The report of a close
pending at the request is not one of them. When no slot holds data,
``STATUS.DRAIN_DONE`` rises and the engine is idle. An enable accepted while a drain runs (a resume, because
the engine is not idle) ends the drain after the report in progress, and
DRAIN_DONE stays low.

Output records
--------------

Every output beat is one 32-byte record. Unused bits are zero. Kind values
0x11 and 0x12 differ from every kind of Gigha-TWA, so one host parser can
read both streams.

The result record (kind 0x11):

========  ======================================================================
Bits      Field
========  ======================================================================
7:0       kind: 0x11
15:8      flags: bit 8 estimate saturated
23:16     rank, 1 for the largest estimate
31:24     ``P`` of the report
63:32     pane index ``c`` of the report
95:64     ad ID
130:96    report estimate (35 bits)
========  ======================================================================

The report-end record (kind 0x12):

========  ======================================================================
Bits      Field
========  ======================================================================
7:0       kind: 0x12
15:8      flags: bit 8 skip, bit 9 incomplete
23:16     number of result records written for the report
31:24     ``P``
63:32     pane index ``c`` of the report, or the first pane skipped
95:64     number of probed keys whose report estimate is at least ``T`` (can exceed ``K``)
127:96    number of panes covered: 1 for a report, the panes skipped for a skip
159:128   ``T`` taken at the hand-over (for a skip, ``T`` at the skip)
255:208   start time of pane ``c`` (or of the first pane skipped)
========  ======================================================================

The number of results written is the smaller of ``K`` and bits 95:64. The
number of panes covered saturates at 2^32 - 1, and pane indices are modulo
2^32. A drain near the top of the time range can close panes that start at
or past 2^48. Their start time, in bits 255:208 and in CUR_START, reads
2^48 - 1.

Registers
---------

The register port, address decoding, byte strobes, bits outside the fields,
SLVERR for unmapped addresses and 48-bit reads follow the Gigha-TWA
interface specification, section Registers.

============  ==================  ======  ==========  ================================================
Offset        Name                Access  Reset       Description
============  ==================  ======  ==========  ================================================
0x000         ID                  RO      0x47544848  engine identifier
0x004         VERSION             RO      0x00010001  major (31:16), minor (15:0)
0x008         PARAMS              RO      see below   built sizes
0x00C         PARAMS_1            RO      see below   built sizes
0x010         CTRL                RW      0           control bits, as Gigha-TWA
0x014         STATUS              RO      0x000000F0  state
0x020         PANE_LEN_LO         RW      0           pane length in ms, bits 31:0
0x024         PANE_LEN_HI         RW      0           bits 47:32 (15:0)
0x028         ORIGIN_LO           RW      0           start of pane 0 in ms, bits 31:0
0x02C         ORIGIN_HI           RW      0           bits 47:32 (15:0)
0x030         LATENESS_LO         RW      0           allowed lateness in ms, bits 31:0
0x034         LATENESS_HI         RW      0           bits 47:32 (15:0)
0x038         TICK_PERIOD         RW      0x1000      cycles per idle tick (15:0), 0 stops aging
0x03C         IDLE_TIMEOUT        RW      0x100       ticks to idle (11:0), 0 disables the timeout
0x040         SOURCE_ENABLE_0     RW      all ones    enable of sources 0 to 31
0x044         SOURCE_ENABLE_1     RW      all ones    enable of sources 32 to 63
0x048         PANES               RW      1           ``P``, panes per sliding window (2:0)
0x04C         WEIGHT_SEL          RW      3           bit 0 impressions, bit 1 clicks (1:0)
0x050         CUR_PANE            RO      0           current pane index
0x054         CUR_START_LO        RO      0           current pane start, bits 31:0
0x058         CUR_START_HI        RO      0           bits 47:32
0x05C         EFF_WM_LO           RO      0           effective watermark, bits 31:0
0x060         EFF_WM_HI           RO      0           bits 47:32
0x068         SOURCE_ACTIVE_0     RO      all ones    enabled and active sources 0 to 31
0x06C         SOURCE_ACTIVE_1     RO      all ones    enabled and active sources 32 to 63
0x070         THRESHOLD           RW      0x100       ``T``, 1 to 2^32-1
0x074         TOP_K               RW      32          ``K``, 1 to the largest ``K`` (5:0)
0x080+4l      QUEUE_PEAK_l        RO      0           lane ``l`` (0 to 3): byte ``b`` is the peak
                                                      occupancy of its queue for bank ``b``
0x100+8i      COUNTER_i_LO        RO      0           counter ``i``, bits 31:0
0x104+8i      COUNTER_i_HI        RO      0           counter ``i``, bits 47:32
============  ==================  ======  ==========  ================================================

PARAMS holds the number of ports (3:0), banks (7:4), sources (15:8), queue
depth (23:16) and sketch rows (31:24). PARAMS_1 holds the cells per row
(15:0), the candidates per bank (23:16) and the largest ``K`` (31:24).
The reset value of TOP_K is the largest ``K`` of the build.

CTRL and STATUS
~~~~~~~~~~~~~~~

CTRL has the bits of Gigha-TWA (ENABLE, DRAIN, CLEAR_COUNT, CLEAR_PEAK) with
the same rules, except that DRAIN works as in the Drain section above.

=====  =============  ===============================================================
Bits   Name           Description
=====  =============  ===============================================================
0      INIT_DONE      the sketch clear after reset has finished
1      ENABLED        CTRL.ENABLE
2      IDLE           both open panes open, no slot holds data, no record inside
3      DRAIN_DONE     the last drain has finished; cleared by an enable or a drain
5:4    PARITY0_STATE  0 open, 1 draining, 2 reporting, 3 clearing, for the pane of parity 0
7:6    PARITY1_STATE  same, for parity 1
10:8   REFUSE         reason of the last refused enable: 0 none, 1 length zero,
                      2 lateness not below length, 3 no source enabled, 4 overflow,
                      5 ``P`` outside 1 to 6, 6 weight select zero
11     REPORTING      a report or skip record is being handled
12     DATA           some slot of some cell holds data
=====  =============  ===============================================================

Writing ENABLE from 0 to 1 is refused with SLVERR for the reasons of
Gigha-TWA (section CTRL) with the pane length as the window length, and
also when ``P`` is outside 1 to 6 or ``WEIGHT_SEL`` is zero. REFUSE shows the
first reason in the order of the table. Bits 10:0 follow the rules of
Gigha-TWA (section STATUS), with the parity states read as its table states.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

The registers from PANE_LEN_LO to WEIGHT_SEL can be written only while the
engine is disabled and idle and the sketch clear has finished. A write at
any other time gets SLVERR and changes nothing.

THRESHOLD and TOP_K can be written at any time:

* A THRESHOLD write whose resulting value is zero gets SLVERR and changes
  nothing. Any other value is taken at once. Admissions decided after the
  write response use the new ``T``. An update that is inside the engine
  during the write may be judged against either value. A report uses the
  ``T`` of its hand-over, for ranking and for eviction. A lower value marks
  reports incomplete as stated above.
* A TOP_K write whose resulting value is outside 1 to the largest ``K`` of
  the build (32, in PARAMS_1) gets SLVERR and changes nothing. TOP_K is
  judged on the whole written word, so a write that sets a bit above 5 gets
  SLVERR. A new ``K`` applies from the next hand-over.

Counters
~~~~~~~~

===  ======================  ======================================================
i    Name                    Counts
===  ======================  ======================================================
0    RECORDS_PORT0           records accepted on port 0 (present or malformed halves)
1    RECORDS_PORT1           records accepted on port 1
2    EVENTS_IN               valid impression and click records
3    EVENTS_COUNTED          events that reached a bank (any weight)
4    EVENTS_LATE             late events, dropped
5    EVENTS_EARLY            early events, dropped
6    REJECT_VERSION          records with a bad version
7    REJECT_TYPE             records with a bad type
8    REJECT_RESERVED         records with a nonzero reserved byte
9    REJECT_KEEP             malformed TKEEP halves
10   WM_IGNORED              watermarks from a source out of range or disabled
11   WM_REGRESSED            watermarks lower than their source's stored value
12   WM_ACCEPTED             watermarks stored
13   PANES_CLOSED            panes closed (a skip counts once)
14   FORCE_CLOSES            closes caused by a force-close
15   SKIP_AHEADS             skip-aheads
16   BACKPRESSURE_PORT0      cycles with TVALID high and TREADY low on port 0
17   BACKPRESSURE_PORT1      same, port 1
18   ADMISSIONS              keys inserted into a candidate table
19   REFUSALS                updates refused by a full candidate table
20   EVICTIONS               keys evicted by a probe
21   REPORTS                 report-end records written (skips included)
22   RESULT_RECORDS          result records written
23   INCOMPLETE_REPORTS      report-end records with the incomplete flag
===  ======================  ======================================================

When the engine is idle, ``EVENTS_IN = EVENTS_COUNTED + EVENTS_LATE +
EVENTS_EARLY``, and the candidate tables hold ``ADMISSIONS - EVICTIONS``
keys, which is zero.

Errors
------

======================================================  ==================================================
Condition                                               Action
======================================================  ==================================================
Bad version, type, reserved bytes or TKEEP pattern      record rejected, counted per reason
Watermark from a disabled or unknown source             ignored, ``WM_IGNORED``
Watermark lower than the source's last                  ignored, ``WM_REGRESSED``
Late or early event                                     dropped, ``EVENTS_LATE`` or ``EVENTS_EARLY``
New candidate with a full table                         refused, ``REFUSALS``, reports marked incomplete
Slot counter at its maximum                             saturates, flag in the result record
Configuration write unless disabled and idle            SLVERR, no effect
THRESHOLD of zero, TOP_K outside 1 to the largest K     SLVERR, no effect
Enable with a refusal reason                            SLVERR, engine stays disabled, STATUS.REFUSE
Write to a read-only register, unmapped address         SLVERR
======================================================  ==================================================

Requests that meet
------------------

* Same key on several lanes in one cycle: the events are all counted, and
  may be admitted as one update.
* An update and a probe of the same key: ordered in the bank as stated in
  Reports.
* An update or probe and a slot clear: the clear of report ``c`` starts
  after the last probe of that report has entered its bank, and pane
  ``c+2``, the next report and every update that can read the slot come
  after the clear has finished. The only updates during the clear are of
  pane ``c+1``, whose slot and admission mask leave out the cleared slot.
* A THRESHOLD write in the cycle of a hand-over: the report uses the new
  value, and a lower value marks it incomplete.
* An enable while a drain runs: the drain ends, as stated in Drain.
* A THRESHOLD write and an admission in the same cycle: either value.
* A THRESHOLD or TOP_K write during a report: the report keeps the values
  of its hand-over.
* A counter increment and CTRL.CLEAR_COUNT, a configuration write and an
  enable, and a read and a write in the same cycle: as in Gigha-TWA.
* A record arriving in the cycle of a close, a force-close with a watermark
  close, and watermarks of one source on several lanes in one cycle: as in
  Gigha-TWA.
* A drain request while a close is pending: the drain waits for it and its
  report, and then closes panes from the pane that is current after it.

Fairness
--------

Each bank serves one queue head per cycle, except in a cycle that the bank
holds for a probe or clear. The spread bound of Gigha-TWA (records served to
two backlogged lanes differ by at most 4) holds over any interval. A queue
head is served within 8 cycles of becoming the head, not counting held
cycles, and within 11 cycles in all.

Reset
-----

A reset clears every control register, counter, queue, candidate table,
incomplete mark and pane state, and sets the registers to their reset
values. Slot contents are not cleared by the reset itself. After reset the
engine clears every slot of every cell (about 520 cycles), and
STATUS.INIT_DONE rises when it is done. No port accepts a transfer while
``i_rst_n`` is low. The register port accepts accesses from the first cycle
after reset. The ingest ports stay not ready until the clear has finished
and software enables the engine. The output stream has TVALID low during
reset and until the first record. The engine has one clock domain, so a
reset always covers all of it.

Observation points for verification
-----------------------------------

A testbench may read the signals of the Gigha-TWA interface specification,
section Observation points for verification, by the same hierarchical names
in ``gtw_hh_top``, and also:

==============================================  =================================================
Signal                                          Meaning
==============================================  =================================================
``hold[b]``                                     bank ``b`` holds its crossbar grant in this cycle
``g_bank[b].u_bank.o_cand_valid``               valid bits of the candidate table of bank ``b``
``report_done``                                 a report or skip has finished (one cycle)
``flush_start``                                 hand-over of a report or skip (one cycle)
==============================================  =================================================
