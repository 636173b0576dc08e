Interface specification
=======================

Gigha-TWA counts ad events into tumbling windows. Event records arrive on two
512-bit AXI4-Stream ports, two records per beat. For every window the block
sums impressions, clicks and cost per ad ID, and when the window closes it
writes one result record per ad ID, followed by a window-end record, to a
256-bit AXI4-Stream output. Events that cannot be counted in their window
leave on the same output as correction records. Software configures and
observes the block through AXI4-Lite registers.

The block has one clock, ``i_clk`` (333 MHz), and one synchronous active-low
reset, ``i_rst_n``. Every rule below is stated for the full-size parameters
unless a parameter is named.

Ports
-----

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
``o_m_axis_tdata``     out    256     output TDATA, one record per beat
``o_m_axis_tkeep``     out    32      output TKEEP, always all ones
``o_m_axis_tlast``     out    1       output TLAST, high on every beat
``o_m_axis_tvalid``    out    1       output TVALID
``i_m_axis_tready``    in     1       output TREADY
``i_s_axil_awaddr``    in     12      write address
``i_s_axil_awvalid``   in     1       write address valid
``o_s_axil_awready``   out    1       write address ready
``i_s_axil_wdata``     in     32      write data
``i_s_axil_wstrb``     in     4       write byte strobes
``i_s_axil_wvalid``    in     1       write data valid
``o_s_axil_wready``    out    1       write data ready
``o_s_axil_bresp``     out    2       write response (OKAY or SLVERR)
``o_s_axil_bvalid``    out    1       write response valid
``i_s_axil_bready``    in     1       write response ready
``i_s_axil_araddr``    in     12      read address
``i_s_axil_arvalid``   in     1       read address valid
``o_s_axil_arready``   out    1       read address ready
``o_s_axil_rdata``     out    32      read data
``o_s_axil_rresp``     out    2       read response (OKAY or SLVERR)
``o_s_axil_rvalid``    out    1       read data valid
``i_s_axil_rready``    in     1       read data ready
=====================  =====  ======  ==============================================

Port ``p`` of the ingest arrays is bits ``[512p +: 512]`` of the packed TDATA
array (``[64p +: 64]`` of TKEEP). The AXI4-Lite port has no PROT signals.

Input records
-------------

Each ingest beat carries two 32-byte records: record 0 in bytes 0 to 31
(TDATA bits 255:0) and record 1 in bytes 32 to 63. A record is little endian,
so byte 0 of a record is its TDATA bits 7:0. Two record versions are
accepted, and they differ only in bytes 20 to 31.

=============  =======  ========  ==========================================================
Field          Bytes    Bits      Legal values
=============  =======  ========  ==========================================================
version        0        7:0       1 or 2
type           1        15:8      1 impression, 2 click, 3 watermark
source ID      2-3      31:16     any for events, below 64 and enabled for watermarks
ad ID          4-7      63:32     any (the key)
event time     8-13     111:64    milliseconds (for a watermark, the watermark)
reserved       14-15    127:112   zero
cost           16-19    159:128   micro-units, any
campaign       20-21    175:160   any in version 2, reserved (zero) in version 1
reserved       22-23    191:176   zero
user ID        24-31    255:192   any in version 2, reserved (zero) in version 1
=============  =======  ========  ==========================================================

A version 1 record keeps bytes 20 to 31 reserved. A version 2 record carries
a campaign number in bytes 20 and 21 and a 64-bit user ID in bytes 24 to 31.
Gigha-TWA ignores the campaign and the user ID, so a version 2 record is
counted like a version 1 record with the same other fields.

The cost of every impression and click is added to its ad ID's cost sum. The
cost field of a watermark record is ignored.

The TKEEP bits of a record half decide whether it is present. All 32 ones is a
present record, all zeros is an absent record, and any other pattern is a
malformed record, which is rejected. TLAST is ignored, because every record is
complete in itself. A beat with both halves absent is accepted and ignored.

A present record is rejected, and counted under the first reason that
applies, when its TKEEP half is malformed, its version is not 1 or 2, its
type is not 1, 2 or 3, or a reserved byte of its version is not zero. The
reserved bytes are 14, 15 and 20 to 31 in version 1, and 14, 15, 22 and 23
in version 2. A watermark whose source ID is
64 or above, or whose source is disabled in ``SOURCE_ENABLE``, is ignored and
counted in ``WM_IGNORED``.

Ingest flow control
-------------------

An ingest port accepts a beat when TVALID and TREADY are both high. TREADY is
low during reset, until the table clear after reset has finished, and while
the block is disabled. It is also low in the cycle in which BVALID of an
enable rises and in the next, whether the enable starts a new run or
resumes. When software disables the block, TREADY is low from the cycle after
BVALID of the disabling write rises, and every beat already accepted is
processed. Both records of a beat are taken together.

Inside an enabled block, TREADY falls when a lane cannot move. The causes
are a full lane-to-bank queue, a full watermark FIFO, an event for the next
window whose table is still being flushed, an event for window ``w+2`` waiting
for its force-close, and output back-pressure that reaches the flush. A port
can take up to four more beats after one of its lanes stops. Late and early
events and spills never stop a port.

The block takes at most one watermark per cycle over all lanes. A higher rate
fills the lanes' watermark FIFOs and stops the ports.

Key hash and banks
------------------

The key hash is the 32-bit finalizer below, applied to the ad ID ``k`` with
32-bit wrapping arithmetic::

    h = k ^ (k >> 16)
    h = h * 0x85EBCA6B
    h = h ^ (h >> 13)
    h = h * 0xC2B2AE35
    h = h ^ (h >> 16)

The bank is ``h[1:0]``. Bucket 0 is ``h[9:2]`` in sub-table 0 and bucket 1 is
``h[17:10]`` in sub-table 1. Each bank holds, for each of the two window
parities, two sub-tables of 256 buckets of 8 entries, so a window holds up to
16,384 keys across the four banks.

Windows
-------

Window ``w`` covers the event times ``[origin + w * length, origin + (w+1) *
length)``, where ``origin`` and ``length`` are the ``ORIGIN`` and
``WINDOW_LEN`` registers. The block keeps two windows open, the current
window ``w`` and the next window ``w+1``. Window ``w`` uses the table of
parity ``w mod 2``.

An event with time ``t`` is classified against the boundaries of the current
window ``w``:

=========  =====================================  ======================================
Class      Condition                              Outcome
=========  =====================================  ======================================
late       ``t < start(w)``                       late correction
current    ``start(w) <= t < start(w+1)``         counted in window ``w``
next       ``start(w+1) <= t < start(w+2)``       counted in window ``w+1``
future     ``start(w+2) <= t < start(w+3)``       force-closes ``w``, then counted in ``w+2``
early      ``t >= start(w+3)``                    early correction
=========  =====================================  ======================================

An event is classified when it leaves its lane, against the boundaries in
force in that cycle. An event that waits in its lane is classified again in
every cycle, so an event that was next when it arrived is counted as current
if a close happens while it waits.

The current window closes when one of these holds:

* The effective watermark (see below) is at least ``start(w+1) +
  lateness``, where ``lateness`` is the ``LATENESS`` register.
* An event for window ``w+2`` reaches the end of its lane (force-close).
* Software requests a drain while the block is disabled.

A close also needs the flush of the previous window to have finished. Until
then the close is pending, and a pending close takes effect in the cycle the
flush finishes. On a close, the current window becomes ``w+1`` at once, and
its table is handed to the flush scanner after every update for ``w`` still
inside the block has been applied. The flush writes one result record per
key of ``w``, then the window-end record of ``w``, and then releases the table
for window ``w+2``. An event for ``w+2`` that arrives before that release
waits in its lane.

A force-close names the window it closes. A request that arrives after its
window has already closed is ignored, so one future event closes at most one
window.

When the effective watermark has passed both open windows (it is at least
``start(w+2) + lateness``) and neither table holds data, the block skips
ahead instead of closing empty windows one at a time. It opens the window
that contains ``effective watermark - lateness`` as the new current window,
and writes one window-end record with the skip flag that covers every window
skipped. The skip takes about 60 cycles. An event that reaches its lane's end
during the skip makes the tables non-empty and cancels it, and the windows
then close one at a time under the close rule.

A skip is not a flush for the close rule, because it holds no table. While
the output stalls the skip's window-end record, the new current window can
close, and the hand-over of its table to the flush scanner waits until the
skip has finished.

Close latency
~~~~~~~~~~~~~

With no port stalled and the previous flush finished, a close caused by the
watermark rule happens within 224 cycles of the port accepting the watermark
record that completes it. For an event accepted within this bound before the
close, the order is free: it may be counted in its window or leave as a late
correction. In both cases the sum over results and corrections is exact.

Watermarks
----------

A watermark record reports that source ``s`` has seen every event up to its
event time. The block keeps the latest watermark of each of its 64 sources.

* A watermark lower than the stored value of its source is ignored and
  counted in ``WM_REGRESSED``. An equal or higher value is stored.
* A source is idle when it has sent no accepted watermark for ``IDLE_TIMEOUT``
  ticks. A tick is ``TICK_PERIOD`` cycles, counted only in cycles in which no
  ingest port is held. A port is held in a cycle in which its TVALID is high
  and its TREADY low, also while the block is disabled. An idle source is left
  out of the minimum. It rejoins with its next accepted watermark.
  ``IDLE_TIMEOUT`` zero disables the timeout.
* The effective watermark is the minimum over the enabled, active sources,
  and it never decreases. When no enabled source is active, it stays where it
  is.
* Enabling the block from idle makes every enabled source active at
  watermark zero and sets the effective watermark to zero, so windows wait
  until every enabled source has reported or timed out.
* The block is idle only once every watermark it has taken is in the
  effective watermark, and an enable from idle follows a disable, so such an
  enable never meets a watermark inside the block.

The block evaluates the minimum with a scan that visits one source per
cycle, 64 cycles a pass, and takes the pass minimum into the effective
watermark at the end of each pass. A watermark for a source that the current
pass has already read is folded into that pass. This can lower the pass
minimum, as when an idle source rejoins below the others, but cannot raise
it, because the pass holds the old value of that source. A raise of the
minimum then waits for the next pass. A change therefore reaches the
effective watermark within two passes, by 2 x 64 + 3 cycles after the
watermark leaves its watermark FIFO. Before that come the path from its
port to the FIFO and its wait in the FIFO behind the watermarks ahead of it.

Counting and spills
-------------------

Every event adds one to the impressions or clicks of its ad ID in its window
and adds its cost to the cost sum. Impressions and clicks are 32-bit counters
and cost is a 48-bit counter. Each saturates at its maximum, and a result
whose counter holds its maximum has the matching flag set.

The key of a new event is inserted into whichever of its two buckets holds
fewer keys, bucket 0 when they hold the same number. When both buckets are
full (8 keys each) the update spills. A spill leaves as a spill correction
with its counts, and the key is not inserted. Keys are never removed within a
window, so a key that spills once spills for the rest of its window. Several
events of one key can arrive together in one spill correction.

When several lanes send the same key in one cycle, the block may merge their
events into one update. Results are the same in every order.

Output records
--------------

Every output beat is one 32-byte record, and TLAST is high on every beat. The
kind field tells the record apart. Unused bits are zero.

Result, late, early and spill records share one layout:

========  ======================================================================
Bits      Field
========  ======================================================================
7:0       kind: 1 result, 3 late correction, 4 early correction, 5 spill correction
15:8      flags (results): bit 8 impressions saturated, bit 9 clicks saturated,
          bit 10 cost saturated
31:16     source ID (late and early corrections)
63:32     window index (results and spill corrections)
95:64     ad ID
127:96    impressions
159:128   clicks
207:160   cost
255:208   window start (results) or event time (late and early corrections)
========  ======================================================================

The window-end record (kind 2) has this layout:

========  ======================================================================
Bits      Field
========  ======================================================================
7:0       kind: 2
15:8      flags: bit 8 set when the record covers windows skipped without data
63:32     index of the first window covered
95:64     number of result records written for the window
127:96    events spilled from the window's table
159:128   number of windows covered (1 for a normal close)
255:208   start time of the first window covered
========  ======================================================================

The number of windows covered saturates at 2^32 - 1, and window indices are
modulo 2^32.

A late or early correction carries one event. The host must add it to the
window that contains its event time. A spill correction carries the summed
counts of one or more events of one key for the window it names. The sum of
the results and corrections for a window and ad ID equals the events of that
ad ID accepted for that window, unless events were dropped.

Order of records:

* The result records of one window come out in an order that is free,
  whatever banks, sub-tables and buckets hold their keys, followed by the
  window's window-end record. You must not rely on the order in which a flush
  visits the table.
* Results of window ``w`` all come before any result of window ``w+1``.
* Corrections are interleaved with results in any order, and a correction of
  a window may come after that window's window-end record.

While a flush is writing results, corrections get one output beat in eight
when they have a record waiting. While the correction ring is more than half
full, corrections go first.

Records pass through an output stage of two records before they reach the
port. A record that has entered the output stage stays in order and waits
there while TREADY is low.

Correction ring
---------------

Late events, early events and spills go through one ring of 1,024 entries.
Each of the eight sources of corrections (four lanes and four banks) delivers
at most one entry per cycle into its own two-entry staging buffer in front of
the ring. In every cycle the ring takes the oldest staged entry of each of up
to four sources, and no more entries than it has free. The sources take
turns, and the order in which they are served is free. The ring sends at most
one entry per cycle towards the output, and up to three entries can be on
their way from the ring to the output stage. Ingest never waits for the ring.

An entry is dropped when its staging buffer already holds two entries at the
start of the cycle in which it arrives. An entry that leaves the buffer in the
same cycle does not make room for it. A dropped entry is counted, in events,
in ``DROPPED_LATE`` (late and early events) or ``DROPPED_SPILL``.

While the ring has at least four free entries in every cycle and no more than
four sources deliver in any cycle, every staged entry moves into the ring in
the cycle after it arrives, so nothing is dropped. Late and early events alone
come from the four lanes. When the output is stalled, the ring fills first,
then the staging buffers, and the entries after that are dropped. With late
and early events only, the block then holds 1,037 corrections: 1,024 in the
ring, eight in the staging buffers of the lanes, three on their way to the
output stage and two in it.

Conservation
~~~~~~~~~~~~

When the block is idle the counters satisfy::

    EVENTS_IN = EVENTS_COUNTED + EVENTS_LATE + EVENTS_EARLY + EVENTS_SPILLED
    EVENTS_LATE + EVENTS_EARLY + EVENTS_SPILLED
              = EVENTS_CORRECTED + DROPPED_LATE + DROPPED_SPILL

and ``EVENTS_COUNTED`` equals the sum of impressions and clicks over the
result records (unless a counter saturated).

Fairness
--------

Each bank serves one queue head per cycle. For each bank, when two lanes
stay backlogged for that bank over an interval (their queue for the bank is
not empty in any cycle of it), the numbers of records served to them in the
interval differ by at most 4. A queue head is served within 8 cycles of
becoming the head.

Flush
-----

A close hands the table of the closed window to a flush, which writes the
window's result records and then its window-end record. The table passes
through the states of STATUS.TABLE0_STATE and STATUS.TABLE1_STATE, and the
output port shows only the records themselves:

==========================  ==========================================================
Point                       What you can observe
==========================  ==========================================================
Close of window ``w``       CUR_WINDOW and CUR_START show window ``w+1`` from the
                            cycle of the close, the table of parity ``w mod 2`` reads
                            draining (1), IDLE is low, and WINDOWS_CLOSED counts the
                            close.
Start of the flush          The table reads flushing (2) once no update of ``w`` is
                            left in the block. No port signal marks it. The first
                            result record follows.
End of the flush            The window-end record of ``w`` has entered the output
                            stage. The table reads open (0), and events of window
                            ``w+2`` are let in.
==========================  ==========================================================

The table of a window with no keys also passes through draining and
flushing, and its flush writes only the window-end record. When the table
reads open again, the window-end record of ``w`` has left the port or is one
of the next two records to leave it. While TREADY stays low, a flush ends
only if its window-end record still finds room in the output stage, so a
flush of two or more results does not end. A skip-ahead writes its
window-end record without changing the table states.

Flush duration
~~~~~~~~~~~~~~

A flush reads 2,048 buckets at one per cycle and writes one result record per
key. With the output always ready it takes at most ``max(2048, ceil(8 * K /
7)) + 64`` cycles for ``K`` keys, which is 18,789 cycles for a full table. A
window with no keys takes about 20 cycles.

The flush of window ``w`` must finish before the first event of window
``w+2`` reaches its lane, or that event waits and stops its port. With events
arriving in time order at ``R`` milliseconds of event time per cycle, this
holds when ``(WINDOW_LEN - LATENESS) / R`` is at least the flush time plus
the close latency, for example ``WINDOW_LEN - LATENESS`` of at least 19,100
cycles of event time for a full table.

Registers
---------

Registers are 32 bits wide at word-aligned addresses. The low two address
bits are ignored. Byte strobes select which bytes a write changes. Bits
outside a register's fields read zero and ignore writes. A write or read to
an address not in the map gets SLVERR, and such a read returns zero.

============  ==================  ======  ==========  ================================================
Offset        Name                Access  Reset       Description
============  ==================  ======  ==========  ================================================
0x000         ID                  RO      0x47545741  block identifier
0x004         VERSION             RO      0x00010001  major (31:16), minor (15:0)
0x008         PARAMS              RO      see below   built sizes
0x010         CTRL                RW      0           control bits
0x014         STATUS              RO      0x000000F0  state (tables clearing)
0x020         WINDOW_LEN_LO       RW      0           window length in ms, bits 31:0
0x024         WINDOW_LEN_HI       RW      0           bits 47:32 (15:0)
0x028         ORIGIN_LO           RW      0           start of window 0 in ms, bits 31:0
0x02C         ORIGIN_HI           RW      0           bits 47:32 (15:0)
0x030         LATENESS_LO         RW      0           allowed lateness in ms, bits 31:0
0x034         LATENESS_HI         RW      0           bits 47:32 (15:0)
0x038         TICK_PERIOD         RW      0x1000      cycles per idle tick (15:0), 0 stops aging
0x03C         IDLE_TIMEOUT        RW      0x100       ticks to idle (11:0), 0 disables the timeout
0x040         SOURCE_ENABLE_0     RW      all ones    enable of sources 0 to 31
0x044         SOURCE_ENABLE_1     RW      all ones    enable of sources 32 to 63
0x050         CUR_WINDOW          RO      0           current window index
0x054         CUR_START_LO        RO      0           current window start, bits 31:0
0x058         CUR_START_HI        RO      0           bits 47:32
0x05C         EFF_WM_LO           RO      0           effective watermark, bits 31:0
0x060         EFF_WM_HI           RO      0           bits 47:32
0x068         SOURCE_ACTIVE_0     RO      all ones    enabled and active sources 0 to 31
0x06C         SOURCE_ACTIVE_1     RO      all ones    enabled and active sources 32 to 63
0x080+4l      QUEUE_PEAK_l        RO      0           lane ``l`` (0 to 3): byte ``b`` is the peak
                                                      occupancy of its queue for bank ``b``
0x100+8i      COUNTER_i_LO        RO      0           counter ``i``, bits 31:0
0x104+8i      COUNTER_i_HI        RO      0           counter ``i``, bits 47:32
============  ==================  ======  ==========  ================================================

PARAMS holds the number of ports (3:0), banks (7:4), sources (15:8), queue
depth (23:16) and ways per bucket (31:24). Bits of SOURCE_ENABLE and
SOURCE_ACTIVE above the built number of sources read zero and ignore writes.

CTRL
~~~~

=====  =============  ======  ===============================================================
Bit    Name           Access  Description
=====  =============  ======  ===============================================================
0      ENABLE         RW      1 enables ingest and window processing
1      DRAIN          W1      closes and flushes windows until none holds data; reads 0
2      CLEAR_COUNT    W1      clears every counter; reads 0
3      CLEAR_PEAK     W1      clears every QUEUE_PEAK byte; reads 0
=====  =============  ======  ===============================================================

Writing ENABLE from 0 to 1 is refused with SLVERR, leaving the block
disabled, when the window length is zero, the lateness is not below the
window length, no source is enabled, or ``origin + 4 * length`` does not fit
in 48 bits. The block keeps boundaries up to four window lengths ahead of the
current start, so event times and watermarks must stay below ``2^48 - 4 *
length``. STATUS.REFUSE shows the first reason that applies, in the order of
the REFUSE field. A refused CTRL write changes nothing, its other bits
included.

When the block is idle, an accepted enable starts a new run: window 0 starts
at ``origin``, every enabled source is active at watermark zero and the
effective watermark is zero. The ingest ports become ready within 8 cycles
of BVALID of the enable. When the block is not idle, an accepted enable
resumes with the kept windows and watermarks.

Writing ENABLE from 1 to 0 stops ingest at a beat boundary. The records
already accepted, watermarks included, are still processed, and the
watermark rules and the idle timeout keep running, so windows can still
close and skip ahead. A pending close and a running flush still complete.

A write with DRAIN set is refused with SLVERR when the block is enabled or the
same write sets ENABLE. Otherwise the block first waits until no record
accepted before the disable is left in a port, lane, queue, the crossbar or a
bank, until the effective watermark has been formed from every watermark
accepted before the disable, and until a pending close and every flush have
ended. A close that such a watermark causes therefore comes first. Then, while
the current or the next window holds data, it closes the current window and
waits for the flush of that close and for the records still on their way to
a table. Records that the close releases, such as events that waited in a
lane for a table, count among them. When neither the current nor the next window holds
data and the output has taken every record of the block, corrections
included, the block sets STATUS.DRAIN_DONE and is idle. An enable accepted
while a drain runs resumes and ends the drain, and DRAIN_DONE stays low. The
drain waits for watermarks already taken, not for source timeouts, so a
timeout that falls due after DRAIN_DONE can still close or skip a window.

STATUS
~~~~~~

=====  =============  ===============================================================
Bits   Name           Description
=====  =============  ===============================================================
0      INIT_DONE      the table clear after reset has finished
1      ENABLED        CTRL.ENABLE
2      IDLE           both tables empty and open, and no record inside the block
3      DRAIN_DONE     the last drain has finished; cleared by an enable or a drain
5:4    TABLE0_STATE   0 open, 1 draining, 2 flushing, 3 clearing
7:6    TABLE1_STATE   same, for parity 1
10:8   REFUSE         reason of the last refused enable: 0 none, 1 length zero,
                      2 lateness not below length, 3 no source enabled, 4 overflow
=====  =============  ===============================================================

A record is inside the block from its acceptance until the output has taken
it, so IDLE stays low while a result or correction waits in the correction
ring, its staging buffers or the output stage. A watermark is inside until
the effective watermark has been formed from it. A record that the block
rejects or drops, and a watermark that is ignored or regressed, leave the
block where they are dropped. REFUSE clears on an
accepted enable. After reset, INIT_DONE, IDLE and both table states change
in the same cycle, so no read shows INIT_DONE with a clearing table.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

The registers from WINDOW_LEN_LO to SOURCE_ENABLE_1 can be written only while
the block is disabled and idle and the table clear has finished. A write at
any other time gets SLVERR and changes nothing. A write to a read-only
register gets SLVERR.

48-bit values
~~~~~~~~~~~~~

Reading the low word of a counter, CUR_START or EFF_WM latches the high word
of the same value, and reading the high word returns the latched value. You
must read the low word first, and no other low word in between. Counters
wrap at 2^48.

Counters
~~~~~~~~

===  ======================  ======================================================
i    Name                    Counts
===  ======================  ======================================================
0    RECORDS_PORT0           records accepted on port 0 (present or malformed halves)
1    RECORDS_PORT1           records accepted on port 1
2    EVENTS_IN               valid impression and click records
3    EVENTS_COUNTED          events applied to a table
4    EVENTS_LATE             late events
5    EVENTS_EARLY            early events
6    EVENTS_SPILLED          events in spilled updates
7    EVENTS_CORRECTED        events in correction records written to the output
8    DROPPED_LATE            late and early events dropped at the ring
9    DROPPED_SPILL           spilled events dropped at the ring
10   REJECT_VERSION          records with a bad version
11   REJECT_TYPE             records with a bad type
12   REJECT_RESERVED         records with a nonzero reserved byte
13   REJECT_KEEP             malformed TKEEP halves
14   WM_IGNORED              watermarks from a source out of range or disabled
15   WM_REGRESSED            watermarks lower than their source's stored value
16   WM_ACCEPTED             watermarks stored
17   WINDOWS_CLOSED          windows closed (a skip counts once)
18   FORCE_CLOSES            closes caused by a force-close
19   SKIP_AHEADS             skip-aheads
20   BACKPRESSURE_PORT0      cycles with TVALID high and TREADY low on port 0
21   BACKPRESSURE_PORT1      same, port 1
22   RESULT_RECORDS          result records written
23   CORRECTION_RECORDS      correction records written
===  ======================  ======================================================

RESULT_RECORDS and CORRECTION_RECORDS count a record, and EVENTS_CORRECTED
its events, when it enters the output stage, so while TREADY is low they can
be up to two records ahead of the records that have left the port.

Requests that meet
------------------

* Same key on several lanes in one cycle: the events are all counted, merged
  or in any order.
* Watermarks of one source on several lanes in one cycle: taken in a free
  order, so a lower one may count in WM_REGRESSED. The source keeps the
  highest.
* A counter increment and CTRL.CLEAR_COUNT in the same cycle: the counter
  takes the value of that cycle's increment, so no event is lost.
* A configuration write and an enable: the register port handles one write
  at a time in order of arrival, so the later one sees the result of the
  earlier. A configuration write after the enable gets SLVERR.
* An AXI4-Lite read and write that complete in the same cycle: the read
  returns the value before the write.
* Results of one window among themselves, and results and corrections:
  order free, as above.
* An entry for the correction ring that arrives at a full staging buffer in
  the cycle an entry leaves it: dropped, as above.
* A record arriving in the cycle of a close: it is classified against the
  boundaries before the close, so a current event is counted in the closing
  window. From the next cycle on, the same event time is late.
* A force-close and a watermark close in the same cycle: one close, counted
  once in WINDOWS_CLOSED and not in FORCE_CLOSES.
* A drain request while a close is pending: the drain waits for it and for
  the records it releases, and then judges the windows as they are then.

Reset
-----

A reset clears every control register, counter, queue, staging buffer and
window state, and sets the registers to their reset values. Table contents
are not cleared by the reset itself. After reset every source is active at
watermark zero. After reset the block clears both tables
(about 260 cycles), and STATUS.INIT_DONE rises when it is done. No port
accepts a transfer while ``i_rst_n`` is low. The register port accepts
accesses from the first cycle after reset. The ingest ports stay not ready
until the table clear has finished and software enables the block. The output
stream has TVALID low during reset and until the first record. The block has
one clock domain, so a reset always covers all of it.

Observation points for verification
-----------------------------------

Fairness is measured inside the block. A testbench may read these signals by
hierarchical name in ``gtw_top``:

==============================================  =================================================
Signal                                          Meaning
==============================================  =================================================
``g_lane[l].u_queues.o_head_valid[b]``          lane ``l`` is backlogged for bank ``b``
``g_lane[l].u_queues.o_head[b]``                its head entry (``impressions + clicks`` records)
``u_xbar.o_pop[l][b]``                          the head is served in this cycle
``g_lane[l].u_queues.o_occupancy[b]``           queue occupancy
==============================================  =================================================

A head entry is 86 bits: key (85:54), parity (53), bucket 1 (52:45), bucket 0
(44:37), impressions (36:35), clicks (34:33) and cost (32:0).
