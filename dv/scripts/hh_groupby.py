#!/usr/bin/env python3
"""Heavy-hitter report check of a top-level event file.

The testbench writes one line per item, each with the cycle of the observation point:

    run ORIGIN PANE_LEN LATENESS P WEIGHT_SEL   an enable from idle starts a run
    threshold CYCLE VALUE                       T from this cycle on (the write response)
    topk CYCLE VALUE                            K from this cycle on
    event CYCLE TYPE AD TIME                    an accepted impression or click
    input CYCLE PORT KEEP HEX                   an accepted record half that is not absent, TKEEP in 8 and
                                                the record in 64 hex digits (only in some tests)
    preload CYCLE BANK ROW CELL SLOT VALUE      a slot counter written straight into the sketch RAM
    close CYCLE PANE                            the current pane moved past PANE
    handover CYCLE PANE SCAN                    a report (SCAN 1) or skip (SCAN 0) was handed over
    done CYCLE                                  the report or skip handed over last has finished
    held CYCLE                                  first cycle with report TREADY low since the last hand-over
    record CYCLE HEX                            one output record, 64 hex digits
    counters C0 ... C23                         the counters read on the idle engine
    end | abort                                 the run was checked, or was cut by a reset

When input lines are present, the records are judged here against the record checks (TKEEP,
version 1 or 2, type, reserved bytes 14-15 and 20-31 of version 1 or 22-23 of version 2), and the
events that pass must be exactly the event lines.

A preload sets its slot at that cycle, for the one pane from c-5 to c+2 that uses the slot, where c
is the current pane. Events counted later add to it, and events counted earlier are lost.

A report must take at most 4,096 cycles from its hand-over to its done line when the output was
always ready. The bench drives random TREADY in some tests, so a report is exempt from the bound
when a held line falls between the hand-over before it and its done line.

The next pane closes only after the done line of a report. A skip holds no slot, so a pane may close
while the output still holds the skip's record, and only its hand-over waits for the skip's done line.
"""

import random
import sys
import tempfile
from collections import Counter, deque
from pathlib import Path

import numpy as np

MAX32 = (1 << 32) - 1
MAX48 = (1 << 48) - 1
BANKS = 4
ROWS = 4
CELLS = 512
SLOTS = 8
CANDIDATES = 32
TOPK_MAX = 32
CODES = BANKS * ROWS * CELLS
CLOSE_LATENCY = 224
CLEAR_CYCLES = 2048 + 64
REPORT_LIMIT = 4096
DONE_SLACK = 2
PRELOAD_SLACK = 16
REGISTER_SLACK = 4
LANE_DEPTH = 8
NEVER = 1 << 62
FAILURES_SHOWN = 25

KIND_RESULT = 0x11
KIND_REPORT_END = 0x12
FLAG_SATURATED = 1
FLAG_SKIP = 1
FLAG_INCOMPLETE = 2

RECORDS_PORT0, RECORDS_PORT1 = 0, 1
EVENTS_IN, EVENTS_COUNTED, EVENTS_LATE, EVENTS_EARLY = 2, 3, 4, 5
REJECT_VERSION, REJECT_TYPE, REJECT_RESERVED, REJECT_KEEP = 6, 7, 8, 9
WM_IGNORED, WM_REGRESSED, WM_ACCEPTED = 10, 11, 12
PANES_CLOSED, FORCE_CLOSES, SKIP_AHEADS = 13, 14, 15
ADMISSIONS, REFUSALS, EVICTIONS = 18, 19, 20
REPORTS, RESULT_RECORDS, INCOMPLETE_REPORTS = 21, 22, 23
COUNTERS = 24
COUNTER_NAMES = {EVENTS_COUNTED: "EVENTS_COUNTED", EVENTS_LATE: "EVENTS_LATE", EVENTS_EARLY: "EVENTS_EARLY"}

ROW_MATRIX = [
    [0x428A2F98, 0x71374491, 0xB5C0FBCF, 0xE9B5DBA5, 0x3956C25B, 0x59F111F1, 0x923F82A4, 0xAB1C5ED5, 0xD807AA98],
    [0x12835B01, 0x243185BE, 0x550C7DC3, 0x72BE5D74, 0x80DEB1FE, 0x9BDC06A7, 0xC19BF174, 0xE49B69C1, 0xEFBE4786],
    [0x0FC19DC6, 0x240CA1CC, 0x2DE92C6F, 0x4A7484AA, 0x5CB0A9DC, 0x76F988DA, 0x983E5152, 0xA831C66D, 0xB00327C8],
    [0xBF597FC7, 0xC6E00BF3, 0xD5A79147, 0x06CA6351, 0x14292967, 0x27B70A85, 0x2E1B2138, 0x4D2C6DFC, 0x53380D13],
]

HEX_DIGITS = set("0123456789abcdefABCDEF")
HEX_FIELDS = {("record", 1), ("input", 2), ("input", 3)}
LINE_FIELDS = {"run": 5, "event": 4, "input": 4, "preload": 6, "close": 2, "handover": 3, "done": 1, "held": 1,
               "threshold": 2, "topk": 2, "record": 2, "counters": COUNTERS, "end": 0, "abort": 0}
LISTS = ("event", "input", "preload", "close", "handover", "done", "held", "threshold", "topk", "record")


class Run:
    def __init__(self, index, values):
        self.index = index
        self.origin, self.length, self.lateness, self.panes, self.weight_sel = values
        self.lists = {tag: [] for tag in LISTS}
        self.counters = None
        self.ending = None
        self.timed, self.exempt = [], 0


class Result:
    def __init__(self, cycle, value):
        self.cycle = cycle
        self.flags, self.rank, self.pane = field(value, 8, 8), field(value, 16, 8), field(value, 32, 32)
        self.key, self.estimate = field(value, 64, 32), field(value, 96, 35)


class Report:
    def __init__(self, cycle, value, results):
        self.cycle, self.results, self.handover, self.done = cycle, results, None, None
        flags = field(value, 8, 8)
        self.skip, self.incomplete = bool(flags & FLAG_SKIP), bool(flags & FLAG_INCOMPLETE)
        self.count, self.pane, self.above = field(value, 16, 8), field(value, 32, 32), field(value, 64, 32)
        self.covered, self.threshold, self.start = field(value, 96, 32), field(value, 128, 32), field(value, 208, 48)


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def read_runs(lines):
    runs, errors = [], []
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        tag, values = fields[0], fields[1:]
        try:
            if tag not in LINE_FIELDS or len(values) != LINE_FIELDS[tag]:
                raise ValueError
            if tag == "record" and (len(values[1]) != 64 or not set(values[1]) <= HEX_DIGITS):
                raise ValueError
            if tag == "input" and (len(values[2]) != 8 or len(values[3]) != 64):
                raise ValueError
            numbers = [int(text, 16) if (tag, position) in HEX_FIELDS else int(text)
                       for position, text in enumerate(values)]
        except ValueError:
            errors.append(f"line {number} cannot be read: {line.strip()[:80]}")
            continue
        if tag == "run":
            runs.append(Run(len(runs), numbers))
        elif not runs or runs[-1].ending:
            errors.append(f"line {number}: {tag} outside a run")
        elif tag in ("end", "abort"):
            runs[-1].ending = tag
        elif tag == "counters":
            runs[-1].counters = numbers
        else:
            runs[-1].lists[tag].append(numbers)
    return runs, errors


def key_hash(keys):
    value = np.asarray(keys, dtype=np.uint64)
    value = value ^ (value >> np.uint64(16))
    value = (value * np.uint64(0x85EBCA6B)) & np.uint64(MAX32)
    value = value ^ (value >> np.uint64(13))
    value = (value * np.uint64(0xC2B2AE35)) & np.uint64(MAX32)
    return value ^ (value >> np.uint64(16))


def parity(values):
    for shift in (16, 8, 4, 2, 1):
        values = values ^ (values >> np.uint64(shift))
    return values & np.uint64(1)


def cell_codes(keys):
    """Bank, row and cell of every key in every row, as one number per row."""
    keys = np.asarray(keys, dtype=np.uint64)
    bank = (key_hash(keys) & np.uint64(BANKS - 1)).astype(np.int64)
    codes = np.empty((len(keys), ROWS), dtype=np.int64)
    for row in range(ROWS):
        cell = np.zeros(len(keys), dtype=np.uint64)
        for bit, mask in enumerate(ROW_MATRIX[row]):
            cell |= parity(keys & np.uint64(mask)) << np.uint64(bit)
        codes[:, row] = (bank * ROWS + row) * CELLS + cell.astype(np.int64)
    return codes


def in_force(changes, first, last):
    """Register values in force at some cycle from first to last."""
    before = [value for cycle, value in changes if cycle <= first]
    values = {before[-1] if before else changes[0][1]} if changes else set()
    return values | {value for cycle, value in changes if first < cycle <= last}


def walk_records(run, fail):
    reports, pending, results, next_pane, previous = [], [], 0, 0, None
    for cycle, value in run.lists["record"]:
        kind, where = field(value, 0, 8), f"record at cycle {cycle}"
        if previous is not None and cycle <= previous:
            fail(f"{where} follows a record at cycle {previous}")
        previous = cycle
        if kind not in (KIND_RESULT, KIND_REPORT_END):
            fail(f"{where} has kind {kind:#04x}")
            continue
        if field(value, 24, 8) != run.panes:
            fail(f"{where} has P {field(value, 24, 8)}, the run has {run.panes}")
        if kind == KIND_RESULT:
            result = Result(cycle, value)
            results += 1
            if result.flags & ~FLAG_SATURATED or value >> 131:
                fail(f"{where} has unused result bits set")
            if pending and pending[-1].pane != result.pane:
                fail(f"{where}: a result of pane {result.pane} follows one of pane {pending[-1].pane}")
            pending.append(result)
            continue

        # Check the report-end and the results in front of it
        report = Report(cycle, value, pending)
        results_here, pending = pending, []
        reports.append(report)
        if field(value, 8, 8) & ~(FLAG_SKIP | FLAG_INCOMPLETE) or field(value, 160, 48):
            fail(f"{where} has unused report-end bits set")
        if report.pane != next_pane:
            fail(f"{where}: report-end of pane {report.pane}, expected pane {next_pane}")
        next_pane = report.pane + max(report.covered, 1)
        if report.start != (run.origin + report.pane * run.length) & MAX48:
            fail(f"{where}: pane {report.pane} starts at {report.start}")
        if any(result.pane != report.pane for result in results_here):
            fail(f"{where}: results of pane {results_here[0].pane} before the report-end of pane {report.pane}")
        if report.count != len(results_here):
            fail(f"{where}: {len(results_here)} results, the report-end says {report.count}")
        if report.skip:
            if results_here or report.count or report.above or report.covered < 1:
                fail(f"{where}: skip record with results, candidates or no panes covered")
            continue
        if report.covered != 1:
            fail(f"{where}: report of pane {report.pane} covers {report.covered} panes")
        if [result.rank for result in results_here] != list(range(1, len(results_here) + 1)):
            fail(f"{where}: report of pane {report.pane} has ranks {[r.rank for r in results_here][:8]}")
        order = [(-result.estimate, result.key) for result in results_here]
        if any(first >= second for first, second in zip(order, order[1:])):
            fail(f"{where}: results of pane {report.pane} are not in rank order")
        if len({result.key for result in results_here}) != len(results_here):
            fail(f"{where}: report of pane {report.pane} lists an ad ID twice")
        if report.count > TOPK_MAX or report.count > report.above:
            fail(f"{where}: {report.count} results with {report.above} keys above the threshold")
    if pending and run.ending == "end":
        fail(f"{len(pending)} results at the end of the run without a report-end")
    return reports, results


def classify(run, close_cycle, release, cycle, pane):
    """Bounds on the fate of every event from the cycles of its acceptance and of the closes."""
    closed_by = lambda cycles: np.searchsorted(close_cycle, cycles, side="right")
    first = closed_by(cycle)

    # Widen the window of every event held in a lane behind one that waits for the release of its pane q-2.
    # Repeat because an event freed from behind a waiting one can wait in turn.
    latest = cycle + CLOSE_LATENCY
    for _ in range(64):
        last = closed_by(latest)
        wait = (pane >= 2) & (pane >= first) & (pane - 2 < len(close_cycle)) & (pane <= last + 2)
        until = np.full(len(cycle), -1, dtype=np.int64)
        until[wait] = release[pane[wait] - 2]
        holding = wait & (cycle < until) & (until < NEVER)
        order = np.argsort(cycle[holding], kind="stable")
        starts, reach = cycle[holding][order], np.maximum.accumulate(until[holding][order])
        position = np.searchsorted(starts, cycle, side="right") - 1
        held = np.where(position >= 0, reach[np.maximum(position, 0)] if len(reach) else -1, -1)
        widened = np.maximum(cycle, held) + CLOSE_LATENCY
        if np.array_equal(widened, latest):
            break
        latest = widened
    last = closed_by(latest)

    # An event is classified between its acceptance and the latest cycle, against a current pane from first to last
    return {
        "counted": (pane >= last) & (pane <= first + 2),
        "counted_max": (pane >= first) & (pane <= last + 2),
        "late": pane < first, "late_max": pane < last,
        "early": pane >= last + 3, "early_max": pane >= first + 3, "latest": latest,
    }


def check_timeline(run, reports, fail):
    close_cycle = np.array([cycle for cycle, _ in run.lists["close"]], dtype=np.int64)
    closed = len(close_cycle)
    if [pane for _, pane in run.lists["close"]] != list(range(closed)) or np.any(np.diff(close_cycle) < 0):
        fail("close lines are not panes 0, 1, 2 and so on in cycle order")
        return None, None
    if sum(report.covered for report in reports) != closed:
        fail(f"{closed} panes closed, the report-ends cover {sum(r.covered for r in reports)}")
    if len(run.lists["handover"]) != len(reports):
        fail(f"{len(run.lists['handover'])} hand-overs for {len(reports)} report-ends")

    # Pair every hand-over with the done line after it, and bound the time between them
    handovers = [cycle for cycle, _, _ in run.lists["handover"]]
    dones = [cycle for cycle, in run.lists["done"]]
    held = np.array([cycle for cycle, in run.lists["held"]], dtype=np.int64)
    if len(dones) != len(handovers):
        fail(f"{len(dones)} done lines for {len(handovers)} hand-overs")
    timed, exempt = [], 0
    for index, (handed, done) in enumerate(zip(handovers, dones)):
        following = handovers[index + 1] if index + 1 < len(handovers) else NEVER
        if not handed < done <= following:
            fail(f"done at cycle {done} does not fall after the hand-over at cycle {handed} and by the next one")
        since = handovers[index - 1] if index else -1
        if np.any((held >= since) & (held <= done)):
            exempt += 1
            continue
        timed.append(done - handed)
        if done - handed > REPORT_LIMIT:
            fail(f"the report handed over at cycle {handed} takes {done - handed} cycles to its done line with the "
                 f"output always ready, above {REPORT_LIMIT}")

    # Pair hand-overs with report-ends and take the release of every pane from its done line
    release = np.full(closed + 1, NEVER, dtype=np.int64)
    for index, (report, (cycle, pane, scan)) in enumerate(zip(reports, run.lists["handover"])):
        last = min(report.pane + report.covered, closed) - 1
        if pane != report.pane or scan != (not report.skip) or report.pane >= closed:
            fail(f"hand-over of pane {pane} (scan {scan}) does not match the report-end of pane {report.pane}")
            continue
        report.handover = cycle
        report.done = dones[index] if index < len(dones) else None
        if cycle < close_cycle[report.pane]:
            fail(f"hand-over of pane {pane} at cycle {cycle} before its close at cycle {close_cycle[pane]}")
        if min([report.cycle] + [result.cycle for result in report.results]) < cycle:
            fail(f"records of pane {pane} before its hand-over at cycle {cycle}")
        if report.skip:
            span = close_cycle[report.pane:last + 1]
            around = close_cycle[max(report.pane - 1, 0):last + 2]
            if np.any(span != span[0]) or np.sum(around == span[0]) != len(span):
                fail(f"skip of panes {report.pane} to {last} does not match the cycles of the close lines")
        if report.done is None:
            release[report.pane:last + 1] = report.cycle + CLEAR_CYCLES
            continue
        release[report.pane:last + 1] = report.done

        # A skip holds no slot, so the pane after it may close while the output still holds its record
        if not report.skip and last + 1 < closed and close_cycle[last + 1] + DONE_SLACK < report.done:
            fail(f"pane {last + 1} closes at cycle {close_cycle[last + 1]}, before the report of pane {report.pane} "
                 f"is done at cycle {report.done}")
    release[:closed - 1] = np.minimum(release[:closed - 1], close_cycle[1:])
    run.timed, run.exempt = timed, exempt
    return close_cycle, release


def lowered_marks(run, reports, close_cycle):
    """Panes that a lower threshold must mark and may mark."""
    handed = [(report.handover, report.pane + report.covered - 1) for report in reports if report.handover is not None]
    skips = [(report.handover, report.pane) for report in reports if report.skip and report.handover is not None]
    oldest = lambda cycle: max([last for at, last in handed if at <= cycle], default=-1) + 1
    current = lambda cycle: int(np.searchsorted(close_cycle, cycle, side="right"))
    must, may = set(), set()
    changes = run.lists["threshold"]
    for (_, before), (cycle, value) in zip(changes, changes[1:]):
        if value >= before:
            continue
        stop = min([pane for at, pane in skips if at >= cycle - REGISTER_SLACK], default=NEVER)
        last = min(current(cycle - REGISTER_SLACK) + run.panes, stop - 1)
        must.update(range(oldest(cycle + REGISTER_SLACK), last + 1))
        may.update(range(oldest(cycle - REGISTER_SLACK), current(cycle + REGISTER_SLACK) + run.panes + 1))
    return must, may


def preload_slots(run, close_cycle, fail):
    """Value and cycle of the last preload of every slot, by pane and cell."""
    slots = {}
    for at, bank, row, cell, slot, value in run.lists["preload"]:
        if not (bank < BANKS and row < ROWS and cell < CELLS and slot < SLOTS and value <= MAX32):
            fail(f"preload at cycle {at} names bank {bank}, row {row}, cell {cell}, slot {slot}, value {value}")
            continue
        current = int(np.searchsorted(close_cycle, at, side="right"))
        pane = current + 2 - (current + 2 - slot) % SLOTS
        slots[pane * CODES + (bank * ROWS + row) * CELLS + cell] = (at, value)
    return slots


def judge_record(keep, data):
    """Reason a record is rejected, or None, in the order TKEEP, version, type, reserved."""
    version = field(data, 0, 8)
    if keep != MAX32:
        return "keep"
    if version not in (1, 2):
        return "version"
    if field(data, 8, 8) not in (1, 2, 3):
        return "type"
    reserved = field(data, 112, 16) | (field(data, 176, 16) if version == 2 else field(data, 160, 96))
    return "reserved" if reserved else None


def judge_inputs(run, events, fail, say):
    """The events of the records that pass the checks, with the record counters compared."""
    counters = run.counters
    reasons = Counter()
    ports = Counter()
    versions = Counter()
    judged = []
    for cycle, port, keep, data in run.lists["input"]:
        ports[port] += 1
        reason = judge_record(keep, data)
        if reason:
            reasons[reason] += 1
            continue
        versions[field(data, 0, 8)] += 1
        if field(data, 8, 8) == 3:
            reasons["watermark"] += 1
            continue
        judged.append([cycle, field(data, 8, 8), field(data, 32, 32), field(data, 64, 48)])
    for index, name, seen in ((RECORDS_PORT0, "RECORDS_PORT0", ports[0]), (RECORDS_PORT1, "RECORDS_PORT1", ports[1]),
                              (REJECT_KEEP, "REJECT_KEEP", reasons["keep"]),
                              (REJECT_VERSION, "REJECT_VERSION", reasons["version"]),
                              (REJECT_TYPE, "REJECT_TYPE", reasons["type"]),
                              (REJECT_RESERVED, "REJECT_RESERVED", reasons["reserved"])):
        if counters[index] != seen:
            fail(f"{name} reads {counters[index]}, the records judged here give {seen}")
    marks = counters[WM_IGNORED] + counters[WM_REGRESSED] + counters[WM_ACCEPTED]
    if marks != reasons["watermark"]:
        fail(f"the watermark counters hold {marks}, {reasons['watermark']} watermarks pass the record checks")
    judged = np.array(judged, dtype=np.int64).reshape(-1, 4)
    ordered = [rows[np.lexsort(rows.T[::-1])] for rows in (judged, events)]
    if len(judged) != len(events) or np.any(ordered[0] != ordered[1]):
        fail(f"{len(judged)} events pass the record checks here, the testbench logged {len(events)} other ones")
    say(f"run {run.index}: {len(run.lists['input'])} records judged, {versions[1]} valid of version 1 and "
        f"{versions[2]} of version 2, rejected {reasons['keep']} for TKEEP, {reasons['version']} for the version, "
        f"{reasons['type']} for the type and {reasons['reserved']} for reserved bytes")
    return judged


def check_run(run, say):
    failures = []
    fail = failures.append
    if not 1 <= run.panes <= 6 or not 1 <= run.weight_sel <= 3 or run.length <= 0:
        return [f"run line with P {run.panes}, weight select {run.weight_sel}, pane length {run.length}"]
    reports, results = walk_records(run, fail)
    if run.ending != "end":
        if run.ending is None:
            fail("the run has neither an end nor an abort line")
        say(f"run {run.index}: {'cut by reset' if run.ending else 'unfinished'}, {len(reports)} report-ends and "
            f"{results} results checked for order, ranks and fields")
        return failures
    if run.counters is None:
        return failures + ["the run has no counters line"]
    close_cycle, release = check_timeline(run, reports, fail)
    if close_cycle is None:
        return failures
    counters = run.counters

    # Classify the events, judged here from the records when the file holds them
    events = np.array(run.lists["event"], dtype=np.int64).reshape(-1, 4)
    if run.lists["input"]:
        events = judge_inputs(run, events, fail, say)
    cycle, kind, ad, time = events.T
    pane = np.where(time >= run.origin, (time - run.origin) // run.length, -1)
    weight = ((kind == 1) & (run.weight_sel & 1 > 0)) | ((kind == 2) & (run.weight_sel & 2 > 0))
    fate = classify(run, close_cycle, release, cycle, pane)
    span = {index: (int(fate[name].sum()), int(fate[name + "_max"].sum()))
            for index, name in ((EVENTS_COUNTED, "counted"), (EVENTS_LATE, "late"), (EVENTS_EARLY, "early"))}

    # Check the counters
    flagged = sum(report.incomplete for report in reports)
    if counters[EVENTS_IN] != len(events):
        fail(f"EVENTS_IN reads {counters[EVENTS_IN]}, the file holds {len(events)} events")
    if counters[EVENTS_COUNTED] + counters[EVENTS_LATE] + counters[EVENTS_EARLY] != counters[EVENTS_IN]:
        fail("EVENTS_COUNTED + EVENTS_LATE + EVENTS_EARLY differs from EVENTS_IN")
    for index, (low, high) in span.items():
        if not low <= counters[index] <= high:
            fail(f"{COUNTER_NAMES[index]} reads {counters[index]}, the events allow {low} to {high}")
    if counters[ADMISSIONS] != counters[EVICTIONS]:
        fail(f"ADMISSIONS {counters[ADMISSIONS]} and EVICTIONS {counters[EVICTIONS]} differ at the end")
    for index, name, seen in ((REPORTS, "REPORTS", len(reports)), (PANES_CLOSED, "PANES_CLOSED", len(reports)),
                              (RESULT_RECORDS, "RESULT_RECORDS", results),
                              (INCOMPLETE_REPORTS, "INCOMPLETE_REPORTS", flagged),
                              (SKIP_AHEADS, "SKIP_AHEADS", sum(report.skip for report in reports))):
        if counters[index] != seen:
            fail(f"{name} reads {counters[index]}, the records give {seen}")
    if counters[REFUSALS] and (counters[ADMISSIONS] < CANDIDATES or not flagged):
        fail(f"{counters[REFUSALS]} refusals with {counters[ADMISSIONS]} admissions and {flagged} incomplete reports")

    # Settle the uncertain events when the counted total leaves one choice
    lower, upper = fate["counted"] & weight, fate["counted_max"] & weight
    settled = counters[EVENTS_COUNTED] in span[EVENTS_COUNTED] and span[EVENTS_COUNTED][0] < span[EVENTS_COUNTED][1]
    if counters[EVENTS_COUNTED] == span[EVENTS_COUNTED][0]:
        upper = lower
    elif counters[EVENTS_COUNTED] == span[EVENTS_COUNTED][1]:
        lower = upper

    # Sum slots per pane and cell, and true counts per pane and key
    keys, key_of_event = np.unique(ad, return_inverse=True)
    key_codes = cell_codes(keys)
    key_bank = key_codes[:, 0] // (ROWS * CELLS)
    chosen = np.nonzero(upper)[0]
    event_slots = (pane[chosen, None] * CODES + key_codes[key_of_event[chosen]]).ravel()
    preloads = preload_slots(run, close_cycle, fail)
    slot_ids, inverse = np.unique(np.concatenate([event_slots, np.array(list(preloads), dtype=np.int64)]),
                                  return_inverse=True)
    inverse = inverse[:len(event_slots)]
    slot_low = np.minimum(np.bincount(inverse, np.repeat(lower[chosen], ROWS), len(slot_ids)), MAX32).astype(np.int64)
    slot_high = np.minimum(np.bincount(inverse, minlength=len(slot_ids)), MAX32).astype(np.int64)

    # Set the preloaded slots, keeping only the events that can have been counted after the preload
    touched = np.zeros(len(slot_ids), dtype=bool)
    for slot_id, (at, value) in preloads.items():
        position = np.searchsorted(slot_ids, slot_id)
        members = np.repeat(chosen, ROWS)[inverse == position]
        after = cycle[members] > at
        maybe = fate["latest"][members] + PRELOAD_SLACK >= at
        slot_low[position] = min(value + int(np.sum(lower[members] & after)), MAX32)
        slot_high[position] = min(value + int(np.sum(maybe)), MAX32)
        touched[position] = True
    pair_ids, inverse = np.unique(pane[chosen] * len(keys) + key_of_event[chosen], return_inverse=True)
    pair_low = np.bincount(inverse, lower[chosen], len(pair_ids))
    first_seen = np.full(len(keys), NEVER, dtype=np.int64)
    np.minimum.at(first_seen, key_of_event[chosen], cycle[chosen])

    # Check every report against the sketch
    must_marks, may_marks = lowered_marks(run, reports, close_cycle)
    overestimates, bounds, must_total = [], [], 0
    for report in reports:
        if report.handover is None:
            continue
        hand, pane_c, threshold = report.handover, report.pane, report.threshold
        where = f"report of pane {pane_c}"
        if threshold not in in_force(run.lists["threshold"], hand - REGISTER_SLACK, hand + REGISTER_SLACK):
            fail(f"{where}: T {threshold} was not in force at the hand-over")
        if report.incomplete and not counters[REFUSALS] and pane_c not in may_marks:
            fail(f"{where}: incomplete with no refusal and no lower T")
        if report.skip:
            continue
        if not report.incomplete and pane_c in must_marks:
            fail(f"{where}: not flagged incomplete, although T was lowered before it")
        sizes = [size for size in in_force(run.lists["topk"], hand - REGISTER_SLACK, hand)
                 if report.count == min(size, report.above)]
        if not sizes:
            fail(f"{where}: {report.count} results with {report.above} above T, "
                 f"K was {in_force(run.lists['topk'], hand, hand)}")

        # Sum the window per cell and per key
        first_pane = pane_c - run.panes + 1
        low_end, high_end = np.searchsorted(slot_ids, [first_pane * CODES, (pane_c + 1) * CODES])
        cells, inverse = np.unique(slot_ids[low_end:high_end] % CODES, return_inverse=True)
        cell_low = np.bincount(inverse, slot_low[low_end:high_end], len(cells))
        cell_high = np.bincount(inverse, slot_high[low_end:high_end], len(cells))
        full_low, full_high = np.zeros(len(cells), dtype=bool), np.zeros(len(cells), dtype=bool)
        np.logical_or.at(full_low, inverse, slot_low[low_end:high_end] >= MAX32)
        np.logical_or.at(full_high, inverse, slot_high[low_end:high_end] >= MAX32)
        preloaded = np.zeros(len(cells), dtype=bool)
        np.logical_or.at(preloaded, inverse, touched[low_end:high_end])
        low_end, high_end = np.searchsorted(pair_ids, [first_pane * len(keys), (pane_c + 1) * len(keys)])
        window_keys = pair_ids[low_end:high_end] % len(keys)
        true_low = np.bincount(window_keys, pair_low[low_end:high_end], len(keys))
        bank_events = np.bincount(key_bank[window_keys], pair_low[low_end:high_end], BANKS)

        def estimate(indices):
            codes = key_codes[indices]
            position = np.minimum(np.searchsorted(cells, codes), max(len(cells) - 1, 0))
            found = (cells[position] == codes) if len(cells) else np.zeros(codes.shape, dtype=bool)
            pick = lambda values, empty: np.where(found, values[position] if len(cells) else empty, empty)
            return (pick(cell_low, 0).min(axis=1), pick(cell_high, 0).min(axis=1),
                    pick(full_high, False).any(axis=1), pick(full_low, False).any(axis=1),
                    pick(preloaded, False).any(axis=1))

        # Check every result
        listed = np.array([result.key for result in report.results], dtype=np.int64)
        index = np.minimum(np.searchsorted(keys, listed), len(keys) - 1)
        known = (keys[index] == listed) & (first_seen[index] < hand) if len(keys) else np.zeros(len(listed), dtype=bool)
        for result in np.array(report.results)[~known]:
            fail(f"{where}: ad {result.key} had no counted event before the hand-over")
        low, high, may_full, must_full, loaded = estimate(index[known])
        for result, key_index, low_value, high_value, maybe, surely, direct in zip(
                np.array(report.results)[known], index[known], low, high, may_full, must_full, loaded):
            if not low_value <= result.estimate <= high_value:
                fail(f"{where}: ad {result.key} has estimate {result.estimate}, the events give {int(low_value)} "
                     f"to {int(high_value)}")
            if result.estimate < threshold:
                fail(f"{where}: ad {result.key} has estimate {result.estimate} below T {threshold}")
            saturated = bool(result.flags & FLAG_SATURATED)
            if (saturated and not maybe) or (surely and not saturated):
                fail(f"{where}: ad {result.key} has the saturated flag {result.flags & FLAG_SATURATED}")
            # Preloaded cells are no sketch noise, so they stay out of the overestimate figures
            if not direct:
                overestimates.append(result.estimate - true_low[key_index])
                bounds.append(np.e * bank_events[key_bank[key_index]] / CELLS)

        # Check that every key of the guarantee is listed
        eligible = np.nonzero(first_seen < hand)[0]
        possible = int(np.sum(estimate(eligible)[1] >= threshold))
        if report.above > min(BANKS * CANDIDATES, possible):
            fail(f"{where}: {report.above} keys above T, at most {possible} can be")
        if report.incomplete:
            continue
        must = np.nonzero(true_low >= threshold)[0]
        must_total += len(must)
        if report.above < len(must):
            fail(f"{where}: {report.above} keys above T, {len(must)} keys have a true count of at least T")
        missing = must[~np.isin(keys[must], listed)]
        if len(missing):
            last = report.results[-1] if report.results else None
            full = last is not None and report.count in sizes
            lowest = estimate(missing)[0]
            wrong = [int(keys[i]) for i, value in zip(missing, lowest)
                     if not full or value > last.estimate or (value == last.estimate and keys[i] < last.key)]
            if wrong:
                fail(f"{where}: {len(wrong)} keys with a true count of at least T {threshold} are missing, "
                     f"first ad {wrong[0]}")

    # Report the figures
    say(f"run {run.index}: {len(events)} events, counted {span[EVENTS_COUNTED][0]} to {span[EVENTS_COUNTED][1]}, "
        f"late {span[EVENTS_LATE][0]} to {span[EVENTS_LATE][1]}, early {span[EVENTS_EARLY][0]} to "
        f"{span[EVENTS_EARLY][1]}{', settled by EVENTS_COUNTED' if settled else ''}; {len(reports)} report-ends "
        f"({counters[SKIP_AHEADS]} skips, {flagged} incomplete), {results} results; hand-over to done at most "
        f"{max(run.timed, default=0)} cycles over {len(run.timed)} reports with the output ready, {run.exempt} "
        f"with the output held")
    if overestimates:
        say(f"MEASURED hh_groupby run={run.index} results={len(overestimates)} overestimate_mean="
            f"{np.mean(overestimates):.2f} overestimate_max={int(np.max(overestimates))} count_min_bound_mean="
            f"{np.mean(bounds):.2f} count_min_bound_max={np.max(bounds):.2f} must_report_keys={must_total}")
    return failures


def check_lines(lines, say):
    runs, failures = read_runs(lines)
    for run in runs:
        failures += [f"run {run.index}: {text}" for text in check_run(run, say)]
    if not any(run.ending == "end" for run in runs):
        failures.append("no run in the file ended normally")
    return runs, failures


def check_file(path, say=print):
    try:
        lines = Path(path).read_text().splitlines()
    except OSError as error:
        lines, failures = [], [f"cannot read {path}: {error}"]
    else:
        runs, failures = check_lines(lines, say)
    for text in failures[:FAILURES_SHOWN]:
        say(f"hh-groupby: {text}")
    if len(failures) > FAILURES_SHOWN:
        say(f"hh-groupby: {len(failures) - FAILURES_SHOWN} more failures not shown")
    ended = sum(run.ending == "end" for run in runs) if lines else 0
    say(f"hh-groupby: {len(runs) if lines else 0} runs ({ended} checked in full), {len(failures)} failures, "
        f"{'FAILED' if failures else 'passed'}")
    return failures


class Engine:
    """Transaction model of the engine, used to write the self-test file."""

    def __init__(self, run, threshold, topk, cycle):
        self.lines, self.cells_of = [], {}
        self.origin, self.length, self.lateness, self.panes, self.weight_sel = run
        self.threshold, self.topk = threshold, topk
        self.slots = np.zeros((BANKS, ROWS, CELLS, SLOTS), dtype=np.int64)
        self.slot_data = [0] * SLOTS
        self.tables = [[None] * CANDIDATES for _ in range(BANKS)]
        self.counters = [0] * COUNTERS
        self.current, self.released, self.handed = 0, 1, -1
        self.busy_until, self.opens, self.due, self.force_pane = -1, None, None, None
        self.draining, self.drain_closes, self.drained = False, 0, False
        self.marks, self.lowered = set(), set()
        self.lane, self.history, self.reports = deque(), {}, []
        self.slow, self.skip_hold, self.skip_done = (), 0, -1
        self.emit(cycle, "run " + " ".join(map(str, run)))
        self.emit(cycle, f"threshold {cycle} {threshold}")
        self.emit(cycle, f"topk {cycle} {topk}")

    def emit(self, cycle, text):
        self.lines.append((cycle, len(self.lines), text))

    def start(self, pane):
        return self.origin + pane * self.length

    def cells(self, key):
        if key not in self.cells_of:
            value = key ^ (key >> 16)
            value = (value * 0x85EBCA6B) & MAX32
            value ^= value >> 13
            value = (value * 0xC2B2AE35) & MAX32
            value ^= value >> 16
            self.cells_of[key] = (value & (BANKS - 1), [sum((bin(key & mask).count("1") & 1) << bit
                                                            for bit, mask in enumerate(row)) for row in ROW_MATRIX])
        return self.cells_of[key]

    def estimate(self, key, first, last):
        bank, cells = self.cells(key)
        rows = self.slots[bank, np.arange(ROWS), cells][:, [pane % SLOTS for pane in range(first, last + 1)]]
        return int(rows.sum(axis=1).min()), bool((rows == MAX32).any())

    def write(self, cycle, name, value):
        self.emit(cycle, f"{name} {cycle} {value}")
        if name == "topk":
            self.topk = value
            return
        if value < self.threshold:
            marked = range(self.handed + 1, self.current + self.panes + 1)
            self.marks.update(marked)
            self.lowered.update(marked)
        self.threshold = value

    def step(self, cycle, arrivals, watermark):
        # Release the pane of the last report, hand over, then close or skip
        if self.opens is not None and cycle >= self.busy_until:
            self.released, self.opens = self.opens, None
        if self.due and cycle >= self.due[0]:
            self.report(cycle, self.due[1])
        if self.due is None and cycle >= self.busy_until:
            by_watermark = watermark >= self.start(self.current + 1) + self.lateness and not self.draining
            passed_both = watermark >= self.start(self.current + 2) + self.lateness
            if self.draining:
                if self.drain_closes == 0 or any(self.slot_data):
                    self.drain_closes += 1
                    self.close(cycle, False)
                else:
                    self.drained = True
            elif not any(self.slot_data) and not self.lane and passed_both:
                self.skip(cycle, watermark)
            elif by_watermark or self.force_pane == self.current:
                self.close(cycle, not by_watermark)

        # Accept while the lane has room and classify its head
        while arrivals and len(self.lane) < LANE_DEPTH:
            kind, key, time = arrivals.popleft()
            self.emit(cycle, f"event {cycle} {kind} {key} {time}")
            self.counters[0] += 1
            self.counters[EVENTS_IN] += 1
            self.lane.append((cycle + 4, kind, key, time))
        if self.lane and self.lane[0][0] <= cycle:
            self.classify()

    def classify(self):
        _, kind, key, time = self.lane[0]
        pane = (time - self.origin) // self.length if time >= self.origin else -1
        if pane < self.current:
            self.counters[EVENTS_LATE] += 1
        elif pane >= self.current + 3:
            self.counters[EVENTS_EARLY] += 1
        elif pane > self.released:
            if pane == self.current + 2:
                self.force_pane = self.current
            return
        else:
            self.count(pane, kind, key)
        self.lane.popleft()

    def count(self, pane, kind, key):
        self.counters[EVENTS_COUNTED] += 1
        if not self.weight_sel >> (kind - 1) & 1:
            return
        bank, cells = self.cells(key)
        for row in range(ROWS):
            slot = (bank, row, cells[row], pane % SLOTS)
            self.slots[slot] = min(self.slots[slot] + 1, MAX32)
        self.slot_data[pane % SLOTS] += 1
        self.history.setdefault(pane, Counter())[key] += 1
        table = self.tables[bank]
        if self.estimate(key, pane - self.panes + 1, pane + 1)[0] < self.threshold or key in table:
            return
        if None in table:
            table[table.index(None)] = key
            self.counters[ADMISSIONS] += 1
        else:
            self.counters[REFUSALS] += 1
            self.marks.update(range(pane, pane + self.panes + 1))

    def close(self, cycle, forced):
        self.emit(cycle, f"close {cycle} {self.current}")
        self.counters[PANES_CLOSED] += 1
        self.counters[FORCE_CLOSES] += forced
        self.due, self.force_pane = (max(cycle + 2, self.skip_done), self.current), None
        self.current += 1

    def report(self, cycle, pane):
        self.emit(cycle, f"handover {cycle} {pane} 1")
        self.due, self.handed = None, pane
        threshold, topk, panes = self.threshold, self.topk, self.panes

        # Probe every candidate, evict and rank
        ranked = []
        for table in self.tables:
            for entry, key in enumerate(table):
                if key is None:
                    continue
                value, saturated = self.estimate(key, pane - panes + 1, pane)
                if self.estimate(key, pane - panes + 2, pane + 2)[0] < threshold:
                    table[entry] = None
                    self.counters[EVICTIONS] += 1
                if value >= threshold:
                    ranked.append((-value, key, saturated))
        ranked.sort()
        incomplete = pane in self.marks
        self.marks.discard(pane)

        # Write the results and the report-end
        truth = sum((self.history.get(old, Counter()) for old in range(pane - panes + 1, pane + 1)), Counter())
        out = cycle + 1
        for rank, (value, key, saturated) in enumerate(ranked[:topk], 1):
            record = KIND_RESULT | saturated << 8 | rank << 16 | panes << 24 | pane << 32 | key << 64 | -value << 96
            self.emit(out, f"record {out} {record:064x}")
            out += 1
        count = min(topk, len(ranked))
        end = (KIND_REPORT_END | (FLAG_INCOMPLETE << 8 if incomplete else 0) | count << 16 | panes << 24 | pane << 32
               | len(ranked) << 64 | 1 << 96 | threshold << 128 | (self.start(pane) & MAX48) << 208)
        self.emit(out, f"record {out} {end:064x}")
        self.counters[REPORTS] += 1
        self.counters[RESULT_RECORDS] += count
        self.counters[INCOMPLETE_REPORTS] += incomplete
        self.reports.append({"pane": pane, "incomplete": incomplete, "count": count, "topk": topk,
                             "threshold": threshold, "truth": [truth[key] for _, key, _ in ranked[:topk]]})

        # Clear the oldest slot of the window, a cell per cycle when it holds data, then release pane c+2
        oldest = (pane - panes + 1) % SLOTS
        self.busy_until, self.opens = out + 2 + (CELLS if self.slot_data[oldest] else 0), pane + 2
        if pane in self.slow:
            self.busy_until += REPORT_LIMIT
        self.emit(self.busy_until, f"done {self.busy_until}")
        self.slots[:, :, :, oldest] = 0
        self.slot_data[oldest] = 0

    def skip(self, cycle, watermark):
        target = (watermark - self.lateness - self.origin) // self.length
        first = self.current
        for pane in range(first, target):
            self.emit(cycle, f"close {cycle} {pane}")
        self.emit(cycle + 1, f"handover {cycle + 1} {first} 0")
        if self.skip_hold:
            self.emit(cycle + 2, f"held {cycle + 2}")
        end = (KIND_REPORT_END | FLAG_SKIP << 8 | self.panes << 24 | first << 32 | (target - first) << 96
               | self.threshold << 128 | (self.start(first) & MAX48) << 208)
        self.emit(cycle + 2 + self.skip_hold, f"record {cycle + 2 + self.skip_hold} {end:064x}")
        for index in (PANES_CLOSED, SKIP_AHEADS, REPORTS):
            self.counters[index] += 1
        if any(key is not None for table in self.tables for key in table):
            raise RuntimeError("the model skipped with candidates left")
        self.marks.clear()
        self.current, self.handed, self.force_pane = target, target - 1, None
        # The skip holds no slot, so only the next hand-over waits for its record to leave
        self.busy_until, self.opens, self.skip_done = cycle + 3, target + 1, cycle + 3 + self.skip_hold
        self.emit(self.skip_done, f"done {self.skip_done}")

    def preload(self, cycle, key, pane, value):
        bank, cells = self.cells(key)
        for row in range(ROWS):
            self.slots[bank, row, cells[row], pane % SLOTS] = value
            self.emit(cycle, f"preload {cycle} {bank} {row} {cells[row]} {pane % SLOTS} {value}")
        self.slot_data[pane % SLOTS] += 1


def drive(rng, start, run, threshold, topk, cycles, keys, skew, load, gap=None, forces=(), writes=(), preloads=(),
          slow=(), cut=None, skip_hold=0):
    """Run the model on synthetic traffic and return its lines and facts."""
    engine = Engine(run, threshold, topk, start)
    engine.slow, engine.skip_hold = slow, skip_hold
    origin, length = run[0], run[1]
    base = lambda cycle: (origin - length // 2 + (cycle - start) // 2
                          + (gap[1] * length if gap and cycle >= gap[0] else 0))
    watermark = lambda cycle: max(base(max(cycle - 300, start)) - 50, 0)
    cycle, arrivals = start, deque()
    for cycle in range(start, start + cycles):
        for when, name, value in writes:
            if when == cycle:
                engine.write(cycle, name, value)
        if not (gap and gap[0] <= cycle < gap[0] + gap[2]) and rng.random() < load:
            now, roll = base(cycle), rng.random()
            if roll < 0.02:
                time = now - rng.randint(length + length // 2, 3 * length)
            elif roll < 0.03:
                time = now + rng.randint(4 * length, 8 * length)
            else:
                time = now - rng.randint(0, length // 10)
            arrivals.append((1 if rng.random() < 0.8 else 2, keys[int(len(keys) * rng.random() ** skew)], max(time, 0)))
        for when, index, ahead, value in preloads:
            if when == cycle:
                engine.preload(cycle, keys[index], engine.current + ahead, value)
        if cycle in forces:
            arrivals.append((1, keys[0], engine.start(engine.current + 2) + 5))
        engine.step(cycle, arrivals, watermark(cycle))
        if cycle == cut:
            engine.emit(cycle, "abort")
            return [text for at, _, text in sorted(engine.lines) if at <= cycle], engine

    # Let the lane empty with the watermark held, then drain
    frozen, stop = watermark(cycle), cycle + 100000
    while not engine.drained:
        cycle += 1
        if cycle > stop:
            raise RuntimeError("the model did not drain")
        if not arrivals and not engine.lane and engine.due is None and cycle >= engine.busy_until:
            engine.draining = True
        engine.step(cycle, arrivals, frozen)
    engine.emit(cycle, "counters " + " ".join(map(str, engine.counters)))
    engine.emit(cycle, "end")
    return [text for _, _, text in sorted(engine.lines)], engine


def synthesize():
    rng = random.Random(11)
    keys = rng.sample(range(1 << 32), 3000)
    first, engine = drive(rng, 100, (5000, 1000, 100, 3, 3), 12, 16, 26000, keys, 4, 0.33,
                          gap=(14000, 6, 5000), forces=(6100, 21300),
                          writes=((9000, "threshold", 9), (11000, "threshold", 14), (17000, "topk", 6)),
                          preloads=((3000, 0, 0, MAX32 - 2), (3000, 1, 1, 700)))
    second, refusing = drive(rng, 40000, (100000, 400, 50, 2, 3), 2, 8, 8000, keys[:400], 1, 0.35)
    third, _ = drive(rng, 60000, (0, 300, 20, 6, 1), 5, 3, 6000, keys, 3, 0.3, cut=64200)
    return first + second + third, engine, refusing


def report_done_before_close(lines, after=0, delay=300):
    """Line of the done of a report, not a skip, after a cycle, that the next close follows within the delay."""
    scan, done = None, None
    for at, line in enumerate(lines):
        fields = line.split()
        if fields[0] == "handover":
            scan = fields[3] == "1"
        elif fields[0] == "done":
            done = at if scan and int(fields[1]) > after else None
        elif fields[0] == "close" and done is not None:
            if int(fields[1]) + DONE_SLACK < int(lines[done].split()[1]) + delay:
                return done
            done = None
    raise RuntimeError("no report is done shortly before the next close")


def closes_during_skips(lines):
    """Closes between the hand-over of a skip and its done line, less the slack, and the last skip's done."""
    found, skip_from, closes, last_done = [], None, [], 0
    for line in lines:
        fields = line.split()
        if fields[0] == "handover":
            skip_from, closes = (int(fields[1]) if fields[3] == "0" else None), []
        elif fields[0] == "close" and skip_from is not None:
            closes.append(int(fields[1]))
        elif fields[0] == "done" and skip_from is not None:
            found += [at for at in closes if skip_from < at < int(fields[1]) - DONE_SLACK]
            skip_from, last_done = None, int(fields[1])
    return found, last_done


def with_inputs(lines, rng):
    """The first run of a file with an input line for every event and one reject of each reason."""
    copy, index = [], 0
    end = lines.index("end")
    rejects = Counter()
    for line in lines[:end]:
        copy.append(line)
        fields = line.split()
        if fields[0] != "event":
            continue
        cycle, kind, key, time = (int(value) for value in fields[1:])
        record = 1 | kind << 8 | rng.randrange(16) << 16 | key << 32 | time << 64 | rng.randrange(1 << 32) << 128
        if index % 2:
            record = record + 1 | rng.randrange(1 << 16) << 160 | rng.randrange(1, 1 << 64) << 192
        copy.append(f"input {cycle} {index % 2} ffffffff {record:064x}")
        index += 1
    for reason, record in (("version", 3), ("reserved", 2 | 1 << 8 | 1 << 176), ("reserved", 1 | 2 << 8 | 1 << 200),
                           ("type", 2 | 7 << 8)):
        copy.insert(2, f"input {copy[2].split()[1]} 1 ffffffff {record:064x}")
        rejects[reason] += 1
    copy.insert(2, f"input {copy[2].split()[1]} 0 0000ffff {1:064x}")
    rejects["keep"] += 1
    counters = [int(value) for value in lines[end - 1].split()[1:]]
    counters[RECORDS_PORT0] = (index + 1) // 2 + 1
    counters[RECORDS_PORT1] = index // 2 + 4
    for position, reason in ((REJECT_VERSION, "version"), (REJECT_TYPE, "type"), (REJECT_RESERVED, "reserved"),
                             (REJECT_KEEP, "keep")):
        counters[position] = rejects[reason]
    copy[-1] = "counters " + " ".join(str(value) for value in counters)
    return copy + ["end"]


def selftest():
    lines, engine, refusing = synthesize()
    print(f"self-test: model wrote {len(lines)} lines in 3 runs, run 0 with {len(engine.reports)} reports and "
          f"{engine.counters[REFUSALS]} refusals, run 1 with {refusing.counters[REFUSALS]} refusals")
    problems = []
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / "selftest.events"
        path.write_text("\n".join(lines) + "\n")
        if check_file(path):
            problems.append("the model's own file failed")

    # Pick a complete report that lists fewer than K keys, led by a key of the guarantee
    pick = next((report for report in engine.reports if not report["incomplete"]
                 and 2 <= report["count"] < report["topk"] and report["truth"][0] >= report["threshold"]), None)
    lowered = next((report for report in engine.reports
                    if report["pane"] in engine.lowered and report["incomplete"]), None)
    if pick is None or lowered is None or not refusing.counters[REFUSALS]:
        problems.append("the model traffic lacks a report for one of the corruptions")
        pick = lowered = engine.reports[0]

    def locate(copy, pane, kind, rank=None):
        values = [(at, int(line.split()[2], 16)) for at, line in enumerate(copy) if line.startswith("record")]
        return next(at for at, value in values if field(value, 0, 8) == kind and field(value, 32, 32) == pane
                    and (rank is None or field(value, 16, 8) == rank))

    def rewrite(copy, at, change):
        tag, cycle, text = copy[at].split()
        copy[at] = f"{tag} {cycle} {change(int(text, 16)):064x}"

    def counter(copy, index, change):
        at = next(at for at, line in enumerate(copy) if line.startswith("counters"))
        values = copy[at].split()
        values[index + 1] = str(int(values[index + 1]) + change)
        copy[at] = " ".join(values)

    def wrong_estimate(copy):
        rewrite(copy, locate(copy, pick["pane"], KIND_RESULT, 1), lambda value: value + (1 << 96))

    def rank_order(copy):
        first, second = locate(copy, pick["pane"], KIND_RESULT, 1), locate(copy, pick["pane"], KIND_RESULT, 2)
        copy[first], copy[second] = copy[second], copy[first]

    def missing_key(copy):
        del copy[locate(copy, pick["pane"], KIND_RESULT, 1)]
        for rank in range(2, pick["count"] + 1):
            rewrite(copy, locate(copy, pick["pane"], KIND_RESULT, rank), lambda value: value - (1 << 16))
        rewrite(copy, locate(copy, pick["pane"], KIND_REPORT_END), lambda value: value - (1 << 16) - (1 << 64))
        counter(copy, RESULT_RECORDS, -1)

    def wrong_counter(copy):
        counter(copy, EVICTIONS, -1)

    def late_result(copy):
        line = copy.pop(locate(copy, pick["pane"], KIND_RESULT, 1))
        copy.insert(locate(copy, pick["pane"], KIND_REPORT_END) + 1, line)

    def lost_mark(copy):
        rewrite(copy, locate(copy, lowered["pane"], KIND_REPORT_END), lambda value: value & ~(FLAG_INCOMPLETE << 8))
        counter(copy, INCOMPLETE_REPORTS, -1)

    def lost_preload(copy):
        copy[:] = [line for line in copy if not line.startswith("preload")]

    def early_close(copy, after=0, delay=300):
        at = report_done_before_close(copy, after, delay)
        copy[at] = f"done {int(copy[at].split()[1]) + delay}"

    # Every corrupted copy must fail with the expected message
    corruptions = [("wrong estimate", wrong_estimate, "has estimate"), ("wrong rank order", rank_order, "ranks"),
                   ("missing must-report key", missing_key, "are missing"),
                   ("wrong counter", wrong_counter, "EVICTIONS"),
                   ("result after its report-end", late_result, "before the report-end"),
                   ("lost incomplete flag", lost_mark, "not flagged incomplete"),
                   ("lost preload", lost_preload, "has estimate"),
                   ("close before the report is done", early_close, "before the report of pane")]
    for name, corrupt, expected in corruptions:
        copy = list(lines)
        corrupt(copy)
        failures = check_lines(copy, lambda text: None)[1]
        caught = [text for text in failures if expected in text]
        print(f"self-test: {name}: {len(failures)} failures, {'caught: ' + caught[0] if caught else 'NOT CAUGHT'}")
        if not caught:
            problems.append(name)

    # A report slower than the bound fails unless the output was held during it
    rng = random.Random(5)
    slow, _ = drive(rng, 80000, (0, 2000, 50, 1, 3), 4, 8, 9000, rng.sample(range(1 << 32), 200), 1, 0.3, slow=(1,))
    handed = next(at for at, line in enumerate(slow) if line.startswith("handover") and line.split()[2] == "1")
    failures = check_lines(slow, lambda text: None)[1]
    caught = [text for text in failures if "above" in text]
    print(f"self-test: slow report: {len(failures)} failures, {'caught: ' + caught[0] if caught else 'NOT CAUGHT'}")
    if not caught:
        problems.append("slow report")
    slow.insert(handed + 1, f"held {slow[handed].split()[1]}")
    failures = check_lines(slow, lambda text: None)[1]
    print(f"self-test: slow report with the output held: {len(failures)} failures")
    if failures:
        problems.append("slow report with the output held")

    # A pane may close while the output holds the skip's record, but not while it holds a report
    rng = random.Random(7)
    held_skip, _ = drive(rng, 120000, (5000, 1000, 100, 3, 3), 12, 16, 26000, rng.sample(range(1 << 32), 1000), 4,
                         0.33, gap=(134000, 6, 5000), skip_hold=3000)
    during, skip_done = closes_during_skips(held_skip)
    failures = check_lines(held_skip, lambda text: None)[1]
    print(f"self-test: close during a held skip: {len(during)} closes inside the skip, {len(failures)} failures"
          f"{': ' + failures[0] if failures else ''}")
    if not during or failures:
        problems.append("close during a held skip")
    copy = list(held_skip)
    early_close(copy, skip_done, 1000)
    failures = check_lines(copy, lambda text: None)[1]
    caught = [text for text in failures if "before the report of pane" in text]
    print(f"self-test: close during a report after a held skip: {len(failures)} failures, "
          f"{'caught: ' + caught[0] if caught else 'NOT CAUGHT'}")
    if not caught:
        problems.append("close during a report after a held skip")
    # Records judged here: version 2 counted as valid, and a reserved byte of either version caught
    judged = with_inputs(lines, random.Random(3))
    failures = check_lines(judged, lambda text: None)[1]
    print(f"self-test: file with input lines: {len(failures)} failures{': ' + failures[0] if failures else ''}")
    if failures:
        problems.append("file with input lines")
    for name, offset in (("version 2 with byte 22 set", 176), ("version 1 with byte 25 set", 200)):
        copy = list(judged)
        version = 2 if offset == 176 else 1
        inputs = [(at, copy[at].split()) for at, line in enumerate(copy) if line.startswith("input")]
        at, (tag, cycle, port, keep, text) = next((at, fields) for at, fields in inputs
                                                  if judge_record(int(fields[3], 16), int(fields[4], 16)) is None
                                                  and field(int(fields[4], 16), 0, 8) == version)
        copy[at] = f"{tag} {cycle} {port} {keep} {int(text, 16) | 1 << offset:064x}"
        failures = check_lines(copy, lambda text: None)[1]
        caught = [text for text in failures if "pass the record checks" in text]
        print(f"self-test: {name}: {len(failures)} failures, {'caught: ' + caught[0] if caught else 'NOT CAUGHT'}")
        if not caught:
            problems.append(name)
    checks = len(corruptions) + 7
    print(f"self-test: {checks - len(problems)} of {checks} checks passed, "
          f"{'FAILED: ' + ', '.join(problems) if problems else 'passed'}")
    return 1 if problems else 0


def main():
    if sys.argv[1:] == ["--selftest"]:
        return selftest()
    if len(sys.argv) != 2:
        print("usage: hh_groupby.py EVENT_FILE | --selftest")
        return 2
    return 1 if check_file(sys.argv[1]) else 0


if __name__ == "__main__":
    sys.exit(main())
