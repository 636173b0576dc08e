#!/usr/bin/env python3
"""Synthesis figures of gatesyn's reports and the line-rate test's queue occupancy against their targets."""

import argparse
import math
import re
import sys
from pathlib import Path

FLOP_TARGET = 45000
SRAM_TARGET_BITS = 5_100_000
CLOCK_PERIOD_PS = 3000
SETUP_SLACK_TARGET_PS = 300
NETLIST_SLACK_FLOOR_PS = -100
WORST_UNITS = 5
DERIVED_QUEUE_DEPTH = 8
SEQUENTIAL_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL)")
IDENTIFIER = r"(\\\S+|[A-Za-z_][\w$]*)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def find(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {what} found")
    return match


def plain_name(name):
    return name[1:] if name.startswith("\\") else name


# Figures of report_results
def parse_results(out_dir):
    text = read(out_dir / "results.txt")
    figures = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        figures[key] = find(rf"^{key}\s+(-?[\d.]+|none)\s*$", text, f"'{key}' in results.txt").group(1)
    if figures["worst slack"] == "none":
        raise ReportError("results.txt has no timed path")
    return figures


# Cell counts and areas of report_cell_usage -flat
def parse_cells(out_dir, macro):
    text = read(out_dir / "cells.txt")
    rows = re.findall(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)\s*$", text, re.MULTILINE)
    if not rows:
        raise ReportError("no cell rows in cells.txt")
    flops = sum(int(count) for count, _, cell in rows if SEQUENTIAL_CELL.match(cell))
    macros = sum(int(count) for count, _, cell in rows if cell == macro)
    macro_area = sum(float(area) for _, area, cell in rows if cell == macro)
    total_area = float(find(r"^\s+\d+\s+([\d.]+)\s+cells\s*$", text, "cell total in cells.txt").group(1))
    return flops, macros, macro_area, total_area


# Paths of report_estimate, which time the layout estimate of FLOW-040, and the share of the
# period that the aim keeps free
def parse_estimate(out_dir, top):
    text = read(out_dir / "estimate.txt")
    head = find(rf"^Module {re.escape(top)}: period (-?[\d.]+), of which the aim leaves (-?[\d.]+) unused\s*$",
                text, f"period and aim of {top} in estimate.txt")
    period, aim_unused = float(head.group(1)), float(head.group(2))
    paths = []
    for block in re.split(r"\n\s*\n", text):
        head = re.match(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)\s*$", block.strip(), re.MULTILINE)
        if head:
            paths.append({"start": head.group(1), "end": head.group(2), "slack": float(head.group(3)),
                          "text": block.strip("\n")})
    if not paths:
        raise ReportError("no paths in estimate.txt")
    return period, aim_unused, sorted(paths, key=lambda path: path["slack"])


# Paths of report_checks on the netlist as written, worst first
def parse_checks(out_dir):
    text = read(out_dir / "paths.txt")
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        end = find(r"^Endpoint (\S+), slack (-?[\d.]+)", block, "endpoint in paths.txt")
        start = find(r"^Startpoint (\S+?),? ", block, "startpoint in paths.txt")
        paths.append({"start": start.group(1), "end": end.group(1), "slack": float(end.group(2))})
    if not paths:
        raise ReportError("no paths in paths.txt")
    return paths


# Every endpoint of report_checks on the netlist as written, worst first
def parse_endpoints(out_dir):
    text = read(out_dir / "endpoints.txt")
    rows = re.findall(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)\s*$", text, re.MULTILINE)
    if not rows:
        raise ReportError("no endpoints in endpoints.txt")
    paths = [{"end": end, "slack": float(slack), "start": start} for end, slack, start in rows]
    return sorted(paths, key=lambda path: path["slack"])


# Modules of the behavioural elaboration, with their memory size and instances
def parse_elaboration(out_dir, top, ram_module):
    text = read(out_dir / "elab_behavioural.sv")
    modules = {}
    current = None
    for line in text.splitlines():
        header = re.match(rf"^module\s+{IDENTIFIER}\s*\(", line)
        if header:
            current = plain_name(header.group(1))
            modules[current] = {"bits": None, "instances": []}
            continue
        if current is None:
            continue
        memory = re.match(r"^\s*reg\s*\[(\d+):(\d+)\]\s*mem\s*\[(\d+):(\d+)\]", line)
        if memory and current.startswith(ram_module):
            width = abs(int(memory.group(1)) - int(memory.group(2))) + 1
            depth = abs(int(memory.group(4)) - int(memory.group(3))) + 1
            modules[current]["bits"] = (depth, width)
            continue
        instance = re.match(rf"^\s*{IDENTIFIER}\s+{IDENTIFIER}\s*\($", line)
        if instance:
            modules[current]["instances"].append((plain_name(instance.group(1)), plain_name(instance.group(2))))
    if top not in modules:
        raise ReportError(f"top {top} not found in elab_behavioural.sv")
    return modules


# Memory size of each RAM wrapper instance
def find_wrappers(modules, top, ram_module):
    wrappers = {}

    def walk(module, path):
        for child, name in modules[module]["instances"]:
            if child not in modules:
                continue
            child_path = f"{path}.{name}" if path else name
            if child.startswith(ram_module):
                if modules[child]["bits"] is None:
                    raise ReportError(f"no memory found in wrapper {child_path}")
                wrappers[child_path] = modules[child]["bits"]
            else:
                walk(child, child_path)

    walk(top, "")
    return wrappers


# Unit of a pin: the instance under the top that holds it, the top itself, or a port
def unit_of(pin, units, top):
    cell = pin.rsplit("/", 1)[0] if "/" in pin else None
    if cell is None:
        return "port"
    owners = [unit for unit in units if cell.startswith(unit + ".")]
    return max(owners, key=len) if owners else top


# Worst endpoint of each unit, worst units first
def worst_by_unit(paths, units, top, key):
    worst = {}
    for path in paths:
        unit = unit_of(path[key], units, top)
        if unit not in worst or path["slack"] < worst[unit]["slack"]:
            worst[unit] = path
    return sorted(worst.items(), key=lambda item: item[1]["slack"])


# Macro instances of the netlist, grouped by the wrapper that holds them
def parse_macros(out_dir, top, macro, wrappers):
    text = read(out_dir / f"{top}.v")
    names = [plain_name(name) for name in re.findall(rf"^\s*{re.escape(macro)}\s+{IDENTIFIER}\s*\(", text, re.MULTILINE)]
    per_wrapper = {}
    for name in names:
        owners = [path for path in wrappers if name.startswith(path + ".")]
        if not owners:
            raise ReportError(f"macro {name} lies in no RAM wrapper")
        owner = max(owners, key=len)
        per_wrapper[owner] = per_wrapper.get(owner, 0) + 1
    return len(names), per_wrapper


# Peak queue occupancy and verdict of the line-rate test
def parse_occupancy(test, test_output, test_log):
    if not test_output.is_file():
        return None, False, f"not measured: no output of the test runner {test_output}"
    verdict_line = re.compile(rf"^\s+{re.escape(test)} "
                              r"(passed in \d+ s|FAILED|failed, listed as a known issue)")
    verdicts = [match.group(1) for match in map(verdict_line.match, test_output.read_text().splitlines())
                if match]
    if len(verdicts) != 1:
        return None, False, f"not measured: {len(verdicts)} verdicts on {test} in {test_output}"
    passed = verdicts[0].startswith("passed")
    key = re.compile(r"\b(?:peak_queue_occupancy|queue_peak)\s*[=:]\s*(\S+)")
    if not test_log.is_file():
        return None, False, f"not measured: no test log {test_log}"
    text = test_log.read_text()
    lines = [line for line in text.splitlines() if line.startswith("MEASURED ") and key.search(line)]
    if not lines:
        return None, False, f"not measured: no MEASURED queue peak line in {test_log}"
    value = key.search(lines[-1]).group(1)
    if not value.isdigit():
        raise ReportError(f"cannot read the occupancy in '{lines[-1]}'")
    passed = passed and "TEST PASSED" in text and "TEST FAILED" not in text
    return int(value), passed, f"{test}, {test_log}"


def verdict(passed):
    return "PASS" if passed else "FAIL"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--macro", required=True)
    parser.add_argument("--ram-module", default="gtw_ram_1r1w")
    parser.add_argument("--test", required=True)
    parser.add_argument("--test-output", required=True, type=Path)
    parser.add_argument("--test-log", required=True, type=Path)
    args = parser.parse_args()

    size = re.search(r"(\d+)x(\d+)$", args.macro)
    if not size:
        raise ReportError(f"cannot read depth and width from macro name {args.macro}")
    macro_depth, macro_width = int(size.group(1)), int(size.group(2))
    macro_bits = macro_depth * macro_width

    print(f"report: reading {args.dir}")
    log = read(args.dir / "synth.log")
    estimate = find(r"\[FLOW-040\]\s*(.*)$", log, "FLOW-040 note in synth.log").group(1)
    results = parse_results(args.dir)
    flops, macros, macro_area, total_area = parse_cells(args.dir, args.macro)
    period, aim_unused, estimate_paths = parse_estimate(args.dir, args.top)
    netlist_paths = parse_checks(args.dir)
    endpoints = parse_endpoints(args.dir)
    modules = parse_elaboration(args.dir, args.top, args.ram_module)
    wrappers = find_wrappers(modules, args.top, args.ram_module)
    units = [name for child, name in modules[args.top]["instances"] if child in modules]
    macro_instances, per_wrapper = parse_macros(args.dir, args.top, args.macro, wrappers)
    occupancy, test_passed, occupancy_source = parse_occupancy(args.test, args.test_output, args.test_log)

    # Cross-check counts and slacks of the reports
    if flops != int(results["registers"]):
        raise ReportError(f"{flops} sequential cells but {results['registers']} registers in results.txt")
    if macros != macro_instances:
        raise ReportError(f"{macros} macros in cells.txt but {macro_instances} in the netlist")
    for path, count in per_wrapper.items():
        depth, width = wrappers[path]
        expected = math.ceil(depth / macro_depth) * math.ceil(width / macro_width)
        if count != expected:
            raise ReportError(f"{path} ({depth} x {width}) has {count} macros, tiling needs {expected}")
    if endpoints[0]["slack"] != netlist_paths[0]["slack"]:
        raise ReportError(f"worst endpoint {endpoints[0]['slack']} ps in endpoints.txt but "
                          f"{netlist_paths[0]['slack']} ps in paths.txt")
    if abs(period - CLOCK_PERIOD_PS) > 0.001:
        raise ReportError(f"the estimate times a period of {period} ps, not {CLOCK_PERIOD_PS} ps")

    logical_bits = sum(depth * width for path, (depth, width) in wrappers.items() if path in per_wrapper)
    flop_wrappers = {path: dims for path, dims in wrappers.items() if path not in per_wrapper}
    flop_ram_bits = sum(depth * width for depth, width in flop_wrappers.values())
    sram_macro_bits = macros * macro_bits
    worst = estimate_paths[0]
    worst_full = worst["slack"] + aim_unused
    netlist_worst = endpoints[0]

    # Print figures
    print()
    print(f"Synthesis of {args.top}, slow corner, clock {CLOCK_PERIOD_PS} ps")
    print(f"  cells                 {int(results['cells']):>12,}")
    print(f"  cell area (um2)       {total_area:>12,.1f}")
    print(f"    macros              {macro_area:>12,.1f}")
    print(f"    standard cells      {total_area - macro_area:>12,.1f}")
    print(f"  flops                 {flops:>12,}")
    print(f"  RAM wrappers          {len(wrappers):>12,}  ({len(per_wrapper)} in macros, {len(flop_wrappers)} in flops)")
    print(f"  wrapper bits in flops {flop_ram_bits:>12,}")
    print(f"  SRAM macro bits       {sram_macro_bits:>12,}  ({macros} x {args.macro}, {macro_bits:,} bits each)")
    print(f"  SRAM wrapper bits     {logical_bits:>12,}  (DEPTH x WIDTH of wrappers in macros, for information)")
    print(f"  setup slack ps        {worst_full:>12,.1f}  (layout estimate, whole period of {period:.0f} ps)")
    print(f"    as reported         {worst['slack']:>12,.1f}  (against the aim)")
    print(f"    margin of the aim   {aim_unused:>12,.1f}  (kept free for wires)")
    print(f"  netlist slack ps      {netlist_worst['slack']:>12,.1f}  (ideal clock, nets left to layout unbuffered)")
    print(f"  netlist negative sum  {float(results['total negative slack']):>12,.1f}")
    print(f"  layout estimate       {estimate}")
    if occupancy is None:
        print(f"  peak queue occupancy  {'-':>12}  {occupancy_source}")
    else:
        outcome = "passed" if test_passed else "failed"
        print(f"  peak queue occupancy  {occupancy:>12}  derived depth {DERIVED_QUEUE_DEPTH} "
              f"(test {outcome}, {occupancy_source})")

    print()
    print(f"Worst path by the layout estimate, slack {worst_full:.1f} ps of the whole period "
          f"({worst['slack']:.1f} ps reported against the aim)")
    print(worst["text"])

    print()
    print("Paths of the layout estimate by unit, slack of the whole period in ps:")
    for path in estimate_paths:
        print(f"  {path['slack'] + aim_unused:>9.1f}  {unit_of(path['end'], units, args.top):<24} "
              f"{path['start']} -> {path['end']}")

    print()
    print(f"Worst endpoints of the netlist before buffering, the {WORST_UNITS} worst units, slack in ps:")
    for unit, path in worst_by_unit(endpoints, units, args.top, "end")[:WORST_UNITS]:
        print(f"  {path['slack']:>9.1f}  {unit:<24} {path['start']} -> {path['end']}")

    failing = [path for path in endpoints if path["slack"] < NETLIST_SLACK_FLOOR_PS]
    if failing:
        print()
        print(f"Netlist endpoints below {NETLIST_SLACK_FLOOR_PS} ps ({len(failing)}, the first 10):")
        for path in failing[:10]:
            print(f"  {path['slack']:>9.1f}  {unit_of(path['end'], units, args.top):<24} "
                  f"{path['start']} -> {path['end']}")

    # Judge targets. SRAM is judged on the bits of the macros that the block instantiates.
    checks = [
        (f"flops at most {FLOP_TARGET:,}", flops <= FLOP_TARGET),
        (f"SRAM macro bits at most {SRAM_TARGET_BITS:,}", sram_macro_bits <= SRAM_TARGET_BITS),
        (f"setup slack at least {SETUP_SLACK_TARGET_PS} ps of the whole {CLOCK_PERIOD_PS} ps period "
         f"by the layout estimate", worst_full >= SETUP_SLACK_TARGET_PS),
        (f"netlist worst endpoint before buffering at least {NETLIST_SLACK_FLOOR_PS} ps",
         netlist_worst["slack"] >= NETLIST_SLACK_FLOOR_PS),
        (f"peak queue occupancy measured by a passing test, at most {DERIVED_QUEUE_DEPTH}",
         occupancy is not None and test_passed and occupancy <= DERIVED_QUEUE_DEPTH),
    ]
    print()
    for name, passed in checks:
        print(f"{verdict(passed)}  {name}")
    failed = sum(not passed for _, passed in checks)
    print(f"{len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        sys.exit(2)
