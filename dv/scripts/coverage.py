#!/usr/bin/env python3
"""Build the testbenches with line, branch and cover point coverage, run them and check the figures."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
COVER_SOURCE = "dv/top/gtw_cover.sv"
TARGET = 90.0


class ReportError(Exception):
    """A coverage report that is missing or cannot be read."""


def unit_benches():
    """Return Gigha-TWA's unit benches; those of the heavy-hitter engine start with hh_."""
    return sorted(path.parent.name for path in (ROOT / "dv" / "unit").glob("*/tb_*.sv")
                  if not path.parent.name.startswith("hh_"))


def top_tests():
    tests = []
    for line in (ROOT / "dv" / "top" / "tests.txt").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            tests.append((fields[0], fields[1] if len(fields) > 1 else "1"))
    return tests


def build(work_root, name, top, sources, optimize):
    """Compile one testbench with coverage."""
    work = work_root / name
    work.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-CFLAGS", optimize,
               "--coverage-line", "--coverage-user", "-j", "4", "--Mdir", str(work / "obj"),
               "--top-module", top, "-f", "rtl/gtw.f"] + sources
    log = work / "build.log"
    start = time.monotonic()
    with log.open("w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    return name, status, work / "obj" / f"V{top}", time.monotonic() - start


def run(work_root, name, binary, seed, plusargs):
    """Run one compiled testbench and keep its coverage data."""
    work = work_root / name
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    data.unlink(missing_ok=True)
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}"] + plusargs
    start = time.monotonic()
    if binary.exists():
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        output = result.stdout + result.stderr
        status = result.returncode
    else:
        output = f"no binary {binary}\n"
        status = 1
    (work / "run.log").write_text(output)
    passed = status == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    return name, passed, data, time.monotonic() - start


def read_exclusions():
    """Return the excluded (file, line) pairs with their reasons."""
    excluded = {}
    if not EXCLUSIONS.exists():
        return excluded
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"(gtw_\w+\.sv):(\d+)\s+(\S.*)", line.strip())
        if not match:
            raise ReportError(f"{EXCLUSIONS.name}:{number}: expected 'file:line reason', got '{line}'")
        excluded[(match.group(1), int(match.group(2)))] = match.group(3)
    return excluded


def summarize(info, excluded):
    """Sum line and branch points of the RTL from an lcov file, refusing any line it cannot read."""
    if not info.exists():
        raise ReportError(f"no coverage report {info}")
    totals = {}
    used = set()
    current = None
    for number, line in enumerate(info.read_text().splitlines(), 1):
        try:
            if line.startswith("SF:"):
                path = pathlib.Path(line[3:])
                current = path.name if path.parent.name == "rtl" else None
            elif line.startswith(("DA:", "BRDA:")):
                branch = line.startswith("BRDA:")
                fields = line.split(":", 1)[1].split(",")
                if branch and len(fields) != 4:
                    raise ValueError("four fields expected")
                place = int(fields[0])
                if branch:
                    hits = 0 if fields[3] == "-" else int(fields[3])
                else:
                    hits = int(fields[1])
                if current is None:
                    continue
                if (current, place) in excluded:
                    used.add((current, place))
                    continue
                # Lines count in the first pair of totals, branches in the second
                entry = totals.setdefault(current, [0, 0, 0, 0])
                first = 2 if branch else 0
                entry[first] += 1
                entry[first + 1] += hits > 0
            elif line == "end_of_record":
                current = None
            elif not re.match(r"(TN|FN|FNDA|FNF|FNH|BRF|BRH|LF|LH):", line):
                raise ValueError("unknown record")
        except (ValueError, IndexError) as error:
            raise ReportError(f"{info.name}:{number}: cannot read '{line}' ({error})") from None
    stale = sorted(set(excluded) - used)
    if stale:
        raise ReportError("exclusions that match no coverage point: "
                          + ", ".join(f"{name}:{place}" for name, place in stale))
    return totals


def read_cover_counts(data_files):
    """Sum the hits of each cover point of the cover file over every data file."""
    counts = {}
    for data in data_files:
        for number, line in enumerate(data.read_text().splitlines(), 1):
            if line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ReportError(f"{data}:{number}: cannot read '{line[:60]}'")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("t") != "user" or fields.get("f") != COVER_SOURCE:
                continue
            counts[fields["o"]] = counts.get(fields["o"], 0) + int(match.group(2))
    return counts


def planned_cover_points():
    """Return the cover point names listed in the test plan's Cover points section."""
    text = TEST_PLAN.read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=]+\n|\Z)", text, re.S | re.M)
    if not match:
        raise ReportError("the test plan has no Cover points section")
    names = list(dict.fromkeys(re.findall(r"``(c_\w+)``", match.group(1))))
    if not names:
        raise ReportError("the test plan's Cover points section names no cover point")
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", type=pathlib.Path,
                        default=pathlib.Path(os.environ.get("BUILD_DIR", ROOT / "build" / "coverage")))
    parser.add_argument("--optimize", default="-O0",
                        help="C++ optimization of the testbench builds (default -O0)")
    args = parser.parse_args()
    work_root = args.build.resolve()
    work_root.mkdir(parents=True, exist_ok=True)
    failed = 0

    # Build every testbench, the top one first, and start its tests as soon as it is built
    print(f"coverage: building and running testbenches in {work_root}", flush=True)
    benches = [("top", "tb_top", ["-f", "formal/gtw_props.f", "-f", "dv/top/tb.f"])]
    # The unit builds take the cover file too, so a unit test can hit a cover point of its unit
    benches += [(f"unit_{unit}", f"tb_{unit}", [f"dv/unit/{unit}/tb_{unit}.sv", COVER_SOURCE])
                for unit in unit_benches()]
    tests = {"top": [(f"top_{test}", seed, [f"+TEST={test}", f"+OUTDIR={work_root}"])
                     for test, seed in top_tests()]}
    tests.update({f"unit_{unit}": [(f"unit_{unit}", "1", [])] for unit in unit_benches()})
    data_files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 4)) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as run_pool:
        builds = {build_pool.submit(build, work_root, *item, args.optimize) for item in benches}
        runs = set()
        while builds or runs:
            done, _ = concurrent.futures.wait(builds | runs,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                if job in builds:
                    builds.remove(job)
                    name, status, binary, seconds = job.result()
                    log = work_root / name / "build.log"
                    print(f"  {name}: {'built' if status == 0 else f'BUILD FAILED (log {log})'}"
                          f" in {seconds:.0f} s", flush=True)
                    failed += status != 0
                    if status == 0:
                        runs |= {run_pool.submit(run, work_root, test, binary, seed, plusargs)
                                 for test, seed, plusargs in tests[name]}
                    continue
                runs.remove(job)
                name, passed, data, seconds = job.result()
                if passed and not data.exists():
                    passed = False
                    verdict = "FAILED (no coverage data)"
                else:
                    verdict = "passed" if passed else f"FAILED (log {data.parent / 'run.log'})"
                print(f"  {name}: {verdict} in {seconds:.0f} s", flush=True)
                failed += not passed
                if data.exists():
                    data_files.append(data)

    try:
        # Merge the data into one lcov report and sum the RTL points
        info = work_root / "merged.info"
        info.unlink(missing_ok=True)
        if not data_files:
            raise ReportError("no coverage data was written")
        merge = subprocess.run(["verilator_coverage", "--write-info", str(info)]
                               + [str(data) for data in sorted(data_files)],
                               cwd=ROOT, capture_output=True, text=True)
        if merge.returncode != 0:
            raise ReportError(f"verilator_coverage failed: {merge.stderr.strip()}")
        excluded = read_exclusions()
        totals = summarize(info, excluded)
        if not totals:
            raise ReportError(f"no RTL points in {info}")
        counts = read_cover_counts(sorted(data_files))
        planned = planned_cover_points()
    except ReportError as error:
        print(f"coverage: FAIL: {error}")
        return 1

    # Print the figures of each RTL file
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
    for (name, place), reason in sorted(excluded.items()):
        print(f"excluded {name}:{place}: {reason}")

    # Check every cover point of the test plan against the data
    missed = 0
    print(f"{'cover point':28} {'hits':>10}")
    for name in planned:
        hits = counts.get(name)
        note = "" if hits else "  MISSED" if hits == 0 else "  NOT FOUND"
        missed += not hits
        print(f"{name:28} {hits if hits is not None else '-':>10}{note}")
    unlisted = sorted(set(counts) - set(planned))
    for name in unlisted:
        print(f"{name:28} {counts[name]:>10}  NOT IN THE TEST PLAN")

    line_pct = 100.0 * lines[1] / max(lines[0], 1)
    branch_pct = 100.0 * branches[1] / max(branches[0], 1)
    hit = len(planned) - missed
    passed = (line_pct >= TARGET and branch_pct >= TARGET and failed == 0 and missed == 0
              and not unlisted)
    print(f"MEASURED coverage lines {line_pct:.1f}% branches {branch_pct:.1f}% (target {TARGET:.0f}%),"
          f" cover points {hit} of {len(planned)} hit, {failed} tests or builds failed:"
          f" {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
