Distinct-user counter interface specification
=============================================

The distinct-user counter estimates, for every campaign and every tumbling
window of event time, how many different users produced its impressions and
clicks. It keeps one HyperLogLog sketch of 256 registers per campaign and
window. When a window closes, it writes one result record per campaign that
saw an event, with the estimate and the sketch's own summary values, and can
write the sketch registers as well, so that you can merge sketches across
windows or devices. It takes the event records of Gigha-TWA, in record
version 2, on two 512-bit AXI4-Stream ports and writes to its own 256-bit
AXI4-Stream output. Software configures and observes it through its own
AXI4-Lite registers.

The counter is a block of its own (``gtw_du_top``) and works without
Gigha-TWA and the heavy-hitter engine. It has one clock, ``i_clk``
(333 MHz), and one synchronous active-low reset, ``i_rst_n``. Every rule
below is stated for the full-size parameters unless a parameter is named.
Where a rule is the same as in the Gigha-TWA interface specification, this
document names that document's section and states only what differs.

Sizes
-----

==========================  ============  ===========  ==============================
Parameter                   Full size     Formal size  Symbol
==========================  ============  ===========  ==============================
Ports, lanes, banks         2, 4, 4       1, 2, 2
Queue depth                 8             2
Campaigns                   1,024         2            ``C``
Index bits                  8             4            ``p``, ``m = 2^p`` registers
Registers per RAM word      8             4
Words per bank and parity   8,192         4
Watermark sources           64            2
==========================  ============  ===========  ==============================

A register is 6 bits wide. The largest rank is ``R = 65 - p`` (57 at full
size).

Ports
-----

The output stream carries result, export and window-end records. TKEEP is
all ones and TLAST is high on every output beat.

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
``i_s_axil_awaddr``    in     12      AXI4-Lite write address
``i_s_axil_awvalid``   in     1       write address valid
``o_s_axil_awready``   out    1       write address ready
``i_s_axil_wdata``     in     32      write data
``i_s_axil_wstrb``     in     4       write byte strobes
``i_s_axil_wvalid``    in     1       write data valid
``o_s_axil_wready``    out    1       write data ready
``o_s_axil_bresp``     out    2       write response (0 OKAY, 2 SLVERR)
``o_s_axil_bvalid``    out    1       write response valid
``i_s_axil_bready``    in     1       write response ready
``i_s_axil_araddr``    in     12      read address
``i_s_axil_arvalid``   in     1       read address valid
``o_s_axil_arready``   out    1       read address ready
``o_s_axil_rdata``     out    32      read data
``o_s_axil_rresp``     out    2       read response (0 OKAY, 2 SLVERR)
``o_s_axil_rvalid``    out    1       read data valid
``i_s_axil_rready``    in     1       read data ready
=====================  =====  ======  ==============================================

Input records and checks
------------------------

Input records, TKEEP rules and the shared checks are those of the Gigha-TWA
interface specification, section Input records. TREADY follows section
Ingest flow control, with "table" and "flush" read as in section Windows
below and with the extra beats of a port given after the table of checks.
The counter uses these fields:

=============  =======  ========  ==========================================================
Field          Bytes    Bits      Use
=============  =======  ========  ==========================================================
version        0        7:0       1 or 2, only version 2 events are counted
type           1        15:8      1 impression, 2 click, 3 watermark
source ID      2-3      31:16     watermark source
event time     8-13     111:64    milliseconds, the window of the event
campaign       20-21    175:160   campaign number (version 2)
reserved       22-23    191:176   zero (version 2)
user ID        24-31    255:192   64-bit user (version 2)
=============  =======  ========  ==========================================================

The ad ID and cost fields are ignored. Every present record is checked in
the order of the table below, and counts under the first row that applies.
Only a record that passes every row is an event (counted in ``EVENTS_IN``)
and is classified against the windows.

====  ===============================================================  =================
Step  Condition                                                        Counter
====  ===============================================================  =================
1     TKEEP half malformed                                             ``REJECT_KEEP``
2     version neither 1 nor 2                                          ``REJECT_VERSION``
3     type not 1, 2 or 3                                               ``REJECT_TYPE``
4     nonzero byte 14 or 15, a nonzero byte 20 to 31 in version 1,     ``REJECT_RESERVED``
      or a nonzero byte 22 or 23 in version 2
5     watermark from a source of 64 or above, or a disabled source     ``WM_IGNORED``
6     watermark, otherwise                                             taken by the
                                                                       tracker (see
                                                                       Gigha-TWA,
                                                                       section Watermarks)
7     impression or click of version 1 (no user)                       ``NO_USER``
8     campaign number of 1,024 or more                                 ``CAMPAIGN_RANGE``
9     type not selected in ``TYPE_SEL``                                ``FILTERED``
10    late (before the current window), dropped                        ``EVENTS_LATE``
11    early (window ``w+3`` or later), dropped                         ``EVENTS_EARLY``
12    current, next or future window: counted                          ``EVENTS_COUNTED``
====  ===============================================================  =================

Rows 1 to 9 drop a record with no other effect: it neither force-closes a
window nor changes a watermark. Every record, watermarks included, passes
the five stages of the user hash before the classifier, so the close
latency of Gigha-TWA (section Close latency) grows by those stages. Each
stage also holds a record while the lane behind it waits, so a port of the
counter can take up to nine more beats after one of its lanes stops, not
four as in Gigha-TWA. A close
caused by the watermark rule happens within 232 cycles of the port
accepting the watermark record that completes it, and an event accepted
within 232 cycles before a close may be counted or dropped as late. Rows 10 to 12 are the window classes of
Gigha-TWA (section Windows). A future event (window ``w+2``) force-closes
window ``w`` and waits in its lane, as in Gigha-TWA. Late and early events
are dropped, and no correction record exists. ``EVENTS_COUNTED`` counts an
event when it reaches a register bank.

User hash and register placement
--------------------------------

The hash ``h`` of the 64-bit user ID ``u`` is computed with 64-bit wrapping
arithmetic and logical shifts::

    x = ~u + (u << 21)
    x = x ^ (x >> 24)
    x = x + (x << 3) + (x << 8)
    x = x ^ (x >> 14)
    x = x + (x << 2) + (x << 4)
    x = x ^ (x >> 28)
    x = x + (x << 31)
    x = x ^ (x >> 31)
    x = x + (x << 7) + (x << 26)
    h = x ^ (x >> 33)

The register index is ``j = h[63:64-p]`` (``h[63:56]``). The rank ``rho`` is
the number of leading zeros of the remaining ``64-p`` bits ``h[63-p:0]``
plus one, and is ``R`` (57) when those bits are all zero. For example, the
user ID 0 gives ``h = 0x181EAB2319C67A5C``, ``j = 24`` and ``rho = 4``, and
the user ID 0x123456789ABCDEF0 gives ``h = 0xD555341F7368454F``, ``j = 213``
and ``rho = 2``.

An event of campaign ``c`` updates register ``j`` of the sketch of ``c`` in
the event's window to the larger of its value and ``rho``. Registers start
at zero. Register ``j`` of campaign ``c`` is placed as follows:

==============  ======================  ========================================
Item            Full size               In general
==============  ======================  ========================================
bank            ``j[1:0]``              the low ``log2(banks)`` bits of ``j``
position        ``j[4:2]``              the next ``log2(registers per word)`` bits
word            ``c * 8 + j[7:5]``      ``c`` times the words per campaign, plus
                                        the remaining upper bits of ``j``
bits of word    ``6k+5`` to ``6k``      ``6k+5`` to ``6k`` for position ``k``
==============  ======================  ========================================

Each bank has one RAM per window parity, and window ``w`` uses parity
``w mod 2``. Because the bank comes from the user hash, campaigns of any
skew spread evenly over the banks, and only a hot user concentrates on one
bank. Events that carry the same campaign, index and rank in one cycle can
be merged into one update, which gives the same registers because the
update is a maximum.

Windows
-------

Windows, classification, the close rule, force-close, pending closes, close
latency, skip-ahead and drain follow the Gigha-TWA interface specification,
sections Windows, Close latency, Watermarks and CTRL, with "table" read as
"the registers of one parity" and "flush" as the walk described below. These
rules differ:

* A parity holds data from the first event of its window that reaches a
  register bank until the release at the end of that window's flush.
* The skip-ahead needs both parities open (no close pending and no flush
  running), both without data, and no event of either parity in a lane
  queue, the crossbar or a bank pipeline. An event that reaches the end of
  its lane during the skip cancels it. A skip therefore never starts while
  a flush owns a parity.
* A drain first waits until no record accepted before the disable is left
  in a port, the user hash, a lane, a queue, the crossbar or a bank, until
  the effective watermark has been formed from every watermark accepted
  before the disable, and until a pending close and every flush have ended.
  It then closes windows as in Gigha-TWA, and a record in the user hash
  counts as inside the counter.
* A window without data is closed and flushed like any other, and its flush
  writes only the window-end record.

Flush and estimate
------------------

When window ``w`` closes, window control hands its parity over once no event
of ``w`` is left inside the counter. This is the hand-over. If the parity
holds data, the counter walks campaigns 0 to ``C-1``. For each campaign it
reads the campaign's words of every bank (one word of each bank per cycle,
eight cycles per campaign), writes zero to each word after reading it, and
forms, over the campaign's ``m`` registers ``M[j]``:

* ``V``, the number of registers that are zero;
* ``Z``, the sum over all registers of ``2^(R - M[j])``, an exact integer
  below ``2^66`` (a zero register adds ``2^R``).

A campaign with ``V = m`` saw no event and writes no result record. For
every other campaign the estimate is formed exactly:

1. ``E = floor(A / Z)``, where ``A = round(alpha * m^2 * 2^R)`` and
   ``alpha = 0.7213 / (1 + 1.079 / m)``, rounded half up from the exact
   rational value. At full size ``A = 0x16FC16CE33D64D257D1`` (73 bits). At
   the formal size ``A = 0x159F956BC7F6E91B05``.
2. If ``V >= 1`` and ``E <= 5m/2`` (640), the estimate is ``LC[V]`` and
   flag bit 9 (linear counting) is set. ``LC[V] = round(m * ln(m / V))``,
   rounded half up, for ``V`` from 1 to ``m-1``. ``LC[1]`` is 1,420 and
   ``LC[255]`` is 1. No value lies within 0.004 of a tie, so any double
   precision logarithm gives the same table.
3. Otherwise, if ``E >= 2^32``, the estimate is ``2^32 - 1``, flag bit 8
   (saturated) is set and ``SATURATIONS`` counts it.
4. Otherwise the estimate is ``E``.

The estimate depends only on the record's own ``V`` and ``Z``. Because
registers are maxima, their values at the hand-over do not depend on the
order in which events were applied.

The output port is driven from one output register, with no further
output stage. When the walk has read and cleared every word and the
window-end record has left the port (TVALID and TREADY high), the parity is
released in the next cycle and opens for window ``w+2``. STATUS then shows
it open. An event of ``w+2`` that arrives before the release waits in its
lane. While TREADY stays low, the flush does not end.

Output records
--------------

Every output beat is one 32-byte record. Unused bits are zero. Kinds 0x21,
0x22 and 0x23 differ from every kind of Gigha-TWA and the heavy-hitter
engine, so one host parser can read all three streams.

The result record (kind 0x21):

========  ======================================================================
Bits      Field
========  ======================================================================
7:0       kind: 0x21
15:8      flags: bit 8 estimate saturated, bit 9 linear counting
31:16     campaign number
63:32     window index
95:64     estimate
104:96    ``V``
193:128   ``Z``
255:208   start time of the window
========  ======================================================================

The export record (kind 0x23) carries 37 registers of one campaign. A
campaign has ``ceil(m / 37)`` export records (7 at full size, 1 at the
formal size). Beat ``b`` of campaign ``c`` carries registers ``37b`` to
``37b + 36``, register ``37b + i`` in bits ``32 + 6i + 5`` to ``32 + 6i``,
and zeros for register numbers of ``m`` and above. At full size beat 6
carries registers 222 to 255.

========  ======================================================================
Bits      Field
========  ======================================================================
7:0       kind: 0x23
15:8      beat index ``b``
31:16     campaign number
253:32    registers
========  ======================================================================

The window-end record (kind 0x22):

========  ======================================================================
Bits      Field
========  ======================================================================
7:0       kind: 0x22
15:8      flags: bit 8 skip
63:32     window index, or the first window skipped
95:64     number of result records written for the window
127:96    number of windows covered: 1 for a close, the windows skipped for a skip
175:128   events counted in the window, summed over the banks
255:208   start time of the window, or of the first window skipped
========  ======================================================================

The number of windows covered saturates at 2^32 - 1, and window indices are
modulo 2^32.

Order of records
~~~~~~~~~~~~~~~~

Records of window ``w`` all come before any record of window ``w+1``. Within
the flush of window ``w``, write ``X(c)`` for the export records of campaign
``c`` in beat order and ``Y(c)`` for its result record (absent when
``V = m``). The result lag ``L`` is 8 at every size. The order is exact:

* With ``EXPORT`` clear: ``Y(0)``, ``Y(1)`` and so on to ``Y(C-1)``, then
  the window-end record.
* With ``EXPORT`` set: ``X(0)`` to ``X(L-1)``, then for each ``c`` from ``L``
  to ``C-1`` the records ``Y(c-L)`` and ``X(c)``, then the remaining results
  from ``Y(max(C-L, 0))`` to ``Y(C-1)``, then the window-end record. The
  result of campaign ``c`` therefore comes right after the export records of
  campaign ``c+L-1`` (seven campaigns later), or after the last export
  record of the window when ``c+L-1`` is ``C-1`` or more.

Every campaign is exported when ``EXPORT`` is set, including one without
events, whose registers are all zero. A window without data writes only its
window-end record, with no export records. A skip writes only its window-end
record, with the skip flag and zero result records and events.

A flush of a window without data is still a flush (``flush_scan`` is 1) and
releases its parity. STATUS.FLUSHING is high from the hand-over of a flush
or skip until its window-end record has left the port.

Flush duration
~~~~~~~~~~~~~~

With the output always ready, a flush takes at most 8,320 cycles (8,192 plus
128) from the hand-over to the release, at any ingest load and with
``EXPORT`` set or clear, because the walk has the RAM ports of the closed
parity to itself. A window without data takes under 32 cycles. Output
back-pressure stalls the walk, and no register is lost.

The flush of window ``w`` must finish before the first event of window
``w+2`` reaches its lane, or that event waits and stops its port. With
events arriving in time order at ``S`` milliseconds of event time per cycle,
this holds when ``(WINDOW_LEN - LATENESS) / S`` is at least 8,700 cycles.
This is the flush time, the close latency of 232 cycles, and up to 100
cycles from the close to the hand-over while the last queued events of the
window reach their banks (eight queued entries served within eight cycles
each, and the crossbar and bank pipelines).

Registers
---------

The register port, address decoding, byte strobes, bits outside the fields,
SLVERR for unmapped addresses and read-only registers, and 48-bit reads
follow the Gigha-TWA interface specification, section Registers.

============  ==================  ======  ==========  ================================================
Offset        Name                Access  Reset       Description
============  ==================  ======  ==========  ================================================
0x000         ID                  RO      0x47544455  counter identifier
0x004         VERSION             RO      0x00010000  major (31:16), minor (15:0)
0x008         PARAMS              RO      see below   built sizes
0x00C         PARAMS_1            RO      see below   built sizes
0x010         CTRL                RW      0           control bits, as Gigha-TWA
0x014         STATUS              RO      0x000000F0  state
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
0x048         TYPE_SEL            RW      3           bit 0 impressions, bit 1 clicks (1:0)
0x04C         EXPORT              RW      0           bit 0 writes export records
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
depth (23:16) and index bits ``p`` (31:24). PARAMS_1 holds the number of
campaigns (15:0) and the registers per RAM word (23:16). Bits of
SOURCE_ENABLE and SOURCE_ACTIVE above the built number of sources read zero
and ignore writes.

CTRL and STATUS
~~~~~~~~~~~~~~~

CTRL has the bits of Gigha-TWA (ENABLE, DRAIN, CLEAR_COUNT, CLEAR_PEAK)
with the same rules, except that DRAIN works as stated in Windows.

=====  =============  ===============================================================
Bits   Name           Description
=====  =============  ===============================================================
0      INIT_DONE      the register clear after reset has finished
1      ENABLED        CTRL.ENABLE
2      IDLE           both parities open and without data, and no record inside
3      DRAIN_DONE     the last drain has finished; cleared by an enable or a drain
5:4    PARITY0_STATE  0 open, 1 draining, 2 flushing, 3 clearing, for parity 0
7:6    PARITY1_STATE  same, for parity 1
10:8   REFUSE         reason of the last refused enable: 0 none, 1 length zero,
                      2 lateness not below length, 3 no source enabled, 4 overflow,
                      5 ``TYPE_SEL`` zero
11     FLUSHING       a flush or a skip record is being handled
12     DATA           some parity holds data
=====  =============  ===============================================================

Writing ENABLE from 0 to 1 is refused with SLVERR for the reasons of
Gigha-TWA (section CTRL), and also when ``TYPE_SEL`` is zero. REFUSE shows
the first reason in the order of the table. Bits 10:0 follow the rules of
Gigha-TWA (section STATUS), with the parity states read as its table states.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

The registers from WINDOW_LEN_LO to EXPORT can be written only while the
counter is disabled and idle and the register clear has finished. A write
at any other time gets SLVERR and changes nothing. The type select and the
export bit therefore never change during a window or a flush.

Counters
~~~~~~~~

===  ======================  ======================================================
i    Name                    Counts
===  ======================  ======================================================
0    RECORDS_PORT0           records accepted on port 0 (present or malformed halves)
1    RECORDS_PORT1           records accepted on port 1
2    EVENTS_IN               events that passed every check (steps 10 to 12)
3    EVENTS_COUNTED          events that reached a register bank
4    EVENTS_LATE             late events, dropped
5    EVENTS_EARLY            early events, dropped
6    REJECT_VERSION          records with a bad version
7    REJECT_TYPE             records with a bad type
8    REJECT_RESERVED         records with a nonzero reserved byte
9    REJECT_KEEP             malformed TKEEP halves
10   NO_USER                 impressions and clicks of version 1
11   CAMPAIGN_RANGE          events with a campaign number of 1,024 or more
12   FILTERED                events of a type not selected in ``TYPE_SEL``
13   WM_IGNORED              watermarks from a source out of range or disabled
14   WM_REGRESSED            watermarks lower than their source's stored value
15   WM_ACCEPTED             watermarks stored
16   WINDOWS_CLOSED          windows closed (a skip counts once)
17   FORCE_CLOSES            closes caused by a force-close
18   SKIP_AHEADS             skip-aheads
19   BACKPRESSURE_PORT0      cycles with TVALID high and TREADY low on port 0
20   BACKPRESSURE_PORT1      same, port 1
21   RESULT_RECORDS          result records written
22   EXPORT_BEATS            export records written
23   SATURATIONS             result records with the saturated flag
24   WINDOW_END_RECORDS      window-end records written (skips included)
===  ======================  ======================================================

A record counts in RESULT_RECORDS, EXPORT_BEATS, SATURATIONS or
WINDOW_END_RECORDS when it leaves the port. When the counter is idle the
counters satisfy::

    RECORDS_PORT0 + RECORDS_PORT1 = REJECT_KEEP + REJECT_VERSION + REJECT_TYPE
        + REJECT_RESERVED + WM_IGNORED + WM_REGRESSED + WM_ACCEPTED
        + NO_USER + CAMPAIGN_RANGE + FILTERED + EVENTS_IN
    EVENTS_IN = EVENTS_COUNTED + EVENTS_LATE + EVENTS_EARLY

and ``EVENTS_COUNTED`` equals the sum of the events fields of the window-end
records. CTRL.CLEAR_COUNT clears the counters of this table and not the
banks' event counts of the open windows, which feed the window-end records,
so these equations hold over an interval only when no CLEAR_COUNT fell
inside one of its windows.

Errors
------

======================================================  ==================================================
Condition                                               Action
======================================================  ==================================================
Bad version, type, reserved bytes or TKEEP pattern      record rejected, counted per reason
Impression or click of version 1                        not counted, ``NO_USER``
Campaign number of 1,024 or more                        not counted, ``CAMPAIGN_RANGE``
Type not selected in ``TYPE_SEL``                       not counted, ``FILTERED``
Watermark from a disabled or unknown source             ignored, ``WM_IGNORED``
Watermark lower than the source's last                  ignored, ``WM_REGRESSED``
Late or early event                                     dropped, ``EVENTS_LATE`` or ``EVENTS_EARLY``
Estimate of ``2^32`` or more                            saturates, flag in the result record
Configuration write unless disabled and idle            SLVERR, no effect
Enable with a refusal reason                            SLVERR, counter stays disabled, STATUS.REFUSE
Write to a read-only register, unmapped address         SLVERR
======================================================  ==================================================

Requests that meet
------------------

* Events of one campaign, index and rank on several lanes in one cycle: all
  counted in ``EVENTS_COUNTED``, applied as one or several updates.
* Two updates of the same RAM word at any spacing: each sees the other, so
  the word holds the maximum of both.
* The walk and the updates: the walk owns the RAM ports of the closed
  parity, and updates use only the open parities, so they never meet.
* A record arriving in the cycle of a close, a force-close with a watermark
  close, watermarks of one source on several lanes in one cycle, a counter
  increment with CTRL.CLEAR_COUNT, a configuration write with an enable, a
  read with a write, and a drain request while a close is pending: as in
  Gigha-TWA (section Requests that meet).

Reset
-----

A reset clears every control register, counter, queue, event count and
window state, and sets the registers to their reset values. RAM contents
are not cleared by the reset itself. After reset every bank writes zero to
every word of both RAMs (8,192 cycles), and STATUS.INIT_DONE rises when
they are done. No port accepts a transfer while ``i_rst_n`` is low. The
register port accepts accesses from the first cycle after reset. The ingest
ports stay not ready until the clear has finished and software enables the
counter. The output stream has TVALID low during reset and until the first
record. The counter has one clock domain, so a reset always covers all of
it.

Observation points for verification
-----------------------------------

A testbench may read the signals of the Gigha-TWA interface specification,
section Observation points for verification, by the same hierarchical names
in ``gtw_du_top``, and also:

==============================================  =================================================
Signal                                          Meaning
==============================================  =================================================
``bounds.cur_index``                            index of the current window
``flush_start``                                 hand-over of a flush or skip (one cycle)
``flush_window``, ``flush_scan``                window of the hand-over, 1 for a flush and 0
                                                for a skip (valid with ``flush_start``)
``flush_done``                                  a flush or skip has finished (one cycle)
``g_bank[b].u_bank.o_has_data``                 parities of bank ``b`` holding data
==============================================  =================================================

A head entry has the layout of Gigha-TWA. Its key holds the update: rank
(5:0), register index (13:6) and campaign (23:14) at full size, with the
campaign from bit ``6 + p`` in general.
