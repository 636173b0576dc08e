#!/usr/bin/env python3
"""Distinct-user counter check of a top-level event file"""

import random
import sys
import tempfile
from collections import Counter, deque
from pathlib import Path

import numpy as np

from du_model import FLAG_LINEAR, FLAG_SATURATED, FULL, check_constants, hash_user, hash_users, index_rank, user_for

MAX32 = (1 << 32) - 1
MAX48 = (1 << 48) - 1
CAMPAIGNS = 1024
M = FULL.m
RANK_MAX = FULL.rank_max
RESULT_LAG = 8
BEATS = 7
BEAT_REGISTERS = 37
CLOSE_LATENCY = 232
FLUSH_LIMIT = 8192 + 128
EMPTY_FLUSH_LIMIT = 32
DONE_SLACK = 2
LANE_DEPTH = 8
SOURCES = 64
NEVER = 1 << 62
FAILURES_SHOWN = 25

KIND_RESULT = 0x21
KIND_WINDOW_END = 0x22
KIND_EXPORT = 0x23
FLAG_SKIP = 1

COUNTER_NAMES = ("RECORDS_PORT0", "RECORDS_PORT1", "EVENTS_IN", "EVENTS_COUNTED", "EVENTS_LATE", "EVENTS_EARLY",
                 "REJECT_VERSION", "REJECT_TYPE", "REJECT_RESERVED", "REJECT_KEEP", "NO_USER", "CAMPAIGN_RANGE",
                 "FILTERED", "WM_IGNORED", "WM_REGRESSED", "WM_ACCEPTED", "WINDOWS_CLOSED", "FORCE_CLOSES",
                 "SKIP_AHEADS", "BACKPRESSURE_PORT0", "BACKPRESSURE_PORT1", "RESULT_RECORDS", "EXPORT_BEATS",
                 "SATURATIONS", "WINDOW_END_RECORDS")
(RECORDS_PORT0, RECORDS_PORT1, EVENTS_IN, EVENTS_COUNTED, EVENTS_LATE, EVENTS_EARLY, REJECT_VERSION, REJECT_TYPE,
 REJECT_RESERVED, REJECT_KEEP, NO_USER, CAMPAIGN_RANGE, FILTERED, WM_IGNORED, WM_REGRESSED, WM_ACCEPTED,
 WINDOWS_CLOSED, FORCE_CLOSES, SKIP_AHEADS, BACKPRESSURE_PORT0, BACKPRESSURE_PORT1, RESULT_RECORDS, EXPORT_BEATS,
 SATURATIONS, WINDOW_END_RECORDS) = range(len(COUNTER_NAMES))
COUNTERS = len(COUNTER_NAMES)

# Record checks in the order that decides the counter of a record
REASON_COUNTERS = (("keep", REJECT_KEEP), ("version", REJECT_VERSION), ("type", REJECT_TYPE),
                   ("reserved", REJECT_RESERVED), ("no_user", NO_USER), ("campaign", CAMPAIGN_RANGE),
                   ("filtered", FILTERED))

HEX_DIGITS = set("0123456789abcdefABCDEF")
HEX_FIELDS = {("record", 1), ("input", 2), ("input", 3)}
LINE_FIELDS = {"run": 5, "input": 4, "close": 2, "handover": 3, "done": 1, "held": 1, "record": 2,
               "counters": COUNTERS, "end": 0, "abort": 0}
LISTS = ("input", "close", "handover", "done", "held", "record")


class Run:
    def __init__(self, index, values):
        self.index = index
        self.origin, self.length, self.lateness, self.type_sel, self.export = values
        self.lists = {tag: [] for tag in LISTS}
        self.counters = None
        self.ending = None
        self.timed, self.exempt = [], 0

    def start(self, window):
        return (self.origin + window * self.length) & MAX48


class Result:
    def __init__(self, cycle, value):
        self.cycle = cycle
        self.flags, self.campaign, self.window = field(value, 8, 8), field(value, 16, 16), field(value, 32, 32)
        self.estimate, self.zeros, self.z = field(value, 64, 32), field(value, 96, 9), field(value, 128, 66)
        self.start = field(value, 208, 48)


class Flush:
    def __init__(self, cycle, value, records):
        self.cycle, self.records, self.handover, self.done = cycle, records, None, None
        self.skip = bool(field(value, 8, 8) & FLAG_SKIP)
        self.window, self.campaigns, self.covered = field(value, 32, 32), field(value, 64, 32), field(value, 96, 32)
        self.events, self.start = field(value, 128, 48), field(value, 208, 48)
        self.results = {record.campaign: record for kind, record in records if kind == "Y"}
        self.exports = {}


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
            if tag == "input" and (len(values[2]) != 8 or len(values[3]) != 64
                                   or not set(values[2] + values[3]) <= HEX_DIGITS):
                raise ValueError
            numbers = [int(text, 16) if (tag, position) in HEX_FIELDS else int(text)
                       for position, text in enumerate(values)]
            if min(numbers, default=0) < 0:
                raise ValueError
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


def judge_record(keep, data, type_sel):
    """Reason a record does not become an event, or None, in the order of the record checks."""
    version, kind = field(data, 0, 8), field(data, 8, 8)
    if keep != MAX32:
        return "keep"
    if version not in (1, 2):
        return "version"
    if kind not in (1, 2, 3):
        return "type"
    reserved = field(data, 112, 16) | (field(data, 176, 16) if version == 2 else field(data, 160, 96))
    if reserved:
        return "reserved"
    if kind == 3:
        return "watermark_high" if field(data, 16, 16) >= SOURCES else "watermark"
    if version == 1:
        return "no_user"
    if field(data, 160, 16) >= CAMPAIGNS:
        return "campaign"
    if not type_sel >> (kind - 1) & 1:
        return "filtered"
    return None


def judge_inputs(run, fail):
    """Events of the records that pass every check, and the count of every other fate."""
    reasons, ports, events = Counter(), Counter(), []
    for cycle, port, keep, data in run.lists["input"]:
        if keep == 0:
            fail(f"input at cycle {cycle} is an absent half")
            continue
        if port > 1:
            fail(f"input at cycle {cycle} names port {port}")
            continue
        ports[port] += 1
        reason = judge_record(keep, data, run.type_sel)
        if reason:
            reasons[reason] += 1
            continue
        events.append((cycle, field(data, 160, 16), field(data, 192, 64), field(data, 64, 48)))
    cycle, campaign, time = (np.array([event[index] for event in events], dtype=np.int64) for index in (0, 1, 3))
    users = np.array([event[2] for event in events], dtype=np.uint64)
    return {"cycle": cycle, "campaign": campaign, "user": users, "time": time}, reasons, ports


def export_registers(value):
    return [field(value, 32 + 6 * position, 6) for position in range(BEAT_REGISTERS)]


def expected_order(results, export):
    """Record order of a flush with data, given the campaigns that write a result."""
    if not export:
        return [("Y", campaign) for campaign in sorted(results)]
    order = [("X", campaign, beat) for campaign in range(RESULT_LAG) for beat in range(BEATS)]
    for campaign in range(RESULT_LAG, CAMPAIGNS):
        if campaign - RESULT_LAG in results:
            order.append(("Y", campaign - RESULT_LAG))
        order += [("X", campaign, beat) for beat in range(BEATS)]
    return order + [("Y", campaign) for campaign in range(CAMPAIGNS - RESULT_LAG, CAMPAIGNS) if campaign in results]


def describe(token):
    if token is None:
        return "the window-end"
    if token[0] == "Y":
        return f"the result of campaign {token[1]}"
    return f"export beat {token[2]} of campaign {token[1]}"


def check_result(run, result, where, fail):
    if result.flags & ~(FLAG_SATURATED | FLAG_LINEAR):
        fail(f"{where} has flags {result.flags:#x}")
    if result.campaign >= CAMPAIGNS:
        fail(f"{where} names campaign {result.campaign}")
    if result.start != run.start(result.window):
        fail(f"{where}: window {result.window} starts at {result.start}")
    if not 0 <= result.zeros < M or result.z == 0:
        fail(f"{where} has V {result.zeros} and Z {result.z}, which write no result")
        return
    estimate, flags = FULL.estimate(result.zeros, result.z)
    if (result.estimate, result.flags) != (estimate, flags):
        fail(f"{where} has estimate {result.estimate} with flags {result.flags}, its own V {result.zeros} and "
             f"Z {result.z:#x} give {estimate} with flags {flags}")


def walk_records(run, fail):
    """Flushes and skips in output order, with the checks that need no events."""
    flushes, pending, next_window, previous = [], [], 0, None
    counts = Counter()
    for cycle, value in run.lists["record"]:
        kind, where = field(value, 0, 8), f"record at cycle {cycle}"
        if previous is not None and cycle <= previous:
            fail(f"{where} follows a record at cycle {previous}")
        previous = cycle
        counts[kind] += 1
        if kind == KIND_RESULT:
            result = Result(cycle, value)
            counts["saturated"] += bool(result.flags & FLAG_SATURATED)
            if field(value, 105, 23) or field(value, 194, 14):
                fail(f"{where} has unused result bits set")
            check_result(run, result, f"result of campaign {result.campaign} in window {result.window}", fail)
            pending.append(("Y", result))
            continue
        if kind == KIND_EXPORT:
            beat, campaign, registers = field(value, 8, 8), field(value, 16, 16), export_registers(value)
            if field(value, 254, 2) or (beat == BEATS - 1 and any(registers[M - BEAT_REGISTERS * beat:])):
                fail(f"{where} has unused export bits set")
            pending.append(("X", (campaign, beat, registers, cycle)))
            continue
        if kind != KIND_WINDOW_END:
            fail(f"{where} has kind {kind:#04x}")
            continue

        # Check the window-end and the records in front of it
        flush = Flush(cycle, value, pending)
        pending = []
        flushes.append(flush)
        where = f"window-end of window {flush.window}"
        if field(value, 8, 8) & ~FLAG_SKIP or field(value, 16, 16) or field(value, 176, 32):
            fail(f"{where} has unused bits set")
        if flush.window != next_window:
            fail(f"{where}: expected window {next_window}")
        next_window = flush.window + max(flush.covered, 1)
        if flush.start != run.start(flush.window):
            fail(f"{where}: window {flush.window} starts at {flush.start}")
        if flush.skip:
            if flush.records or flush.campaigns or flush.events or flush.covered < 1:
                fail(f"{where}: skip with records, campaigns, events or no windows covered")
            continue
        if flush.covered != 1:
            fail(f"{where} covers {flush.covered} windows")
        results = [record for kind, record in flush.records if kind == "Y"]
        if any(result.window != flush.window for result in results):
            fail(f"{where}: a result of window {next(r.window for r in results if r.window != flush.window)} "
                 f"comes before it")
        if flush.campaigns != len(results):
            fail(f"{where}: {len(results)} results, the window-end says {flush.campaigns}")
        if bool(flush.events) != bool(flush.records):
            fail(f"{where}: {flush.events} events counted and {len(flush.records)} records")

        # Compare with the exact record order
        seen = [("Y", record.campaign) if kind == "Y" else ("X",) + record[:2] for kind, record in flush.records]
        expected = expected_order({result.campaign for result in results}, run.export) if flush.records else []
        if seen != expected:
            position = next((at for at, (got, want) in enumerate(zip(seen, expected)) if got != want),
                            min(len(seen), len(expected)))
            got = seen[position] if position < len(seen) else None
            want = expected[position] if position < len(expected) else None
            fail(f"{where}: record {position} of the flush is {describe(got)}, the order needs {describe(want)}")

        # Gather the export beats and compare V and Z of every result with its registers
        beats = {}
        for kind, record in flush.records:
            if kind == "X":
                beats.setdefault(record[0], {})[record[1]] = record[2]
        for campaign, found in beats.items():
            if sorted(found) == list(range(BEATS)):
                flush.exports[campaign] = np.array(sum((found[beat] for beat in range(BEATS)), [])[:M],
                                                   dtype=np.int64)
        if flush.exports:
            listed = sorted(flush.exports)
            zeros, z = FULL.summary(np.array([flush.exports[campaign] for campaign in listed]))
            for campaign, count, total in zip(listed, zeros, z):
                result = flush.results.get(campaign)
                if result is None and count != M:
                    fail(f"{where}: campaign {campaign} exports {M - count} nonzero registers and has no result")
                elif result is not None and (result.zeros, result.z) != (count, total):
                    fail(f"{where}: result of campaign {campaign} has V {result.zeros} and Z {result.z:#x}, its "
                         f"export records give {count} and {total:#x}")
    if pending and run.ending == "end":
        fail(f"{len(pending)} records at the end of the run without a window-end")
    return flushes, counts


def check_timeline(run, flushes, fail):
    close_cycle = np.array([cycle for cycle, _ in run.lists["close"]], dtype=np.int64)
    closed = len(close_cycle)
    if [window for _, window in run.lists["close"]] != list(range(closed)) or np.any(np.diff(close_cycle) < 0):
        fail("close lines are not windows 0, 1, 2 and so on in cycle order")
        return None, None
    if sum(flush.covered for flush in flushes) != closed:
        fail(f"{closed} windows closed, the window-ends cover {sum(flush.covered for flush in flushes)}")
    if len(run.lists["handover"]) != len(flushes):
        fail(f"{len(run.lists['handover'])} hand-overs for {len(flushes)} window-ends")

    # Pair every hand-over with the done line after it, and bound the time between them
    handovers = [cycle for cycle, _, _ in run.lists["handover"]]
    dones = [cycle for cycle, in run.lists["done"]]
    held = np.array([cycle for cycle, in run.lists["held"]], dtype=np.int64)
    if len(dones) != len(handovers):
        fail(f"{len(dones)} done lines for {len(handovers)} hand-overs")
    timed, exempt = [], 0
    for index, (flush, handed, done) in enumerate(zip(flushes, handovers, dones)):
        following = handovers[index + 1] if index + 1 < len(handovers) else NEVER
        if not handed < done <= following:
            fail(f"done at cycle {done} does not fall after the hand-over at cycle {handed} and by the next one")
        since = handovers[index - 1] if index else -1
        if flush.skip:
            continue
        if np.any((held >= since) & (held <= done)):
            exempt += 1
            continue
        timed.append(done - handed)
        limit = FLUSH_LIMIT if flush.records else EMPTY_FLUSH_LIMIT - 1
        if done - handed > limit:
            fail(f"the flush of window {flush.window} handed over at cycle {handed} takes {done - handed} cycles "
                 f"to its done line with the output always ready, above {limit}")

    # Pair hand-overs with window-ends and take the release of every window from its done line
    release = np.full(closed + 1, NEVER, dtype=np.int64)
    for index, (flush, (cycle, window, scan)) in enumerate(zip(flushes, run.lists["handover"])):
        last = min(flush.window + flush.covered, closed) - 1
        if window != flush.window or scan != (not flush.skip) or flush.window >= closed:
            fail(f"hand-over of window {window} (scan {scan}) does not match the window-end of window "
                 f"{flush.window}")
            continue
        flush.handover = cycle
        flush.done = dones[index] if index < len(dones) else None
        if cycle < close_cycle[flush.window]:
            fail(f"hand-over of window {window} at cycle {cycle} before its close at cycle {close_cycle[window]}")
        if min([flush.cycle] + [record.cycle if kind == "Y" else record[3] for kind, record in flush.records]) < cycle:
            fail(f"records of window {window} before its hand-over at cycle {cycle}")
        if flush.skip:
            span = close_cycle[flush.window:last + 1]
            around = close_cycle[max(flush.window - 1, 0):last + 2]
            if np.any(span != span[0]) or np.sum(around == span[0]) != len(span):
                fail(f"skip of windows {flush.window} to {last} does not match the cycles of the close lines")
        if flush.done is None:
            release[flush.window:last + 1] = flush.cycle + FLUSH_LIMIT
            continue
        release[flush.window:last + 1] = flush.done

        # A close waits for the flush before it, and a skip holds no parity
        if not flush.skip and last + 1 < closed and close_cycle[last + 1] + DONE_SLACK < flush.done:
            fail(f"window {last + 1} closes at cycle {close_cycle[last + 1]}, before the flush of window "
                 f"{flush.window} is done at cycle {flush.done}")
    release[:closed - 1] = np.minimum(release[:closed - 1], close_cycle[1:])
    run.timed, run.exempt = timed, exempt
    return close_cycle, release


def classify(close_cycle, release, cycle, window):
    """Bounds on the fate of every event from the cycles of its acceptance and of the closes."""
    closed_by = lambda cycles: np.searchsorted(close_cycle, cycles, side="right")
    first = closed_by(cycle)

    # Widen the span of every event held in a lane behind one that waits for the release of its window w-2.
    # Repeat because an event freed from behind a waiting one can wait in turn.
    latest = cycle + CLOSE_LATENCY
    for _ in range(64):
        last = closed_by(latest)
        wait = (window >= 2) & (window >= first) & (window - 2 < len(close_cycle)) & (window <= last + 2)
        until = np.full(len(cycle), -1, dtype=np.int64)
        until[wait] = release[window[wait] - 2]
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

    # An event is classified between its acceptance and the latest cycle, against a current window from first to last
    return {
        "counted": (window >= last) & (window <= first + 2),
        "counted_max": (window >= first) & (window <= last + 2),
        "late": window < first, "late_max": window < last,
        "early": window >= last + 3, "early_max": window >= first + 3,
    }


def settle(events, fate, flushes):
    """Lower and upper event sets, narrowed per window where the window-end count leaves one choice."""
    lower, upper = fate["counted"].copy(), fate["counted_max"].copy()
    window = events["window"]
    settled = 0
    for flush in flushes:
        if flush.skip:
            continue
        members = window == flush.window
        low, high = int(np.sum(lower & members)), int(np.sum(upper & members))
        if low == high:
            continue
        if flush.events == low:
            upper[members] = lower[members]
        elif flush.events == high:
            lower[members] = upper[members]
        else:
            continue
        settled += 1
    return lower, upper, settled


def build_sketches(events, lower, upper):
    """Lower and upper registers, event counts and true distinct users per window and campaign."""
    chosen = np.nonzero(upper)[0]
    pairs, inverse = np.unique(events["window"][chosen] * CAMPAIGNS + events["campaign"][chosen],
                               return_inverse=True)
    index, rank = index_rank(hash_users(events["user"][chosen]))
    rank = rank.astype(np.uint8)
    low_registers = np.zeros(len(pairs) * M, dtype=np.uint8)
    high_registers = np.zeros(len(pairs) * M, dtype=np.uint8)
    surely = lower[chosen]
    np.maximum.at(high_registers, inverse * M + index, rank)
    np.maximum.at(low_registers, inverse[surely] * M + index[surely], rank[surely])
    low_count = np.bincount(inverse[surely], minlength=len(pairs))
    high_count = np.bincount(inverse, minlength=len(pairs))

    # Count distinct users of the certain events of each pair
    users = events["user"][chosen][surely]
    order = np.lexsort((users, inverse[surely]))
    keys, values = inverse[surely][order], users[order]
    new = np.ones(len(keys), dtype=bool)
    new[1:] = (keys[1:] != keys[:-1]) | (values[1:] != values[:-1])
    distinct = np.bincount(keys[new], minlength=len(pairs))
    return {"pairs": pairs, "low": low_registers.reshape(-1, M), "high": high_registers.reshape(-1, M),
            "low_count": low_count, "high_count": high_count, "distinct": distinct}


def check_flush(flush, sketches, summaries, fail, errors):
    """Results and export records of one flush against the lower and upper sketches."""
    where = f"window {flush.window}"
    pairs = sketches["pairs"]
    first, stop = np.searchsorted(pairs, [flush.window * CAMPAIGNS, (flush.window + 1) * CAMPAIGNS])
    campaigns = {int(pair % CAMPAIGNS): position for position, pair in enumerate(pairs[first:stop], first)}
    (low_zeros, low_z), (high_zeros, high_z) = summaries
    checked = exact = 0

    # Every campaign with a certain event writes a result, and none without a possible one
    for campaign, position in campaigns.items():
        if sketches["low_count"][position] and campaign not in flush.results:
            fail(f"{where}: campaign {campaign} has {sketches['low_count'][position]} counted events and no result")
    for campaign, result in flush.results.items():
        position = campaigns.get(campaign)
        if position is None:
            fail(f"{where}: result of campaign {campaign} without a counted event")
            continue
        checked += 1
        label = f"{where}: result of campaign {campaign}"
        if not high_zeros[position] <= result.zeros <= low_zeros[position]:
            fail(f"{label} has V {result.zeros}, the sketches give {high_zeros[position]} to {low_zeros[position]}")
        if not high_z[position] <= result.z <= low_z[position]:
            fail(f"{label} has Z {result.z:#x}, the sketches give {high_z[position]:#x} to {low_z[position]:#x}")
        if sketches["low_count"][position] == sketches["high_count"][position]:
            exact += 1
            estimate, flags = FULL.estimate(int(low_zeros[position]), low_z[position])
            if (result.estimate, result.flags) != (estimate, flags):
                fail(f"{label} has estimate {result.estimate} with flags {result.flags}, the model gives {estimate} "
                     f"with flags {flags}")
            if not flags & FLAG_SATURATED:
                errors.append(result.estimate / sketches["distinct"][position] - 1)

    # Every exported register lies between its lower and upper values
    for campaign, registers in flush.exports.items():
        position = campaigns.get(campaign)
        low = sketches["low"][position] if position is not None else np.zeros(M, dtype=np.uint8)
        high = sketches["high"][position] if position is not None else np.zeros(M, dtype=np.uint8)
        above, below = np.nonzero(registers > high)[0], np.nonzero(registers < low)[0]
        if len(above):
            fail(f"{where}: register {above[0]} of campaign {campaign} exports {registers[above[0]]}, above its "
                 f"upper value {high[above[0]]} ({len(above)} registers above)")
        if len(below):
            fail(f"{where}: register {below[0]} of campaign {campaign} exports {registers[below[0]]}, below its "
                 f"lower value {low[below[0]]} ({len(below)} registers below)")
    return checked, exact


def check_counters(run, counters, events, reasons, ports, counts, flushes, span, fail):
    for index, seen in ((RECORDS_PORT0, ports[0]), (RECORDS_PORT1, ports[1])):
        if counters[index] != seen:
            fail(f"{COUNTER_NAMES[index]} reads {counters[index]}, the file holds {seen} records")
    for reason, index in REASON_COUNTERS:
        if counters[index] != reasons[reason]:
            fail(f"{COUNTER_NAMES[index]} reads {counters[index]}, the records judged here give {reasons[reason]}")
    marks = counters[WM_IGNORED] + counters[WM_REGRESSED] + counters[WM_ACCEPTED]
    if marks != reasons["watermark"] + reasons["watermark_high"]:
        fail(f"the watermark counters hold {marks}, {reasons['watermark'] + reasons['watermark_high']} watermarks "
             f"pass the record checks")
    if counters[WM_IGNORED] < reasons["watermark_high"]:
        fail(f"WM_IGNORED reads {counters[WM_IGNORED]}, {reasons['watermark_high']} watermarks name a source of "
             f"{SOURCES} or above")
    if counters[EVENTS_IN] != len(events["cycle"]):
        fail(f"EVENTS_IN reads {counters[EVENTS_IN]}, {len(events['cycle'])} records pass every check")

    # Check the conservation equations
    taken = sum(counters[index] for index in (REJECT_KEEP, REJECT_VERSION, REJECT_TYPE, REJECT_RESERVED, WM_IGNORED,
                                             WM_REGRESSED, WM_ACCEPTED, NO_USER, CAMPAIGN_RANGE, FILTERED, EVENTS_IN))
    if counters[RECORDS_PORT0] + counters[RECORDS_PORT1] != taken:
        fail(f"RECORDS_PORT0 + RECORDS_PORT1 is {counters[RECORDS_PORT0] + counters[RECORDS_PORT1]}, the fates "
             f"sum to {taken}")
    if counters[EVENTS_COUNTED] + counters[EVENTS_LATE] + counters[EVENTS_EARLY] != counters[EVENTS_IN]:
        fail("EVENTS_COUNTED + EVENTS_LATE + EVENTS_EARLY differs from EVENTS_IN")
    for index, (low, high) in span.items():
        if not low <= counters[index] <= high:
            fail(f"{COUNTER_NAMES[index]} reads {counters[index]}, the events allow {low} to {high}")
    summed = sum(flush.events for flush in flushes)
    if counters[EVENTS_COUNTED] != summed:
        fail(f"EVENTS_COUNTED reads {counters[EVENTS_COUNTED]}, the window-end records sum to {summed}")

    # Check the record counters
    skips = sum(flush.skip for flush in flushes)
    for index, seen in ((WINDOWS_CLOSED, len(flushes)), (WINDOW_END_RECORDS, len(flushes)), (SKIP_AHEADS, skips),
                        (RESULT_RECORDS, counts[KIND_RESULT]), (EXPORT_BEATS, counts[KIND_EXPORT]),
                        (SATURATIONS, counts["saturated"])):
        if counters[index] != seen:
            fail(f"{COUNTER_NAMES[index]} reads {counters[index]}, the records give {seen}")
    if counters[FORCE_CLOSES] > len(flushes) - skips:
        fail(f"FORCE_CLOSES reads {counters[FORCE_CLOSES]} with {len(flushes) - skips} closes")


def check_run(run, say):
    failures = []
    fail = failures.append
    if run.length <= 0 or run.lateness >= run.length or not 1 <= run.type_sel <= 3 or run.export > 1:
        return [f"run line with window length {run.length}, lateness {run.lateness}, type select {run.type_sel}, "
                f"export {run.export}"]
    flushes, counts = walk_records(run, fail)
    if run.ending != "end":
        if run.ending is None:
            fail("the run has neither an end nor an abort line")
        say(f"run {run.index}: {'cut by reset' if run.ending else 'unfinished'}, {len(flushes)} window-ends and "
            f"{counts[KIND_RESULT]} results checked for order and fields")
        return failures
    if run.counters is None:
        return failures + ["the run has no counters line"]
    close_cycle, release = check_timeline(run, flushes, fail)
    if close_cycle is None:
        return failures

    # Judge the records and classify the events
    events, reasons, ports = judge_inputs(run, fail)
    time = events["time"]
    events["window"] = np.where(time >= run.origin, (time - run.origin) // run.length, -1)
    fate = classify(close_cycle, release, events["cycle"], events["window"])
    span = {index: (int(fate[name].sum()), int(fate[name + "_max"].sum()))
            for index, name in ((EVENTS_COUNTED, "counted"), (EVENTS_LATE, "late"), (EVENTS_EARLY, "early"))}
    check_counters(run, run.counters, events, reasons, ports, counts, flushes, span, fail)

    # Bound every window-end count, then narrow the event sets with it
    scanned = {flush.window: flush for flush in flushes if not flush.skip and flush.handover is not None}
    for flush in scanned.values():
        members = events["window"] == flush.window
        low, high = int(np.sum(fate["counted"] & members)), int(np.sum(fate["counted_max"] & members))
        if not low <= flush.events <= high:
            fail(f"window-end of window {flush.window} counts {flush.events} events, the events allow {low} to "
                 f"{high}")
    lower, upper, settled = settle(events, fate, scanned.values())
    orphans = np.unique(events["window"][lower & ~np.isin(events["window"], list(scanned))])
    if len(orphans):
        fail(f"events are counted in window {orphans[0]}, which has no flush")

    # Check every flush against the sketches of its window
    sketches = build_sketches(events, lower, upper)
    summaries = (FULL.summary(sketches["low"]), FULL.summary(sketches["high"]))
    checked = exact = 0
    errors = []
    for flush in scanned.values():
        found = check_flush(flush, sketches, summaries, fail, errors)
        checked, exact = checked + found[0], exact + found[1]

    # Report the figures
    say(f"run {run.index}: {len(run.lists['input'])} records judged, {len(events['cycle'])} events, rejected "
        f"{reasons['keep']} for TKEEP, {reasons['version']} for the version, {reasons['type']} for the type, "
        f"{reasons['reserved']} for reserved bytes, {reasons['no_user']} without a user, {reasons['campaign']} "
        f"out of range, {reasons['filtered']} filtered, {reasons['watermark'] + reasons['watermark_high']} "
        f"watermarks")
    say(f"run {run.index}: counted {span[EVENTS_COUNTED][0]} to {span[EVENTS_COUNTED][1]}, late "
        f"{span[EVENTS_LATE][0]} to {span[EVENTS_LATE][1]}, early {span[EVENTS_EARLY][0]} to "
        f"{span[EVENTS_EARLY][1]}, {settled} windows settled by their window-end count; {len(flushes)} window-ends "
        f"({sum(f.skip for f in flushes)} skips), {counts[KIND_RESULT]} results, {counts[KIND_EXPORT]} export "
        f"records; hand-over to done at most {max(run.timed, default=0)} cycles over {len(run.timed)} flushes "
        f"with the output ready, {run.exempt} with the output held")
    mean = float(np.mean(errors)) if errors else 0.0
    rms = float(np.sqrt(np.mean(np.square(errors)))) if errors else 0.0
    say(f"MEASURED du_groupby run={run.index} windows={len(scanned)} campaigns={checked} exact={exact} "
        f"estimates={len(errors)} rel_error_mean={mean:+.4f} rel_error_rms={rms:.4f}")
    return failures


def check_lines(lines, say):
    runs, failures = read_runs(lines)
    for run in runs:
        failures += [f"run {run.index}: {text}" for text in check_run(run, say)]
    if not any(run.ending == "end" for run in runs):
        failures.append("no run in the file ended normally")
    return runs, failures


def check_file(path, say=print):
    failures = [f"constants: {text}" for text in check_constants()]
    try:
        lines = Path(path).read_text().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        lines, runs = [], []
        failures.append(f"cannot read {path}: {error}")
    else:
        say(f"du-groupby: checking {path}, {len(lines)} lines")
        runs, found = check_lines(lines, say)
        failures += found
    for text in failures[:FAILURES_SHOWN]:
        say(f"du-groupby: {text}")
    if len(failures) > FAILURES_SHOWN:
        say(f"du-groupby: {len(failures) - FAILURES_SHOWN} more failures not shown")
    ended = sum(run.ending == "end" for run in runs)
    say(f"du-groupby: {len(runs)} runs ({ended} checked in full), {len(failures)} failures, "
        f"{'FAILED' if failures else 'passed'}")
    return failures


class CounterModel:
    """Transaction model of the counter, used to write the self-test file."""

    def __init__(self, run, cycle):
        self.lines = []
        self.origin, self.length, self.lateness, self.type_sel, self.export = run
        self.registers = np.zeros((2, CAMPAIGNS, M), dtype=np.uint8)
        self.data = [0, 0]
        self.counters = [0] * COUNTERS
        self.current, self.released = 0, 1
        self.busy_until, self.opens, self.due, self.force = -1, None, None, None
        self.draining, self.drained = False, False
        self.lane, self.stored, self.flushes = deque(), {}, []
        self.slow = ()
        self.emit(cycle, "run " + " ".join(map(str, run)))

    def emit(self, cycle, text):
        self.lines.append((cycle, len(self.lines), text))

    def start(self, window):
        return self.origin + window * self.length

    def step(self, cycle, arrivals, watermark):
        # Release the parity of the last flush, hand over, then close or skip
        if self.opens is not None and cycle >= self.busy_until:
            self.released, self.opens = self.opens, None
        if self.due and cycle >= self.due[0]:
            self.flush(cycle, self.due[1])
        if self.due is None and cycle >= self.busy_until:
            by_watermark = watermark >= self.start(self.current + 1) + self.lateness and not self.draining
            passed_both = watermark >= self.start(self.current + 2) + self.lateness
            if self.draining:
                if any(self.data):
                    self.close(cycle, False)
                else:
                    self.drained = True
            elif not any(self.data) and not self.lane and passed_both:
                self.skip(cycle, watermark)
            elif by_watermark or self.force == self.current:
                self.close(cycle, not by_watermark)

        # Accept while the lane has room and classify its head
        while arrivals and len(self.lane) < LANE_DEPTH:
            self.accept(cycle, *arrivals.popleft())
        if self.lane and self.lane[0][0] <= cycle:
            self.classify()

    def accept(self, cycle, port, keep, data, fate):
        self.emit(cycle, f"input {cycle} {port} {keep:08x} {data:064x}")
        self.counters[RECORDS_PORT0 + port] += 1
        if fate == "wm":
            source, value = field(data, 16, 16), field(data, 64, 48)
            regressed = value < self.stored.get(source, 0)
            self.counters[WM_REGRESSED if regressed else WM_ACCEPTED] += 1
            self.stored[source] = max(value, self.stored.get(source, 0))
        elif fate == "wm_high":
            self.counters[WM_IGNORED] += 1
        elif fate != "event":
            self.counters[dict(REASON_COUNTERS)[fate]] += 1
        else:
            self.counters[EVENTS_IN] += 1
            self.lane.append((cycle + 4, field(data, 160, 16), field(data, 192, 64), field(data, 64, 48)))

    def classify(self):
        _, campaign, user, time = self.lane[0]
        window = (time - self.origin) // self.length if time >= self.origin else -1
        if window < self.current:
            self.counters[EVENTS_LATE] += 1
        elif window >= self.current + 3:
            self.counters[EVENTS_EARLY] += 1
        elif window > self.released:
            if window == self.current + 2:
                self.force = self.current
            return
        else:
            self.count(window, campaign, user)
        self.lane.popleft()

    def count(self, window, campaign, user):
        value = hash_user(user)
        index, rest = value >> (64 - FULL.index_bits), value & ((1 << (64 - FULL.index_bits)) - 1)
        rank = RANK_MAX - rest.bit_length()
        registers = self.registers[window % 2, campaign]
        registers[index] = max(registers[index], rank)
        self.data[window % 2] += 1
        self.counters[EVENTS_COUNTED] += 1

    def close(self, cycle, forced):
        self.emit(cycle, f"close {cycle} {self.current}")
        self.counters[WINDOWS_CLOSED] += 1
        self.counters[FORCE_CLOSES] += forced
        self.due, self.force = (cycle + 6, self.current), None
        self.current += 1

    def flush(self, cycle, window):
        self.emit(cycle, f"handover {cycle} {window} 1")
        self.due = None
        parity, start = window % 2, self.start(window) & MAX48
        registers, events = self.registers[parity].copy(), self.data[parity]

        # Form the results, then walk the campaigns with the result lagging the export records
        results, records = {}, []
        if events:
            zeros, z = FULL.summary(registers)
            for campaign in np.nonzero(zeros < M)[0]:
                estimate, flags = FULL.estimate(int(zeros[campaign]), z[campaign])
                results[int(campaign)] = (KIND_RESULT | flags << 8 | int(campaign) << 16 | window << 32
                                          | estimate << 64 | int(zeros[campaign]) << 96 | z[campaign] << 128
                                          | start << 208)
            lag = RESULT_LAG if self.export else 0
            for campaign in range(CAMPAIGNS + lag):
                if campaign >= lag and campaign - lag in results:
                    records.append(results[campaign - lag])
                if self.export and campaign < CAMPAIGNS:
                    for beat in range(BEATS):
                        value = KIND_EXPORT | beat << 8 | campaign << 16
                        for position, register in enumerate(registers[campaign, BEAT_REGISTERS * beat:]
                                                            [:BEAT_REGISTERS]):
                            value |= int(register) << (32 + 6 * position)
                        records.append(value)
        records.append(KIND_WINDOW_END | window << 32 | len(results) << 64 | 1 << 96 | events << 128 | start << 208)
        out = cycle + 2
        for value in records:
            self.emit(out, f"record {out} {value:064x}")
            out += 1

        # Count the records, clear the parity and release it for window w+2
        self.counters[RESULT_RECORDS] += len(results)
        self.counters[EXPORT_BEATS] += len(records) - 1 - len(results)
        self.counters[SATURATIONS] += sum(field(value, 8, 8) & FLAG_SATURATED for value in results.values())
        self.counters[WINDOW_END_RECORDS] += 1
        done = max(cycle + CAMPAIGNS * 8 + 40, out + 2) if events else out + 2
        if window in self.slow:
            done += FLUSH_LIMIT
        self.emit(done, f"done {done}")
        self.busy_until, self.opens = done, window + 2
        self.registers[parity] = 0
        self.data[parity] = 0
        self.flushes.append({"window": window, "events": events, "registers": registers,
                             "results": {campaign: field(value, 8, 8) for campaign, value in results.items()}})

    def skip(self, cycle, watermark):
        target = (watermark - self.lateness - self.origin) // self.length
        first = self.current
        for window in range(first, target):
            self.emit(cycle, f"close {cycle} {window}")
        self.emit(cycle + 1, f"handover {cycle + 1} {first} 0")
        end = (KIND_WINDOW_END | FLAG_SKIP << 8 | first << 32 | (target - first) << 96
               | (self.start(first) & MAX48) << 208)
        self.emit(cycle + 2, f"record {cycle + 2} {end:064x}")
        for index in (WINDOWS_CLOSED, SKIP_AHEADS, WINDOW_END_RECORDS):
            self.counters[index] += 1
        self.current, self.released, self.force = target, target + 1, None
        self.busy_until = cycle + 3
        self.emit(cycle + 3, f"done {cycle + 3}")


def input_record(version=2, kind=1, source=0, ad=0, time=0, cost=0, campaign=0, user=0):
    return version | kind << 8 | source << 16 | ad << 32 | time << 64 | cost << 128 | campaign << 160 | user << 192


def arrival(rng, now, run, pool, mark):
    """One input record of the synthetic traffic, with the fate it was built for."""
    length, type_sel = run[1], run[3]
    port, roll, place = rng.randrange(2), rng.random(), rng.random()
    if place < 0.02:
        time = now - rng.randint(length + length // 2, 3 * length)
    elif place < 0.03:
        time = now + rng.randint(4 * length, 8 * length)
    else:
        time = now - rng.randint(0, length // 10)
    kind = 2 if rng.random() < 0.2 else 1
    user = rng.choice(pool) if rng.random() < 0.3 else rng.getrandbits(64)
    fields = {"kind": kind, "ad": rng.getrandbits(32), "time": max(time, 0), "cost": rng.getrandbits(20),
              "campaign": int(60 * rng.random() ** 3), "user": user}
    if roll < 0.01:
        return port, rng.choice((0xFFFF0000, 0x0000FFFF, 0x7FFFFFFF, 1)), input_record(**fields), "keep"
    if roll < 0.02:
        return port, MAX32, input_record(version=rng.choice((0, 3, 255)), **fields), "version"
    if roll < 0.03:
        return port, MAX32, input_record(**dict(fields, kind=rng.choice((0, 4, 200)))), "type"
    if roll < 0.04:
        choice = rng.randrange(3)
        if choice == 0:
            return port, MAX32, input_record(**fields) | 1 << (112 + rng.randrange(16)), "reserved"
        if choice == 1:
            return port, MAX32, input_record(**fields) | 1 << (176 + rng.randrange(16)), "reserved"
        data = input_record(1, kind, 0, fields["ad"], fields["time"], fields["cost"])
        return port, MAX32, data | 1 << (160 + rng.randrange(96)), "reserved"
    if roll < 0.07:
        source = rng.choice((0, 1, 2, 3, 64, 700))
        data = input_record(rng.choice((1, 2)), 3, source, 0, max(mark - rng.randrange(3000), 0))
        return port, MAX32, data, "wm" if source < SOURCES else "wm_high"
    if roll < 0.09:
        return port, MAX32, input_record(1, kind, 0, fields["ad"], fields["time"], fields["cost"]), "no_user"
    if roll < 0.10:
        return port, MAX32, input_record(**dict(fields, campaign=CAMPAIGNS + rng.randrange(60000))), "campaign"
    return port, MAX32, input_record(**fields), "event" if type_sel >> (kind - 1) & 1 else "filtered"


def drive(rng, start, run, cycles, load, gap=None, forces=(), bursts=(), slow=(), cut=None):
    """Run the model on synthetic traffic and return its lines and the model."""
    model = CounterModel(run, start)
    model.slow = slow
    origin, length = run[0], run[1]
    base = lambda cycle: (origin - length // 2 + (cycle - start) // 2
                          + (gap[1] * length if gap and cycle >= gap[0] else 0))
    watermark = lambda cycle: max(base(max(cycle - 300, start)) - 50, 0)
    pool = [rng.getrandbits(64) for _ in range(40)]
    cycle, arrivals = start, deque()
    for cycle in range(start, start + cycles):
        if not (gap and gap[0] <= cycle < gap[0] + gap[2]) and rng.random() < load:
            arrivals.append(arrival(rng, base(cycle), run, pool, watermark(cycle)))
        for when, campaign, rank in bursts:
            if when == cycle:
                for index in range(M):
                    user = user_for(index, rank, rng.getrandbits(64))
                    arrivals.append((0, MAX32, input_record(time=base(cycle), campaign=campaign, user=user), "event"))
        if cycle in forces:
            time = model.start(model.current + 2) + 5
            arrivals.append((1, MAX32, input_record(time=time, campaign=5, user=rng.getrandbits(64)), "event"))
        model.step(cycle, arrivals, watermark(cycle))
        if cycle == cut:
            model.emit(cycle, "abort")
            return [text for at, _, text in sorted(model.lines) if at <= cycle], model

    # Let the lane empty with the watermark held, then drain
    frozen, stop = watermark(cycle), cycle + 200000
    while not model.drained:
        cycle += 1
        if cycle > stop:
            raise RuntimeError("the model did not drain")
        if not arrivals and not model.lane and model.due is None and cycle >= model.busy_until:
            model.draining = True
        model.step(cycle, arrivals, frozen)
    model.emit(cycle, "counters " + " ".join(map(str, model.counters)))
    model.emit(cycle, "end")
    return [text for _, _, text in sorted(model.lines)], model


def synthesize():
    rng = random.Random(11)
    first, exporting = drive(rng, 100, (1_000_000, 10_000, 300, 1, 1), 110_000, 0.3, forces=(60_100,),
                             bursts=((30_100, 1000, 40),))
    second, plain = drive(rng, 200_000, (0, 5_000, 100, 3, 0), 70_000, 0.3, gap=(240_000, 6, 16_000))
    # Windows shorter than a flush make events of w+2 wait in the lane, and some behind them turn late
    third, _ = drive(rng, 300_000, (0, 3_500, 100, 2, 0), 50_000, 0.3)
    fourth, _ = drive(rng, 400_000, (0, 3_000, 50, 2, 1), 20_000, 0.3, cut=415_000)
    return first + second + third + fourth, exporting, plain


def selftest():
    problems = [f"constants: {text}" for text in check_constants()]
    lines, exporting, plain = synthesize()
    saturated = [(flush["window"], campaign) for flush in exporting.flushes
                 for campaign, flags in flush["results"].items() if flags & FLAG_SATURATED]
    print(f"self-test: model wrote {len(lines)} lines in 4 runs, run 0 with {len(exporting.flushes)} flushes and "
          f"{len(saturated)} saturated results, run 1 with {plain.counters[SKIP_AHEADS]} skips and "
          f"{plain.counters[FORCE_CLOSES] + exporting.counters[FORCE_CLOSES]} force-closes in both")
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / "selftest.events"
        path.write_text("\n".join(lines) + "\n")
        if check_file(path):
            problems.append("the model's own file failed")
        path.write_text("run 0 1000 0 3 0\nrecord 5 xyz\nend\n")
        if not check_file(path, lambda text: None):
            problems.append("an unreadable file passed")

    # Pick a window with data, a campaign of it with a result and one of the other run
    pick = next(flush for flush in exporting.flushes if len(flush["results"]) > 20)
    window = pick["window"]
    campaign = next(campaign for campaign in sorted(pick["results"]) if 8 <= campaign < CAMPAIGNS - 8
                    and not pick["results"][campaign] & FLAG_SATURATED
                    and np.any((pick["registers"][campaign, :BEAT_REGISTERS] > 0)
                               & (pick["registers"][campaign, :BEAT_REGISTERS] < 50)))
    raised = int(np.nonzero((pick["registers"][campaign, :BEAT_REGISTERS] > 0)
                            & (pick["registers"][campaign, :BEAT_REGISTERS] < 50))[0][0])
    other = next(flush for flush in plain.flushes
                 if any(not flags & FLAG_LINEAR for flags in flush["results"].values()))
    other_campaign = next(campaign for campaign, flags in other["results"].items() if not flags & FLAG_LINEAR)
    if not saturated or not plain.counters[SKIP_AHEADS] or not exporting.counters[FORCE_CLOSES]:
        problems.append("the model traffic lacks a saturation, a skip or a force-close")
    runs = [at for at, line in enumerate(lines) if line.startswith("run")]

    def locate(copy, run, window, kind, campaign=None, beat=None):
        """Line of a record of a flush, found backwards from the flush's window-end."""
        first, last = runs[run], runs[run + 1] if run + 1 < len(runs) else len(copy)
        values = [(at, int(copy[at].split()[2], 16)) for at in range(first, last) if copy[at].startswith("record")]
        end = next(position for position, (_, value) in enumerate(values) if field(value, 0, 8) == KIND_WINDOW_END
                   and field(value, 32, 32) == window and not field(value, 8, 8) & FLAG_SKIP)
        for at, value in values[end::-1]:
            if at != values[end][0] and field(value, 0, 8) == KIND_WINDOW_END:
                break
            if field(value, 0, 8) == kind and (campaign is None or field(value, 16, 16) == campaign) \
                    and (beat is None or field(value, 8, 8) == beat):
                return at
        raise RuntimeError("record not found")

    def rewrite(copy, at, change):
        tag, cycle, text = copy[at].split()
        copy[at] = f"{tag} {cycle} {change(int(text, 16)):064x}"

    def counter(copy, run, index, change):
        at = next(at for at, line in enumerate(copy) if line.startswith("counters") and at > runs[run])
        values = copy[at].split()
        values[index + 1] = str(int(values[index + 1]) + change)
        copy[at] = " ".join(values)

    def wrong_estimate(copy):
        rewrite(copy, locate(copy, 0, window, KIND_RESULT, campaign), lambda value: value + (1 << 64))

    def missing_result(copy):
        del copy[locate(copy, 0, window, KIND_RESULT, campaign)]
        rewrite(copy, locate(copy, 0, window, KIND_WINDOW_END), lambda value: value - (1 << 64))
        counter(copy, 0, RESULT_RECORDS, -1)

    def wrong_order(copy):
        at = locate(copy, 0, window, KIND_RESULT, campaign)
        first, second = copy[at - 1].split(), copy[at].split()
        copy[at - 1], copy[at] = f"record {first[1]} {second[2]}", f"record {second[1]} {first[2]}"

    def register_above(copy):
        shift = 32 + 6 * raised
        rewrite(copy, locate(copy, 0, window, KIND_EXPORT, campaign, 0),
                lambda value: value & ~(63 << shift) | 50 << shift)

    def missing_beat(copy):
        del copy[locate(copy, 0, window, KIND_EXPORT, campaign, 3)]
        counter(copy, 0, EXPORT_BEATS, -1)

    def window_events(copy):
        rewrite(copy, locate(copy, 0, window, KIND_WINDOW_END), lambda value: value + (1 << 128))
        counter(copy, 0, EVENTS_COUNTED, 1)
        counter(copy, 0, EVENTS_LATE, -1)

    def lost_saturation(copy):
        rewrite(copy, locate(copy, 0, saturated[0][0], KIND_RESULT, saturated[0][1]),
                lambda value: value & ~(FLAG_SATURATED << 8))
        counter(copy, 0, SATURATIONS, -1)

    def wrong_counter(copy):
        counter(copy, 0, REJECT_RESERVED, -1)

    def zeros_outside(copy):
        def change(value):
            zeros, z = field(value, 96, 9) + 1, field(value, 128, 66)
            estimate, flags = FULL.estimate(zeros, z)
            value &= ~(MAX32 << 64 | 0x1FF << 96 | 0xFF << 8)
            return value | estimate << 64 | zeros << 96 | flags << 8
        rewrite(copy, locate(copy, 1, other["window"], KIND_RESULT, other_campaign), change)

    # Every corrupted copy must fail with the expected message
    corruptions = [("wrong estimate", wrong_estimate, "its own V"), ("missing result", missing_result, "and no result"),
                   ("wrong order", wrong_order, "the order needs"),
                   ("register above its upper value", register_above, "above its upper value"),
                   ("missing export beat", missing_beat, "the order needs"),
                   ("wrong window-end count", window_events, "the events allow"),
                   ("lost saturation flag", lost_saturation, "its own V"),
                   ("wrong counter", wrong_counter, "REJECT_RESERVED"),
                   ("V outside the sketches", zeros_outside, "has V")]
    for name, corrupt, expected in corruptions:
        copy = list(lines)
        corrupt(copy)
        failures = check_lines(copy, lambda text: None)[1]
        caught = [text for text in failures if expected in text]
        print(f"self-test: {name}: {len(failures)} failures, {'caught: ' + caught[0] if caught else 'NOT CAUGHT'}")
        if not caught:
            problems.append(name)

    # Accept a sketch between its lower and upper values whose estimate lies outside both of theirs
    upper = np.array([0] * 20 + [1, 4] + [2] * 188 + [3] * 46, dtype=np.uint8)
    middle = upper.copy()
    middle[21] = 1
    lower = middle.copy()
    lower[20] = 0
    sketches = {"pairs": np.array([3]), "low": lower[None], "high": upper[None], "low_count": np.array([240]),
                "high_count": np.array([242]), "distinct": np.array([240])}
    summaries = (FULL.summary(sketches["low"]), FULL.summary(sketches["high"]))
    estimates = [FULL.estimate(int(zeros[0]), z[0])[0] for zeros, z in summaries]
    for name, registers, expected in (("sketch between its bounds", middle, None),
                                      ("sketch with a register dropped", np.where(middle == 3, 2, middle), "has Z")):
        zeros, z = FULL.summary(registers[None])
        estimate, flags = FULL.estimate(int(zeros[0]), z[0])
        result = Result(9, KIND_RESULT | flags << 8 | 3 << 16 | estimate << 64 | int(zeros[0]) << 96 | z[0] << 128)
        failures = []
        check_flush(Flush(10, KIND_WINDOW_END | 1 << 64 | 1 << 96 | 241 << 128, [("Y", result)]), sketches,
                    summaries, failures.append, [])
        caught = [text for text in failures if expected and expected in text]
        print(f"self-test: {name}: estimate {estimate}, the lower and upper sketches give {estimates[0]} and "
              f"{estimates[1]}, {len(failures)} failures{', caught: ' + caught[0] if caught else ''}")
        if bool(failures) != bool(expected) or (expected and not caught):
            problems.append(name)
    if not (estimates[0] < estimates[1] < FULL.lc[20]):
        problems.append("the sketch between its bounds does not cross the linear-counting switch")

    # A flush slower than the bound fails unless the output was held during it
    rng = random.Random(5)
    slow, _ = drive(rng, 500_000, (0, 5_000, 100, 3, 0), 30_000, 0.2, slow=(1,))
    handed = next(at for at, line in enumerate(slow) if line.startswith("handover") and line.split()[2] == "1")
    failures = check_lines(slow, lambda text: None)[1]
    caught = [text for text in failures if f"above {FLUSH_LIMIT}" in text]
    print(f"self-test: slow flush: {len(failures)} failures, {'caught: ' + caught[0] if caught else 'NOT CAUGHT'}")
    if not caught:
        problems.append("slow flush")
    slow.insert(handed + 1, f"held {slow[handed].split()[1]}")
    failures = check_lines(slow, lambda text: None)[1]
    print(f"self-test: slow flush with the output held: {len(failures)} failures"
          f"{': ' + failures[0] if failures else ''}")
    if failures:
        problems.append("slow flush with the output held")
    checks = len(corruptions) + 7
    print(f"self-test: {checks - len(problems)} of {checks} checks passed, "
          f"{'FAILED: ' + ', '.join(problems) if problems else 'passed'}")
    return 1 if problems else 0


def main():
    if sys.argv[1:] == ["--selftest"]:
        return selftest()
    if len(sys.argv) != 2:
        print("usage: du_groupby.py EVENT_FILE | --selftest")
        return 2
    return 1 if check_file(sys.argv[1]) else 0


if __name__ == "__main__":
    sys.exit(main())
