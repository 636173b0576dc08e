#!/usr/bin/env python3
"""Build the testbenches with line and branch coverage, run them and report the RTL figures."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
TARGET = 90.0


def unit_benches():
    return sorted(path.parent.name for path in (ROOT / "dv" / "unit").glob("*/tb_*.sv"))


def top_tests():
    tests = []
    for line in (ROOT / "dv" / "top" / "tests.txt").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            tests.append((fields[0], fields[1] if len(fields) > 1 else "1"))
    return tests


def build(name, top, sources):
    """Compile one testbench with coverage."""
    work = BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    # Compile the C++ without optimization, since the top testbench is one very large function
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-CFLAGS", "-O0",
               "--coverage-line", "--coverage-user", "-j", "4", "--Mdir", str(work / "obj"),
               "--top-module", top, "-f", "rtl/gtw.f"] + sources
    log = work / "build.log"
    with log.open("w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    return name, status, work / "obj" / f"V{top}"


def run(name, binary, seed, plusargs):
    """Run one compiled testbench and keep its coverage data."""
    work = BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}"] + plusargs
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    output = result.stdout + result.stderr
    (work / "run.log").write_text(output)
    passed = result.returncode == 0 and "TEST PASSED" in output
    return name, passed, data


def read_exclusions():
    """Return (file, line) pairs excluded from the figures, each with its reason."""
    excluded = {}
    if EXCLUSIONS.exists():
        for line in EXCLUSIONS.read_text().splitlines():
            if line and not line.startswith("#"):
                place, reason = line.split(None, 1)
                file_name, number = place.split(":")
                excluded[(file_name, int(number))] = reason
    return excluded


def summarize(info):
    """Sum line and branch points of the RTL from an lcov file."""
    excluded = read_exclusions()
    totals = {}
    current = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            path = pathlib.Path(line[3:])
            current = path.name if path.parent.name == "rtl" else None
        elif current and line.startswith("DA:"):
            number, hits = (int(value) for value in line[3:].split(",")[:2])
            if (current, number) in excluded:
                continue
            entry = totals.setdefault(current, [0, 0, 0, 0])
            entry[0] += 1
            entry[1] += hits > 0
        elif current and line.startswith("BRDA:"):
            fields = line[5:].split(",")
            if (current, int(fields[0])) in excluded:
                continue
            entry = totals.setdefault(current, [0, 0, 0, 0])
            entry[2] += 1
            entry[3] += fields[3] not in ("-", "0")
    return totals


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    BUILD.mkdir(parents=True, exist_ok=True)

    print("coverage: building testbenches")
    builds = [(f"unit_{unit}", f"tb_{unit}", [f"dv/unit/{unit}/tb_{unit}.sv"])
              for unit in unit_benches()]
    builds.append(("top", "tb_top", ["-f", "dv/top/tb.f"]))
    binaries = {}
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, status, binary in pool.map(lambda item: build(*item), builds):
            print(f"  {name}: {'built' if status == 0 else 'BUILD FAILED'}")
            failed += status != 0
            binaries[name] = binary

    print("coverage: running tests")
    runs = [(f"unit_{unit}", binaries[f"unit_{unit}"], "1", []) for unit in unit_benches()]
    runs += [(f"top_{test}", binaries["top"], seed, [f"+TEST={test}", f"+OUTDIR={BUILD}"])
             for test, seed in top_tests()]
    data_files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs * 2) as pool:
        for name, passed, data in pool.map(lambda item: run(*item), runs):
            print(f"  {name}: {'passed' if passed else 'FAILED'}")
            failed += not passed
            if data.exists():
                data_files.append(str(data))

    info = BUILD / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + data_files, cwd=ROOT,
                   check=True, capture_output=True)
    totals = summarize(info)
    if not totals:
        print("coverage: no RTL points found")
        return 1

    lines = [0, 0]
    branches = [0, 0]
    print(f"{'file':28} {'lines':>16} {'branches':>16}")
    for name, (line_total, line_hit, branch_total, branch_hit) in sorted(totals.items()):
        lines[0] += line_total
        lines[1] += line_hit
        branches[0] += branch_total
        branches[1] += branch_hit
        line_pct = 100.0 * line_hit / max(line_total, 1)
        branch_pct = 100.0 * branch_hit / max(branch_total, 1)
        print(f"{name:28} {line_hit:6}/{line_total:<6} {line_pct:5.1f}%"
              f" {branch_hit:6}/{branch_total:<6} {branch_pct:5.1f}%")
    line_pct = 100.0 * lines[1] / max(lines[0], 1)
    branch_pct = 100.0 * branches[1] / max(branches[0], 1)
    verdict = "PASS" if line_pct >= TARGET and branch_pct >= TARGET else "FAIL"
    print(f"MEASURED coverage lines {line_pct:.1f}% branches {branch_pct:.1f}% "
          f"(target {TARGET:.0f}%): {verdict}")
    return 0 if verdict == "PASS" and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
