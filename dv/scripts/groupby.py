#!/usr/bin/env python3
"""Group-by check of a top-level event file.

Sums the accepted events per run, window and ad ID, and compares them with the
result, late, early and spill records that the block wrote. When the file also
holds the raw records (R lines), the records are judged here against the record
checks, and the events that pass replace the testbench's event lines.
"""

import sys

import numpy as np

MAX48 = (1 << 48) - 1
KIND_RESULT = 1
KIND_LATE = 3
KIND_EARLY = 4
KIND_SPILL = 5
TYPE_IMPRESSION = 1
TYPE_CLICK = 2
TYPE_WATERMARK = 3
VERSIONS = (1, 2)
FLAG_COST_SATURATED = 4
COUNTER_RECORDS_PORT0 = 0
COUNTER_RECORDS_PORT1 = 1
COUNTER_EVENTS_IN = 2
COUNTER_DROPPED_LATE = 8
COUNTER_DROPPED_SPILL = 9
COUNTER_REJECT_VERSION = 10
COUNTER_REJECT_TYPE = 11
COUNTER_REJECT_RESERVED = 12
COUNTER_REJECT_KEEP = 13
COUNTER_WM_IGNORED = 14
COUNTER_WM_REGRESSED = 15
COUNTER_WM_ACCEPTED = 16


class Run:
    def __init__(self, index, origin, length):
        self.index = index
        self.origin = origin
        self.length = length
        self.events = []
        self.outputs = []
        self.records = []
        self.counters = None
        self.aborted = False


def read_runs(path):
    runs = []
    current = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            if tag == "C":
                current = Run(int(fields[1]), int(fields[2]), int(fields[3]))
                runs.append(current)
            elif tag == "A":
                current.aborted = True
            elif tag == "E":
                # cycle port lane type source ad time cost
                current.events.append([int(value) for value in fields[4:5] + fields[6:9]])
            elif tag == "O":
                # cycle kind flags source window ad impressions clicks cost time
                current.outputs.append([int(value) for value in fields[2:4] + fields[5:11]])
            elif tag == "R":
                # cycle port lane keep data, the last two in hex
                current.records.append((int(fields[2]), int(fields[4], 16), int(fields[5], 16)))
            elif tag == "D":
                current.counters = [int(value) for value in fields[1:]]
    return runs


def group(keys, columns):
    """Sum each column per key; returns the unique keys and the sums."""
    unique, inverse = np.unique(keys, return_inverse=True)
    sums = np.zeros((len(unique), columns.shape[1]), dtype=np.int64)
    np.add.at(sums, inverse, columns)
    return unique, sums


def window_key(windows, ads):
    return windows.astype(np.int64) * (1 << 32) + ads.astype(np.int64)


def byte_field(data, first, count):
    return (data >> (8 * first)) & ((1 << (8 * count)) - 1)


def judge_record(keep, data):
    """Reason a record is rejected, or None; checks in the order TKEEP, version, type, reserved."""
    if keep != (1 << 32) - 1:
        return "keep"
    version = byte_field(data, 0, 1)
    if version not in VERSIONS:
        return "version"
    if byte_field(data, 1, 1) not in (TYPE_IMPRESSION, TYPE_CLICK, TYPE_WATERMARK):
        return "type"
    reserved = byte_field(data, 14, 2)
    reserved |= byte_field(data, 22, 2) if version == 2 else byte_field(data, 20, 12)
    return "reserved" if reserved else None


def sort_rows(rows):
    return rows[np.lexsort(rows.T[::-1])]


def judge_records(run, failures):
    """Event rows of the records that pass the checks, with the record counters compared."""
    counts = {"keep": 0, "version": 0, "type": 0, "reserved": 0, "watermark": 0}
    per_port = [0, 0]
    events = []
    versions = {1: 0, 2: 0}
    for port, keep, data in run.records:
        per_port[port] += 1
        reason = judge_record(keep, data)
        if reason:
            counts[reason] += 1
            continue
        record_type = byte_field(data, 1, 1)
        versions[byte_field(data, 0, 1)] += 1
        if record_type == TYPE_WATERMARK:
            counts["watermark"] += 1
            continue
        events.append([record_type, byte_field(data, 4, 4), byte_field(data, 8, 6), byte_field(data, 16, 4)])
    expected = {
        "RECORDS_PORT0": (COUNTER_RECORDS_PORT0, per_port[0]),
        "RECORDS_PORT1": (COUNTER_RECORDS_PORT1, per_port[1]),
        "REJECT_KEEP": (COUNTER_REJECT_KEEP, counts["keep"]),
        "REJECT_VERSION": (COUNTER_REJECT_VERSION, counts["version"]),
        "REJECT_TYPE": (COUNTER_REJECT_TYPE, counts["type"]),
        "REJECT_RESERVED": (COUNTER_REJECT_RESERVED, counts["reserved"]),
    }
    for name, (index, value) in expected.items():
        if run.counters[index] != value:
            failures.append(f"{name} reads {run.counters[index]}, the records judged here give {value}")
    marks = sum(run.counters[index] for index in (COUNTER_WM_IGNORED, COUNTER_WM_REGRESSED, COUNTER_WM_ACCEPTED))
    if marks != counts["watermark"]:
        failures.append(f"the watermark counters hold {marks}, {counts['watermark']} watermarks pass the checks")
    judged = np.array(events, dtype=np.int64).reshape(-1, 4)
    logged = np.array(run.events, dtype=np.int64).reshape(-1, 4)
    if len(judged) != len(logged) or np.any(sort_rows(judged) != sort_rows(logged)):
        failures.append(f"{len(judged)} events pass the checks here, the testbench logged {len(logged)} other ones")
    print(
        f"run {run.index}: {len(run.records)} records judged, {versions[1]} valid of version 1 and {versions[2]} of "
        f"version 2, rejected {counts['keep']} for TKEEP, {counts['version']} for the version, {counts['type']} for "
        f"the type and {counts['reserved']} for reserved bytes"
    )
    return judged


def check_run(run):
    failures = []
    if run.counters is None:
        return [f"run {run.index} has no counter line"]

    # Accepted events grouped by window and ad ID
    if run.records:
        events = judge_records(run, failures)
    else:
        events = np.array(run.events, dtype=np.int64).reshape(-1, 4)
    event_type, event_ad, event_time, event_cost = events.T
    event_window = (event_time - run.origin) // run.length
    accepted_columns = np.stack(
        [(event_type == TYPE_IMPRESSION).astype(np.int64), (event_type == TYPE_CLICK).astype(np.int64), event_cost],
        axis=1,
    )
    accepted_keys, accepted = group(window_key(event_window, event_ad), accepted_columns)

    # Output records; corrections belong to the window of their event time or the window they name
    outputs = np.array(run.outputs, dtype=np.int64).reshape(-1, 8)
    kind, flags, window, ad, impressions, clicks, cost, time = outputs.T
    counted = np.isin(kind, [KIND_RESULT, KIND_LATE, KIND_EARLY, KIND_SPILL])
    output_window = np.where(np.isin(kind, [KIND_LATE, KIND_EARLY]), (time - run.origin) // run.length, window)
    is_result = (kind == KIND_RESULT).astype(np.int64)
    saturated = ((kind == KIND_RESULT) & ((flags & FLAG_COST_SATURATED) != 0)).astype(np.int64)
    output_columns = np.stack(
        [impressions, clicks, cost, is_result, saturated, np.where(kind == KIND_RESULT, 0, cost)], axis=1
    )[counted]
    output_keys, output = group(window_key(output_window, ad)[counted], output_columns)

    # Every output key has accepted events
    if len(accepted_keys):
        position = np.clip(np.searchsorted(accepted_keys, output_keys), 0, len(accepted_keys) - 1)
        known = accepted_keys[position] == output_keys
    else:
        position = np.zeros(len(output_keys), dtype=np.int64)
        known = np.zeros(len(output_keys), dtype=bool)
    if not np.all(known):
        failures.append(f"{int(np.sum(~known))} window and ad pairs in the output have no accepted event")
    if len(output_keys) and np.any(output[:, 3] > 1):
        failures.append(f"{int(np.sum(output[:, 3] > 1))} window and ad pairs have more than one result")

    # Spread the output sums over the accepted keys
    seen = np.zeros_like(accepted)
    seen_saturated = np.zeros(len(accepted_keys), dtype=bool)
    seen_fix_cost = np.zeros(len(accepted_keys), dtype=np.int64)
    if np.any(known):
        seen[position[known]] = output[known][:, 0:3]
        seen_saturated[position[known]] = output[known][:, 4] > 0
        seen_fix_cost[position[known]] = output[known][:, 5]

    dropped = run.counters[COUNTER_DROPPED_LATE] + run.counters[COUNTER_DROPPED_SPILL]
    over = np.any(seen[:, 0:2] > accepted[:, 0:2], axis=1)
    if np.any(over):
        failures.append(f"{int(np.sum(over))} window and ad pairs have more events in the output than accepted")
    deficit = int(np.sum(accepted[:, 0:2] - seen[:, 0:2]))
    if deficit != dropped:
        failures.append(f"{deficit} accepted events are missing from the output, the dropped counters hold {dropped}")
    if dropped == 0:
        counts_wrong = np.any(seen[:, 0:2] != accepted[:, 0:2], axis=1)
        cost_wrong = ~seen_saturated & (seen[:, 2] != accepted[:, 2])
        saturation_wrong = seen_saturated & (seen[:, 2] - seen_fix_cost != MAX48)
        saturation_wrong |= seen_saturated & (accepted[:, 2] - seen_fix_cost < MAX48)
        for label, wrong in (("counts", counts_wrong), ("cost", cost_wrong), ("saturated cost", saturation_wrong)):
            if np.any(wrong):
                first = int(np.argmax(wrong))
                failures.append(
                    f"{int(np.sum(wrong))} window and ad pairs have wrong {label}, first window "
                    f"{int(accepted_keys[first] >> 32)} ad {int(accepted_keys[first] & 0xFFFFFFFF)}: "
                    f"accepted {accepted[first].tolist()}, output {seen[first].tolist()}"
                )

    # Conservation in total
    events_in = len(events)
    output_events = int(np.sum(impressions[counted]) + np.sum(clicks[counted]))
    if run.counters[COUNTER_EVENTS_IN] != events_in:
        failures.append(f"EVENTS_IN reads {run.counters[COUNTER_EVENTS_IN]}, the file holds {events_in} events")
    if events_in != output_events + dropped:
        failures.append(f"{events_in} events in, {output_events} in the output and {dropped} dropped")

    print(
        f"run {run.index}: {events_in} events, {len(accepted_keys)} window and ad pairs, "
        f"{int(np.sum(kind == KIND_RESULT))} results, {int(np.sum(counted & (kind != KIND_RESULT)))} corrections, "
        f"{dropped} dropped"
    )
    return failures


def main():
    if len(sys.argv) != 2:
        print("usage: groupby.py EVENT_FILE")
        return 2
    runs = read_runs(sys.argv[1])
    checked = 0
    failures = []
    for run in runs:
        if run.aborted:
            print(f"run {run.index}: ended by reset, not checked")
            continue
        failures += [f"run {run.index}: {text}" for text in check_run(run)]
        checked += 1
    if checked == 0:
        failures.append("no run to check")
    for text in failures:
        print(f"group-by: {text}")
    print(f"group-by: {checked} runs checked, {'FAILED' if failures else 'passed'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
