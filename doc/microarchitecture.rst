Microarchitecture
=================

This document describes the units of Gigha-TWA and the contracts between
them. What is visible at the block's ports and registers is specified in the
interface specification, which takes precedence. Port names below are those
of ``rtl/gtw_top.sv``, and shared types come from ``rtl/gtw_pkg.sv``.

Data path
---------

Each ingest port feeds two lanes. Lane ``l`` takes record half ``l % 2`` of
port ``l / 2``. A lane checks and classifies one record per cycle, hashes
the key and queues the record for one of the counter banks. The crossbar
grants each bank one queue head per cycle, and the bank performs one
read-modify-write per cycle. Window control owns the boundaries and the two
parity tables, and hands a closed table to the flush scanner. Late and early
events and spilled updates travel through the side ring. The output merger
shares the 256-bit stream between flush records and corrections.

Every unit uses ``i_clk`` and the synchronous active-low ``i_rst_n``. All
control state is reset. RAM contents are not, so the flush scanner clears
both tables after reset before ingest opens.

Port ingest (``gtw_port_rx``)
-----------------------------

The port is an AXI4-Stream slave with a registered TREADY and a two-beat skid
buffer. TREADY is driven only while ``i_accept`` is high, and falls one cycle
after ``i_accept`` falls, so a disable stops the port at a beat boundary.
Beats already in the skid buffer are still delivered.

The head beat is split into two record halves. A half whose TKEEP bits are
all ones is present, all zeros is absent, and any other pattern is present
with ``o_rec_keep_err`` set. The beat leaves the skid buffer in the cycle in
which every present half has ``i_rec_ready`` high. In that cycle
``o_rec_push[h]`` is high for each present half, and the lane must take the
record. A beat with both halves absent leaves at once. ``i_rec_ready`` must
not depend on ``o_rec_push``.

``o_records`` counts the halves pushed in the cycle, ``o_backpressure`` is
TVALID and not TREADY, and ``o_busy`` is high while the skid buffer holds a
beat.

Lane classifier (``gtw_lane_classifier``)
------------------------------------------

The classifier is a three-stage pipeline with a stall that runs back from the
last stage. Stage 1 decodes and checks the record and starts the hash. A
rejected record is dropped there with one counter pulse, reasons checked in
the order TKEEP, version, type, reserved bytes. The version and reserved-byte
checks are ``gtw_pkg::record_version_ok`` and ``gtw_pkg::record_reserved_ok``,
which accept versions 1 and 2, each with its own reserved bytes. A watermark
whose source is not below ``NUM_SOURCES`` or is disabled in
``i_source_enable`` is dropped there too (``o_cnt_wm_ignored``). Stage 2
continues the hash, and stage 3 is the last stage, the enqueue point.

The exclusion input ``i_rec_exclude`` is sampled with ``i_rec_push`` and has
at most one bit set (``EXCLUDE_NO_USER``, ``EXCLUDE_CAMPAIGN`` or
``EXCLUDE_FILTERED``). It lets a stage in front of the classifier keep a
valid event out of the count. An impression or click that passes every check
and has an exclusion bit set is dropped at stage 1 like a reject, and
``o_cnt_excluded`` pulses with the same bit. The record causes no
force-close, enqueue or ``o_cnt_events_in`` pulse. A rejected record counts
only under its reject reason, and a watermark ignores the input. Gigha-TWA
and the heavy-hitter engine tie the input to zero and leave
``o_cnt_excluded`` open.

The hash is ``gtw_pkg::key_hash`` in three steps (``hash_step0`` to
``hash_step2``), one per stage. The bank is ``hash[BANK_BITS-1:0]``, bucket 0
is ``hash[HASH_BUCKET0_LSB +: 8]`` and bucket 1 is
``hash[HASH_BUCKET1_LSB +: 8]``. A bank with fewer than 256 buckets uses the
low bits of each bucket field.

============================  =======  =============================================
Parameter                     Default  Use
============================  =======  =============================================
``NUM_BANKS``                 4        banks, a power of two
``NUM_SOURCES``               64       watermark sources
``WM_FIFO_DEPTH``             12       entries of the watermark FIFO
``BANK_FROM_KEY``             0        take the bank from the key instead of the hash
``BANK_KEY_LSB``              0        lowest key bit of the bank when ``BANK_FROM_KEY`` is set
============================  =======  =============================================

With ``BANK_FROM_KEY`` set, ``o_enq_bank`` is ``key[BANK_KEY_LSB +:
BANK_BITS]``. The bucket fields of the queue entry still come from the hash
and carry no meaning for a block that uses this mode.

In the last stage, in every cycle in which it holds a record, the class is
taken against the live ``i_bounds``:

============  ==========================================  =====================
Class         Event time ``t``                            Action
============  ==========================================  =====================
late          ``t < cur_start``                           side ring, kind late
current       ``cur_start <= t < next_start``             enqueue, parity ``cur_index[0]``
next          ``next_start <= t < next_end``              enqueue, parity ``!cur_index[0]``, held while ``i_table_open`` of that parity is low
future        ``next_end <= t < far_end``                 held, ``o_force_req`` with ``o_force_window = cur_index``
early         ``far_end <= t``                            side ring, kind early
============  ==========================================  =====================

A watermark record waits in the last stage until the 12-entry watermark FIFO
has room. While ``i_freeze`` is high, no event leaves the last stage. An
enqueue fires when ``o_enq_valid`` and ``i_enq_ready[o_enq_bank]`` are both
high. A side-ring push never waits. ``o_cnt_events_in`` pulses when an event
leaves the last stage, together with ``o_cnt_late`` or ``o_cnt_early`` when
it goes to the side ring. A side entry for an event carries the source, the
key, one impression or one click, the cost and the event time in ``stamp``.

Lane queues (``gtw_lane_queues``)
---------------------------------

Each lane has one FIFO of ``QUEUE_DEPTH`` entries per bank, in flops. The
queues do not use the shared FIFO, because a combine writes into the tail
slot.
``o_enq_ready[b]`` is low when queue ``b`` is full, judged from the
registered occupancy without credit for a pop in the same cycle.

An enqueue is added into the tail entry of queue ``b`` instead of taking a
new entry when all of these hold: the lane's previous enqueue also went to
queue ``b``, the queue holds two or more entries, the tail holds exactly one
record, and the tail has the same key and parity. An entry therefore holds
one or two records. ``o_head`` and ``o_head_valid`` present each queue's
head, and ``i_pop[b]`` removes it. ``o_parity_busy[p]`` is high while any
entry of parity ``p`` is queued. ``o_occupancy`` is the registered
occupancy of each queue.

Bank crossbar (``gtw_bank_xbar``)
---------------------------------

For each bank the crossbar keeps a service count per lane, in records, as a
small wrapping counter, and the age of each queue head in cycles (saturating).
A lane is backlogged for a bank while its queue head is valid. Each cycle,
among backlogged lanes, the grant goes to the lane with the smallest service
count, then to the oldest head, then to the lowest lane number. Every other
backlogged head with the same key and parity is merged into the same update
when its lane's service count equals the granted lane's. Every served lane,
granted or merged, has its count raised by the records it was served. A lane
that is not backlogged has its count raised to the smallest count among
backlogged lanes, so a lane cannot bank credit while idle.

With these rules the service counts of backlogged lanes never differ by more
than two, so the records served by two continuously backlogged lanes never
differ by more than four over any interval, and no head waits more than six
grants. The bound stated in the interface specification is eight cycles.

The granted update is registered: ``o_upd_valid``, ``o_upd_tag`` (key, parity
and buckets of the granted head), ``o_upd_mask`` (the served lanes) and
``o_upd_counts`` (each served lane's counts, zero for the others). The bank
sums the counts in its first stage. ``o_parity_busy`` reports the output
register.

Counter bank (``gtw_counter_bank``)
-----------------------------------

For each parity the bank has two sub-tables of ``BUCKETS`` buckets of
``WAYS`` ways, 256 buckets of eight ways at full size. Four-way buckets in
the same bits (512 per sub-table) spill about 3 keys in 1,000 at 12,288 keys
per window, far above the spill target, while eight-way buckets spilled none
in the same runs. Each sub-table of each parity is one ``gtw_ram_1r1w`` of
``BUCKETS`` words, and a word is a whole bucket: ``WAYS`` entries of
``table_entry_t`` side by side, way 0 in the low bits. An entry holds the key,
impressions, clicks and cost, 144 bits, so a full-size bucket is 1,152 bits.
There is no stored valid bit. An entry is created only by an update that
carries at least one impression or click, and the counters saturate, so a
way is in use exactly when its impression or click count is nonzero. A
cleared word (all zeros) is a bucket with every way free.

An update reads bucket 0 in sub-table 0 and bucket 1 in sub-table 1 of its
parity, compares the key with every way in use, and then either updates the
hit way, inserts into a free way of the bucket with fewer ways in use (ties to
sub-table 0, lowest free way first), or spills when both buckets are full.
Counters saturate at their maximum. Updates to the same bucket can arrive at
any spacing, and the bank forwards every write that its RAM read cannot see,
matching on parity, sub-table and bucket. No stage holds key compare, way
select and a counter add in series.

The update writes one way through the RAM's per-way write enable, and the
other ways of the word keep their contents. The flush clear and the reset
sweep write the whole word to zero. A read in the same cycle as a write to
the same word returns the word as it was before that write, in every way,
which the forwarding below covers.

The pipeline has five stages, counted from the crossbar's output register
(S0), which also issues the RAM reads and sums the lane counts. S1 receives
the RAM data, merges the writes that the read could not see (the write at the
read's own clock edge and the write in S4), compares the key with every way
and picks the hit way's counts. S2 merges the S4 write and the way and key
chosen by the update one ahead, and chooses between hit, insert and spill. S3
adds with saturation. Each merge takes the newer write last: in S1 the S4
write overrides the write at the read's own edge, and in S2 the choice of
the update in S3 overrides the S4 write. S4 holds the write. An update therefore reaches its
RAM write four cycles after S0. Each served lane carries one or two records,
so a merged update carries at most eight events.

The count stage adds a registered base and a registered increment, with no
choice in front of the adder. S2 forms both. When the update one ahead (in
S3) writes the same way, its result is not ready yet, so S2 takes that
update's own base, or the S4 result when that update itself followed the
one in S4, and adds that update's own increment to its own. When only the
update in S4 wrote the same way, S2 takes the S4 result as the base. The
increment therefore covers at most two updates (16 events and a 36-bit
cost), because it adds only the raw increment of the update one ahead.
Saturation gives the same result as two saturating adds in turn, because
every increment is nonnegative.

A spill leaves on ``o_spill_valid`` with the key, parity and merged counts.
``o_cnt_counted`` gives the events applied to the table in a cycle and
``o_cnt_spilled`` the events spilled. ``o_live_count[p]`` counts entries in use
of parity ``p`` and ``o_spill_events[p]`` the events spilled from it, and both
return to zero on ``i_release[p]``. ``o_parity_busy[p]`` is high while any
pipeline stage holds an update of parity ``p``, up to and including its RAM
write.

The flush port works on the parity that window control has handed over
(``i_flush_owns``). ``i_fl_rd_en`` reads all ways of bucket ``i_fl_bucket`` of
sub-table ``i_fl_sub`` of parity ``i_fl_parity``, and the data comes back on
``o_fl_rd_data`` with ``o_fl_rd_valid`` one cycle later. ``i_fl_clear`` writes
every way of the same bucket to zero in the same cycle, and the read still
returns the old contents. ``i_fl_init`` writes every way of bucket
``i_fl_bucket`` to zero in both sub-tables of both parities. The update path
never writes a parity that it does not own, which is asserted.

Watermark tracker (``gtw_wm_tracker``)
--------------------------------------

The tracker pops at most one watermark per cycle from the lane FIFOs,
round-robin. It keeps the latest watermark, an active bit and an age per
source. A watermark lower than the stored one is ignored and counted. Any
other watermark is stored, and the source becomes active with age zero. A
tick counter of ``i_tick_period`` cycles holds while ``i_stall`` is high, and
each tick ages every source. A source whose age reaches ``i_idle_timeout`` is
inactive, and a timeout of zero disables aging.

The scan visits one source per cycle and keeps the running minimum over
enabled, active sources. A watermark stored to a source that the current pass
has already visited is folded into the running minimum. At the end of a pass
that found an active source, ``o_eff_wm`` becomes the larger of its old value
and the pass minimum. Reset and ``i_restart`` make every source active at
zero, clear the effective watermark and restart the pass. Nothing is popped
during ``i_restart``. A watermark popped in the cycle before it stays in the
pick register through the restart and is judged against the cleared table in
the next cycle, so every watermark popped is counted once.

A watermark popped in cycle ``P`` is reflected in ``o_eff_wm`` by cycle
``P + 2 * NUM_SOURCES + 3``. Two passes are needed at worst, because a pass
that has already read the source holding the minimum keeps its old value.
Under round-robin an entry waits at most about four cycles per entry ahead of
it in its lane FIFO.

``o_busy`` is high while a lane FIFO holds a watermark, one is in the pick
register, or a stored watermark has not yet reached ``o_eff_wm``. A watermark
stored before the scan reads its source is read by the current pass. One
stored in the cycle in which the scan reads its source, or after, waits for
the next pass. Two flags follow these two cases and clear at the read of the
last source, whether or not that pass found an active source, and a
three-stage shift follows the pass result from there. ``o_busy`` therefore
falls in the cycle after the one in which ``o_eff_wm`` has been formed from
every watermark taken, when window control's registered compares already
hold the new value. A watermark that is ignored or regressed leaves the
tracker when it is judged.

Window control (``gtw_window_ctrl``)
------------------------------------

Window control holds the current window index, the four boundaries, the close
threshold ``next_start + lateness`` and the state of each parity table
(``table_state_e``). After reset both tables are clearing, and they open
together in the cycle after ``i_init_done`` rises. ``o_init_done`` is high
while no table is clearing. Each register block shows it as
STATUS.INIT_DONE and uses it to admit configuration writes, so INIT_DONE,
the table states and IDLE change in the same cycle after reset.
``o_ingest_open`` is high while the block is enabled, the
clear has finished and no boundary load is in progress. It is low in every
cycle with ``i_enable_set``, because the boundaries still read as valid in
that cycle and an enable from idle starts to reload them only in the next.

A close of the current window needs the other table to be open, and is
otherwise pending. Its causes are the watermark rule (``i_eff_wm`` at least
the close threshold), a force-close request whose window equals the current
index, and a drain step. On a close the boundaries shift in one cycle, the far end
having been computed ahead, and the closed parity goes to draining. A
draining table goes to flushing when ``i_parity_busy`` of its parity has
been low for two consecutive cycles, and window control then pulses
``o_flush_start``. When the flush scanner reports done, the table returns to
open and ``o_release`` pulses for that parity.

The busy input of a parity is remembered for one cycle, so that a record
moving between two stages is never missed, and the drain decides whether a
window holds data only after two quiet cycles. The window length and the
lateness are captured when the boundaries are loaded, so the open windows keep
their geometry. ``o_idle`` is registered. It is low while the tables clear
and can rise in the cycle they open.

A drain request (``i_drain_req``) arrives only while the block is disabled,
and the drain then runs in steps. A step waits until both tables are open, no
flush, load or skip runs and ``i_pipeline_busy`` is low, and then for two more
quiet cycles. ``i_pipeline_busy`` covers every record that can still reach a
table and the watermark tracker, so a close that a watermark accepted before
the disable causes is taken before the step. A step closes the current window
if either table holds data (the live bit or a busy flag of its parity).
Otherwise it ends the drain and raises ``o_drain_done`` in the first cycle in
which ``i_output_busy`` is low as well. Every condition of the step is judged
again in each cycle of that wait, so a close that a source timeout causes
meanwhile is taken, and the drain steps on after its flush. ``i_output_busy``
covers the records on their way out (in Gigha-TWA, the correction ring and the
output merger), which no longer change a window, so a drain step does not wait
for them. ``o_idle`` needs both busy inputs low and no close or skip starting.
In Gigha-TWA, ``i_pipeline_busy`` is the OR of the ports', classifiers' and
tracker's busy, the parity busy flags and the banks' spill valids, and
``i_output_busy`` the OR of the ring's and merger's busy. The engine's
``i_pipeline_busy`` is the OR of the ports', classifiers' and tracker's busy
and the parity busy flags. It ties ``i_output_busy`` low, because its reporter
reports done only after the output has taken the report-end record. The drain
keeps no windows from the request, so records that a pending close lets into a
table after the request are drained too. Nothing enters a disabled block and
each flush removes data (in the engine, the slot of the oldest pane), so the
drain ends. In Gigha-TWA and the distinct-user counter it closes at most two
windows once the last record has landed. An accepted enable ends a drain.

Every boundary, the close thresholds and the sums added ahead for a close
are formed by one 48-bit add whose carry selects all ones. A boundary that
passes 2^48 therefore reads all ones. Legal event times and watermarks stay
below ``2^48 - 4 * length``, so every classification and close compare
against such a boundary gives the same result as the exact value. This matters
after a drain, which can leave the current window past the last window that
can hold data, and in the heavy-hitter engine, whose drain can close panes
that start past 2^48. Their window start (CUR_START, and the start field of
the window-end or report-end record) then reads all ones.

Skip-ahead runs, enabled or not, when both tables are open and empty, nothing of either parity
is in flight, and the effective watermark is at least ``next_end`` plus the
lateness. A shift-and-add search over multiples of the window length finds
the window that contains the effective watermark minus the lateness, one step
per cycle. Before the new boundaries are committed, ``o_freeze`` holds every
lane's last stage for two cycles and the emptiness checks are taken again. If
they fail, the skip is abandoned and the normal close rule applies. A
committed skip sends one window-end command (``o_flush_scan`` low) that
covers the skipped windows.

``o_parity_window[p]`` gives the window that owns parity ``p``: the current
index for the current parity, the index before it while that table drains or
flushes, and the index after it otherwise.

Flush scanner (``gtw_flush_scanner``)
-------------------------------------

After reset the scanner drives ``o_fl_init`` for every bucket once and then
raises ``o_init_done``, which stays high until the next reset.

A scan command reads one bucket per cycle, banks fastest, then sub-tables,
then buckets, with ``o_fl_clear`` in the same cycle. Entries in use leave as
result records in the order of the reads, lowest way first within a bucket.
After the last bucket, the scanner sends the window-end record with the
result count and the sum of ``i_spill_events`` of the parity, and pulses
``o_done`` once the record has been accepted. A table whose live counts are
all zero is not read. A command with ``i_scan`` low sends only the window-end
record. ``o_active`` is high from the cycle after the command until the cycle
after ``o_done``.

The scanner finds the ways in use as a bucket returns, and registers the
bucket with its in-use mask and count. In the next cycle it compacts the
entries in use into an entry FIFO of ``FLUSH_FIFO_DEPTH`` entries (32 at full
size), and the output record is formed from the FIFO head. A bucket therefore
takes only as many FIFO entries and output cycles as it holds keys, and an
empty bucket takes none. An entry reaches the FIFO head three cycles after
its read. The in-use check and the compaction are in separate stages.

The FIFO is built as ``WAYS`` columns of ``FLUSH_FIFO_DEPTH / WAYS`` rows,
and FIFO position ``p`` is placed in column ``p % WAYS``. The entries of one
bucket take consecutive positions, so each column receives at most one of
them, chosen by the rank of each way among the ways in use. Each column is
its own array, which keeps every flop array below the synthesis memory limit.
``FLUSH_FIFO_DEPTH`` must be a nonzero multiple of ``WAYS``.

A read is issued only when ``fill + staged + WAYS * (returning + 1)`` is at
most ``FLUSH_FIFO_DEPTH``. Here ``fill`` is the FIFO occupancy, ``staged`` the
number of entries in use in the registered bucket, and ``returning`` is 1
while a read's data is on the flush port. The returning bucket is counted as
full because its count is known only once it is registered. A result leaving
in the same cycle is not credited, to keep ``i_rec_ready`` out of the read
enable. Every bucket that is read therefore finds room in the FIFO.

With the output always ready, a depth of 24 ran over the flush-duration limit
of the interface specification at 1,792 uniformly hashed keys in the unit
test, so 32 is the smallest multiple of eight that meets it.

Side ring (``gtw_side_ring``)
-----------------------------

The ring has eight inputs, four lanes and four banks, each with a two-entry
staging buffer. An input that finds its staging buffer full is dropped and
counted in events. Up to ``RING_COLUMNS`` staged entries move into the ring
per cycle, at consecutive positions, position ``k`` going to column
``k % RING_COLUMNS``. A spill takes the window of its parity from
``i_parity_window`` as it is staged. The ring reads one entry per cycle and
formats it as a correction record. ``o_half_full`` is high while more than
half the ring is in use, and ``o_busy`` while an entry is in a staging
buffer, the ring, the read in flight or the output buffer. A drop is judged
on the registered staging fill, the ring only writes into free room (a read
in the same cycle does not count as freeing space), and a three-entry output
buffer hides the RAM latency.

Output merger (``gtw_out_merger``)
----------------------------------

The merger drives the output stream from one register that holds its contents
while TREADY is low. While the ring is more than half full, corrections go
first. Otherwise, while the flush has records, it gets seven beats of every
eight and corrections the eighth. Outside a flush, corrections go first. A
source with nothing to send never holds the other back. An output register
and one skid entry keep the input ready signals free of any path from
TREADY. ``o_busy`` is high while either holds a record.

Registers (``gtw_regs``)
------------------------

The register block is the AXI4-Lite slave described in the interface
specification. It holds the configuration and enable state, checks an enable
for refusal reasons, keeps the 48-bit counters from the per-cycle increments
in ``i_cnt_incr`` (registered once before the add), and records the peak
occupancy of every queue. The enable checks are computed in registers two
cycles behind the configuration, one wide add per stage. A CTRL write cannot
execute sooner than three cycles after a configuration write, because the
write response must be taken first, so the checks are always current.

Heavy-hitter engine
===================

The heavy-hitter engine (``rtl/gtw_hh_top.sv``) reuses the ingest side of
Gigha-TWA unchanged: port ingest, lane classifiers, lane queues, the bank
crossbar, the watermark tracker and window control. Its own units are the
sketch bank, the reporter and the registers, with shared types in
``rtl/gtw_hh_pkg.sv``. What is visible at the engine's ports and registers
is specified in the heavy-hitter engine interface specification, which
takes precedence.

Window control treats a pane as a window. Its table states name the two
open panes by parity, its flush command is the reporter's hand-over, and
its release opens pane ``c+2``. Both bits of its ``i_table_live`` input are
the OR of the reporter's has-data flags, so a skip, an idle engine and the
end of a drain all need every slot clear. The late and early side entries
of the lane classifiers are left unconnected, because the engine drops
those events and only counts them. The bucket fields of the queue entries
are unused, because each sketch bank hashes the key itself.

The crossbar has a per-bank hold input. In a held cycle the bank's grant is
empty, nothing is popped and the bank's service counts and head ages keep
their values, so the fairness bounds of the crossbar count unheld cycles.
Gigha-TWA ties the hold inputs low.

Sketch bank (``gtw_hh_sketch_bank``)
------------------------------------

Each bank has ``ROWS`` RAMs (``gtw_ram_1r1w``) of ``CELLS`` words, and a word
is a cell of eight 32-bit slots, slot ``s`` in bits ``32s+31:32s``. A write
changes one slot through the RAM's per-segment write enable, so no update
reads back another slot to write it. Each parity's pane index is registered
from window control's ``o_parity_window``, and so is its slot and its
admission mask (panes ``q-P+1`` to ``q+1``). A parity's pane changes only at
a release, a skip or a load, when no update of that parity is inside the
bank.

Every operation enters stage 0, one per cycle. The crossbar's update
register has priority. A probe or a clear step enters only in a cycle with
``i_upd_valid`` low, which is what ``o_probe_ready`` shows. The bank hashes
the key into the four cell indexes in stage 0 with the XOR matrix of
``gtw_hh_pkg``, and sums the update's weight and event count from the lane
counts under ``i_weight_sel``.

An update reads its four cells, merges every write that its read could not
see, adds its weight to its own slot with saturation and writes that slot
back. The merge covers every spacing between two updates of the same cell,
per slot: a write changes one slot, and an update needs the newest value
of every slot of its cell for its sums. An update of weight zero writes
nothing. The write of a nonzero weight pulses ``o_slot_written`` for its
slot.

After the write value is known, the bank sums each row's slots under the
mask and takes the smallest row sum as the estimate, using an adder tree
and a compare tree with one add or compare per stage. An update compares
its admission estimate with ``i_threshold`` and then asks the candidate
table. A probe reads its key from the table in stage 0, forms the report
estimate under ``i_report_mask`` and the keep estimate under
``i_keep_mask``, returns ``o_probe_valid`` with the key, report estimate and
saturation flag, and evicts its entry when the keep estimate is below
``i_report_threshold``. Table lookups, inserts, refusals and evictions all
happen in one stage, in pipeline order, so a later operation sees every
change by an earlier one. An insert takes the lowest free entry. A refusal
pulses ``o_refuse_valid`` with the update's pane.

``i_clear_start`` starts a walk over every cell. Each step writes zeros to
the slots of ``i_clear_slots`` in one cell of every row, through the write
enables alone, using a cycle that the crossbar leaves idle.
``o_clear_done`` pulses when the last step has written. A clear step never
writes a slot that an operation inside the bank reads, so clears need no
forwarding.

The bank counts the cycles in which a probe request (``i_probe_req``) or a
clear step has waited for an idle cycle. After the second such cycle,
``o_hold`` is raised for one cycle from a register, so the crossbar grants
nothing and the next cycle is idle. The hold is raised even when the
crossbar had nothing to grant, which costs an idle cycle only during a
report. Holds are therefore at least four cycles apart, and a clear of 512
cells under a saturated stream takes 2,051 cycles.

The pipeline has stage 0 (select, hash, RAM read), stage 1 (merge of the
writes the read missed, saturating add, pair sums), stage 2 (RAM write),
stages 3 to 5 (sums of four and eight slots, threshold compares), stage 6
(minimum over rows and the candidate table) and a result register. A probe
result leaves seven cycles after stage 0. ``o_parity_busy[p]`` is high while
any stage holds an update of parity ``p``, up to and including the result
register, so that window control hands a pane over only after all its
admissions and refusals. ``o_cand_valid`` shows the registered valid bits.

Reporter (``gtw_hh_reporter``)
------------------------------

After reset the reporter starts a clear of every slot in every bank and
raises ``o_init_done`` when all banks have finished.

On ``i_start`` with ``i_scan`` high (a hand-over of pane ``c``), it takes
``T``, ``K`` and the valid bits of every candidate table, forms the report
mask (panes ``c-P+1`` to ``c``) and the keep mask (``c-P+2`` to ``c+2``), and
takes the incomplete mark of pane ``c``. It asks one bank at a time for one
probe (``o_probe_req`` one-hot, with the lowest remaining entry), banks in
turn, and ``o_probe_go`` is ``o_probe_req & i_probe_ready``. Probe results
therefore return at most one per cycle. Each result with a report estimate
at least ``T`` is counted and inserted into a sorted array of ``TOPK_MAX``
entries, which compares the new key with every entry in parallel and shifts
the lower entries down, one key per cycle. Once the last probe has been
issued, the reporter starts the slot clear of pane ``c-P+1`` if its
has-data flag is set. Once the last result has been sorted, it writes the
first ``K`` entries as result records and then the report-end record. When
the output has taken the report-end record and the clear has finished, it
pulses ``o_done``.

On ``i_start`` with ``i_scan`` low (a skip), it writes one report-end record
with the skip flag and pulses ``o_done``.

The reporter keeps one has-data flag per slot, set by ``i_slot_written`` of
any bank and cleared when a clear of that slot finishes. It keeps sixteen
incomplete marks indexed by pane modulo 16. A refusal marks panes ``q`` to
``q+P``, a lowered ``T`` marks ``i_oldest_pane`` to ``i_cur_pane + P``, a
hand-over takes and clears the mark of its pane, and a skip or a load
(``i_restart``) clears every mark. A hand-over takes its mark together with
any mark set in the same cycle, and a clear of every mark wins over a set
in the same cycle. The top level gives ``i_oldest_pane`` as the pane handed
over in that cycle, else a pane waiting for its hand-over, else the current
pane. The reporter drives the output stream
from one register that holds its record while TREADY is low.

Registers (``gtw_hh_regs``)
---------------------------

The register block is the engine's AXI4-Lite slave, built as Gigha-TWA's
with the engine's map. It also holds ``P``, the weight select, ``T`` and
``K``, checks their writes, and pulses ``o_threshold_lowered`` when a
THRESHOLD write lowers ``T``. STATUS.DRAIN_DONE rises only when window
control reports a drain done and no slot holds data. Both live bits that the
engine gives window control are "some slot holds data", so window control's
drain steps already close panes until no slot holds data, and its drain done
comes with ``i_has_data`` low. The block still repeats the drain request if
``i_has_data`` is high at a drain done, which keeps the engine's drain rule
independent of how window control judges the live bits. An accepted enable
ends the repetition.

Distinct-user counter
=====================

The distinct-user counter (``rtl/gtw_du_top.sv``) reuses the ingest side of
Gigha-TWA: port ingest, lane classifiers, lane queues, the bank crossbar,
the watermark tracker and window control. Its own units are the user hash,
the register bank, the estimator with its result slots, and the registers,
with shared types in ``rtl/gtw_du_pkg.sv``. What is visible at the counter's
ports and registers is specified in the distinct-user counter interface
specification, which takes precedence.

A user hash sits in front of each classifier and replaces the ad ID with the
update key (rank, register index and campaign), so the classifier, the
combiner, the queues and the crossbar carry registers instead of ad IDs.
The classifier is built with ``BANK_FROM_KEY`` set, so the bank is the low
bits of the register index, and it drops the events that the hash marks as
not counted through its exclusion input. The combiner and the crossbar merge
equal keys, which is harmless because a bank applies a maximum. The late and
early side entries of the classifiers are left unconnected, because the
counter drops those events and only counts them, and the crossbar's hold
inputs are tied low.

Window control sees the OR of the banks' has-data flags per parity as
``i_table_live``, the queues', crossbar's and banks' parity busy flags as
``i_parity_busy``, and the ports, user hashes and classifiers as well in
``i_pipeline_busy``, together with the watermark tracker's busy. A skip
waits for the parity busy flags and the live bits, so it never overtakes a
straggler, and a drain waits for every record inside.
``i_output_busy`` is tied low, because the estimator reports done only after
the output has taken its window-end record. Its flush command starts the estimator, the
estimator's done releases the parity, and its ownership flags hand each
bank's RAM of the closed parity to the walk. ``i_init_done`` is the AND of
the banks' clears after reset.

User hash (``gtw_du_user_hash``)
--------------------------------

One user hash (``gtw_du_user_hash``) sits in each lane between port ingest
and the lane classifier. It hashes the user ID of every record, finds the
register index ``j`` and the rank, and rewrites the record so that the
classifier sees the update key where the ad ID was. The classifier then
checks, classifies and queues the record as in Gigha-TWA, with
``BANK_FROM_KEY`` set and ``BANK_KEY_LSB`` at 6, so the bank is ``j[1:0]``.

The unit is a five-stage pipeline whose stall works like the classifier's.
A stage is free when it is empty or the next stage is free, and a record
moves when its stage is free. Records leave in order at up to one per cycle,
five cycles after they enter when the classifier never stalls. ``o_busy`` is
high while any stage holds a record, and takes part in window control's
pipeline busy.

======  ==============================================================
Stage   Work
======  ==============================================================
1       checks and exclusion of the input record, ``x = ~u + (u << 21)``
2       ``x ^ (x >> 24)``, then ``x + (x << 3) + (x << 8)``
3       ``x ^ (x >> 14)``, then ``x + (x << 2) + (x << 4)``
4       ``x ^ (x >> 28)``, then ``x + (x << 31)``
5       ``x ^ (x >> 31)``, then ``x + (x << 7) + (x << 26)``
output  ``h = x ^ (x >> 33)``, index, rank and the output record
======  ==============================================================

Each stage ends in one 64-bit adder, and a sum of three terms passes
through one carry-save layer first. The final XOR, the leading-zero count
and the key are built after stage 5 without a register and go straight to
the classifier's stage 1 registers, because a sixth stage would cost 160
flops per lane.

A stage carries only what the classifier needs: the valid bit, the 64-bit
hash state, version, type, source and event time (80 bits, passed on
unchanged), the low campaign bits for the key, the reserved verdict, the
TKEEP error and the exclusion bits. This is 160 flops per stage and 800 per
lane.

Stage 1 gives an impression or click that passes the shared checks at most
one exclusion bit, in this order: ``EXCLUDE_NO_USER`` for version 1,
``EXCLUDE_CAMPAIGN`` for a campaign field of ``CAMPAIGNS`` or more (all 16
bits are compared), and ``EXCLUDE_FILTERED`` when the record's type bit in
``i_type_sel`` is clear. A record that fails a shared check, and any
watermark, gets no exclusion, so the classifier counts it under its own
reason.

The output record keeps version, type, source and event time. The ad ID
field holds the update key of a counted event and zero otherwise. Bytes 14
and 15 are zero if the input passed the reserved check of its version and 1
if not, and bytes 16 to 31 are zero. The classifier's reserved check on the
output therefore gives the input's verdict for either version, at the same
step of the check order.

Synthesized alone at the slow corner, the unit has 301.9 ps of setup slack
at the whole period. The worst path is the stage 1 adder from the record
input, which carries the 600 ps input budget of the constraints. In the
block that input comes from a port ingest register.

Register bank (``gtw_du_register_bank``)
----------------------------------------

Each bank (``gtw_du_register_bank``) holds the registers whose index ``j``
has its low bits equal to the bank number. They are kept in two
``gtw_ram_1r1w`` of ``WORDS`` words, one for each window parity (8,192 words
of 48 bits at full size). A word holds ``REGS_PER_WORD`` registers, with
register ``k`` in bits ``6k+5`` to ``6k``. The campaign and the upper index
bits sit side by side in the update key, so the word address is the key
shifted down past the rank, bank and position bits, and no multiply is
needed. The bank does not know its own number. An assertion checks that
every update after reset carries the bank bits of the first one.

An update reads its word, raises the register at its position to the larger
of its value and the rank, and writes the whole word back. The bank takes
one update in every cycle:

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
S0     crossbar register, RAM read of the update's parity, lane events summed,
       parity and address compared with the updates in S2 and S3
S1     RAM data, with the writes that the read missed merged in
S2     word of the update in S3 merged in, register raised to ``max(old, rank)``
S3     whole word written, and kept one more cycle in the write log
=====  ===========================================================================

An update is written three cycles after it is accepted, so its read misses
the writes of the three updates ahead of it. The update then in S3 writes at
the same clock edge as the read, and the read returns the old word, so the
bank keeps each written word for one more cycle in a write log. In S1 the
bank takes the word of the update in S3 (two ahead) if its parity and
address match, otherwise the write log (three ahead), and otherwise the RAM
data. In S2 it takes the word of the update then in S3 (one ahead), whose
result was not ready in S1. Every write carries the whole word with all
earlier updates to it, so the newest matching write replaces the word
outright. The address compares are made one stage early and registered, so
S1 holds only a select behind the RAM output, and S2 a select and one 6-bit
compare with select per register.

======================  ==========================================================
Output                  Meaning
======================  ==========================================================
``o_cnt_counted``       events of the update in S1, the cycle after acceptance
``o_events[p]``         sum of ``o_cnt_counted`` for parity ``p``, from the next
                        cycle, zero after ``i_release[p]``
``o_has_data[p]``       set by the first update of parity ``p``, from the cycle
                        after its S1, clear after ``i_release[p]``
``o_parity_busy[p]``    an update of parity ``p`` is in S0 to S3, from acceptance
                        until its write
======================  ==========================================================

While window control owns parity ``p`` (``i_flush_owns[p]``), the walk uses
that RAM. ``i_walk_rd_en`` reads word ``i_walk_rd_addr`` of parity
``i_walk_parity``, and the word comes back on ``o_walk_rd_data`` with
``o_walk_rd_valid`` one cycle later. ``i_walk_clr_en`` writes zero to word
``i_walk_clr_addr`` in the same cycle, which can be a different word from
the one read. A clear in the cycle of the same word's read still returns the
old word. The ports are steered by who is asking (an update in S0 or S3 of
that parity, or a walk request of that parity), which ownership makes
exclusive. Ownership is not decoded on the address and data nets, because
they fan out to every macro row of the RAM and the decode cost about 300 ps.
The read-address select is the crossbar valid with the update's parity, so
the S1 registers load in every cycle without an enable, and the stage valid
marks the update. An enable on them would load the valid with one more pin
per bit, which put this select on the worst endpoint of the netlist.
Assertions check that no update addresses an owned parity, that the walk
addresses only an owned parity, and that every clear follows a read of the
same word.

After reset the bank writes zero to every word of both RAMs, one word per
cycle, and raises ``o_init_done`` after ``WORDS`` cycles. The write-port
select has a register of its own, because each RAM address and data bit
drives all 64 macro rows of a full-size RAM.

Estimator (``gtw_du_estimator``, ``gtw_du_divider``)
----------------------------------------------------

The estimator turns the closed parity of the register banks into result,
export and window-end records. When window control hands a parity with data
over, the estimator walks campaigns 0 to ``C-1`` and reads the same address
of every bank in one cycle, which returns 32 registers, so a campaign takes
eight reads. Read ``w`` of a campaign carries registers ``32w`` to
``32w + 31``, register ``32w + 4p + b`` in position ``p`` of bank ``b``.
Each word is cleared through the write port of its RAM in the cycle after
its read. A skip, or a flush of a parity that no bank marks as holding data,
writes only the window-end record. The event count of the record is summed
from the banks, one bank per cycle, while the parity is owned by the flush,
so the banks' counts of that parity must not change until the release.

A read is issued only when everything it produces has a place, so
back-pressure stops the walk and no register is lost. The first read of a
campaign needs a free result slot. A read that completes an export record
needs one of two beat credits, which is returned when the record is loaded
into the output register. With the output ready, an export record goes from
the returning word straight to the output register, and the two-entry beat
FIFO fills only under back-pressure. With the one-cycle read of the RAM
wrapper, two credits keep one read per cycle. A bank with one more read
stage would need a third credit (``BEAT_DEPTH``) to keep that rate.

V and Z are formed exactly in four stages:

=====  ==================================================================
Stage  Work
=====  ==================================================================
1      register the returning word
2      count, for every value ``k`` from 0 to R, the registers holding it
3      weigh the counts by ``2^(R-k)``: bit ``b`` of every count forms one
       row shifted by ``b``, and the rows are summed in two halves of at
       most three (one carry-save layer and one add each)
4      add both halves to the campaign's running Z, and the count of
       zeros to V
=====  ==================================================================

After the campaign's last word, the totals are loaded into its result slot.
Each result slot (``gtw_du_divider``) holds one campaign from its first read
until its result record is loaded, or until it is dropped because V is m.
The slot divides in place with a restoring divider of one subtraction and
select per cycle. It starts from ``floor(A / 2^32)``, which is below Z
unless E is 2^32 or more, and its first step compares Z with that value,
which gives the saturated flag. The 32 steps give the quotient bits 31 to 0,
and the next numerator bit is fetched a cycle ahead so that it stays off the
subtraction. Slots are taken in campaign order and every division takes 32
cycles, so results finish in campaign order. When the head result is
formatted, its estimate is ``LC[V]`` from the generated table
(``rtl/gtw_du_lc_table_pkg.sv``, written by ``dv/scripts/gen_du_lc_table.py``)
if V is at least 1 and E is at most 5m/2, ``2^32 - 1`` if saturated, and E
otherwise.

There are ``RESULT_LAG + 1`` slots (9 at full size). With export on, the
result of campaign ``c`` waits for the export of campaign ``c + 7``, and
nine slots keep the walk at one read per cycle. Without export, the
division alone needs six.

Two counters follow the output: the next export record (campaign ``x`` and
beat) and the next result (campaign ``y``). With export on, an export record
of campaign ``x`` may be loaded while ``x`` is below ``y + RESULT_LAG``. The
result of ``y`` may be loaded once every export record up to campaign
``y + RESULT_LAG - 1``, or of the whole walk, has been loaded. The two
conditions exclude each other, so exactly one record is next. With export
off, results leave in campaign order as they finish. The window-end record
follows the last result, and ``o_done`` rises in the cycle after it leaves
the port.

Synthesis of the estimator alone at the slow corner gives 3,351 flops: 1,638
in the nine slots, 760 in the V and Z pipeline, 450 in the beat FIFO, 259 in
the output register and the rest in control. With the output always ready, a
flush with data takes 8,232 cycles with export on or off, a window without
data 7 cycles, and a skip 4.

Registers (``gtw_du_regs``)
---------------------------

The register block (``gtw_du_regs``) is the counter's AXI4-Lite slave. It
is built like the heavy-hitter engine's block, with the counter's map. The
type select and the export bit sit beside the window configuration as
configuration registers, so they change only while the counter is disabled
and idle and the register clear has finished. An enable is checked for the
reasons of Gigha-TWA and then for a zero type select (reason 5). The checks
are kept in registers two cycles behind the configuration, one wide add per
stage. A CTRL write cannot execute sooner than three cycles after a
configuration write, so the checks are always current.

Window control runs the whole drain and keeps its own done flag. An accepted
DRAIN write therefore gives exactly one cycle of ``o_drain_req``, and
STATUS.DRAIN_DONE is ``i_drain_done``. Unlike the engine's block, this block
never repeats the request.

The 25 counters are 48 bits wide and add ``i_cnt_incr`` after one register
stage. CLEAR_COUNT loads each counter with the increment it would have added
in that cycle, so no event is lost. Reading a counter's low word latches its
high word in a latch shared with CUR_START and EFF_WM. At full size the
block has 1,873 flops.
