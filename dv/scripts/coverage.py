#!/usr/bin/env python3
"""Build the testbenches with line, branch and cover point coverage, run them and check the figures."""

import argparse
import concurrent.futures
import dataclasses
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
TARGET = 90.0


@dataclasses.dataclass(frozen=True)
class Block:
    """What one block builds, runs and checks."""

    file_list: str
    top_name: str
    top_bench: str
    top_sources: list
    tests: str
    cover_source: str
    exclusions: str
    cover_section: str
    unit_prefix: str = ""
    counted_prefix: str = ""
    exclusions_required: bool = False
    all_builds_at_once: bool = False
    first_runs: tuple = ()
    left_out: tuple = ()


# The engine's top-level build takes its cover file here only, so that the simulator's runs of
# the same bench stay as they are. The engine builds all of its benches at once and starts its
# longest runs first. Its two line-rate tests take about as long as all of its other tests and
# are not needed for its figures or cover points, so they are left out here as the test plan
# explains. Both still run whole in make test. The counter's cover file, builds and run order
# follow the engine's. It leaves out its flush duration test and its uniform line-rate test,
# which hit no point that the others miss, and its figures count only its own units, those
# named gtw_du_, because its shared units are measured with Gigha-TWA.
BLOCKS = {
    "gigha": Block("rtl/gtw.f", "top", "tb_top", ["-f", "formal/gtw_props.f", "-f", "dv/top/tb.f"],
                   "dv/top/tests.txt", "dv/top/gtw_cover.sv", "dv/coverage_exclusions.txt",
                   "Cover points"),
    "hh": Block("rtl/gtw_hh.f", "hh", "tb_hh_top",
                ["-f", "formal/gtw_hh_props.f", "-f", "dv/hh_top/tb.f", "dv/hh_top/gtw_hh_cover.sv"],
                "dv/hh_top/tests.txt", "dv/hh_top/gtw_hh_cover.sv", "dv/hh_coverage_exclusions.txt",
                "Heavy-hitter engine cover points", unit_prefix="hh_", exclusions_required=True,
                all_builds_at_once=True,
                first_runs=("hh_random_soak", "hh_short_panes", "hh_p_sweep", "unit_hh_sketch_bank",
                            "hh_threshold_change", "hh_output_backpressure", "hh_storm",
                            "hh_review_own_pane_admission", "hh_review_skip_slots"),
                left_out=("line_rate_uniform", "line_rate_zipf")),
    "du": Block("rtl/gtw_du.f", "du", "tb_du_top",
                ["-f", "formal/gtw_du_walk_props.f", "-f", "formal/gtw_du_props.f", "-f", "dv/du_top/tb.f",
                 "dv/du_top/gtw_du_cover.sv"],
                "dv/du_top/tests.txt", "dv/du_top/gtw_du_cover.sv", "dv/du_coverage_exclusions.txt",
                "Distinct-user counter cover points", unit_prefix="du_", counted_prefix="gtw_du_",
                exclusions_required=True, all_builds_at_once=True,
                first_runs=("du_line_rate_zipf", "du_watermarks", "du_export_backpressure",
                            "du_reset_traffic", "du_mixed_checks", "du_review_drain_in_flight",
                            "du_review_skip_during_flush", "unit_du_estimator", "unit_du_regs"),
                left_out=("flush_duration", "line_rate_uniform")),
}


class ReportError(Exception):
    """A coverage report that is missing or cannot be read."""


def unit_benches(block):
    """Return the block's unit benches: those named with its prefix, or for Gigha-TWA those
    named with no other block's prefix."""
    others = tuple(other.unit_prefix for other in BLOCKS.values() if other.unit_prefix)
    names = sorted(path.parent.name for path in (ROOT / "dv" / "unit").glob("*/tb_*.sv"))
    if block.unit_prefix:
        return [name for name in names if name.startswith(block.unit_prefix)]
    return [name for name in names if not name.startswith(others)]


def known_failures():
    """Return the run names of the tests listed as failing in the known issues, such as top_smoke."""
    text = KNOWN_ISSUES.read_text() if KNOWN_ISSUES.exists() else ""
    return {name.replace(":", "_") for name in re.findall(r"^- ``([a-z0-9_:]+)``", text, re.M)}


def top_tests(block):
    tests = []
    for line in (ROOT / block.tests).read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            tests.append((fields[0], fields[1] if len(fields) > 1 else "1"))

    # Refuse a left-out name that the test list does not hold, so that a rename is noticed
    missing = sorted(set(block.left_out) - {test for test, _ in tests})
    if missing:
        raise ReportError(f"tests left out of coverage are not in {block.tests}: {', '.join(missing)}")
    return [(test, seed) for test, seed in tests if test not in block.left_out]


def rtl_files(block):
    """Return the names of the RTL files in the block's file list that its figures count."""
    names = []
    for line in (ROOT / block.file_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//", "+", "-")):
            name = pathlib.Path(line).name
            if name.startswith(block.counted_prefix):
                names.append(name)
    return names


def run_timed(command, log):
    """Run a command with its output in log and return its exit status and CPU seconds, those of
    the compilers it starts included."""
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def build(work_root, name, top, file_list, sources, optimize):
    """Compile one testbench with coverage."""
    work = work_root / name
    work.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-CFLAGS", optimize,
               "--coverage-line", "--coverage-user", "-j", "4", "--Mdir", str(work / "obj"),
               "--top-module", top, "-f", file_list] + sources
    start = time.monotonic()
    status, cpu = run_timed(command, work / "build.log")
    seconds = time.monotonic() - start
    (work / "build.time").write_text(f"{seconds:.1f} s, {cpu:.1f} s CPU\n")
    return name, status, work / "obj" / f"V{top}", seconds, cpu


def run(work_root, name, binary, seed, plusargs):
    """Run one compiled testbench and keep its coverage data."""
    work = work_root / name
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    data.unlink(missing_ok=True)
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}"] + plusargs
    start = time.monotonic()
    log = work / "run.log"
    if binary.exists():
        status, cpu = run_timed(command, log)
        output = log.read_text(errors="replace")
    else:
        output = f"no binary {binary}\n"
        status, cpu = 1, 0.0
        log.write_text(output)
    seconds = time.monotonic() - start
    (work / "run.time").write_text(f"{seconds:.1f} s, {cpu:.1f} s CPU\n")
    passed = (status == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
              and not any(line.startswith("ERROR") for line in output.splitlines()))
    return name, passed, data, seconds, cpu


def read_exclusions(path, required):
    """Return the excluded (file, line) pairs with their reasons."""
    excluded = {}
    path = ROOT / path
    if not path.exists():
        if required:
            raise ReportError(f"no exclusions file {path.name}")
        return excluded
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"(gtw_\w+\.sv):(\d+)\s+(\S.*)", line.strip())
        if not match:
            raise ReportError(f"{path.name}:{number}: expected 'file:line reason', got '{line}'")
        excluded[(match.group(1), int(match.group(2)))] = match.group(3)
    return excluded


def summarize(info, excluded, names, missed):
    """Sum line and branch points of the named RTL files from an lcov file, refusing any line it
    cannot read, and add the points never hit to missed."""
    if not info.exists():
        raise ReportError(f"no coverage report {info}")
    totals = {}
    used = set()
    current = None
    for number, line in enumerate(info.read_text().splitlines(), 1):
        try:
            if line.startswith("SF:"):
                path = pathlib.Path(line[3:])
                current = path.name if path.parent.name == "rtl" and path.name in names else None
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
                if not hits:
                    places = missed.setdefault(current, ([], []))[1 if branch else 0]
                    places.append(place)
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


def read_cover_counts(data_files, cover_source):
    """Sum the hits of each cover point of the cover file over every data file."""
    counts = {}
    for data in data_files:
        for number, line in enumerate(data.read_text().splitlines(), 1):
            if line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ReportError(f"{data}:{number}: cannot read '{line[:60]}'")
            try:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                if fields.get("t") != "user" or fields.get("f") != cover_source:
                    continue
                counts[fields["o"]] = counts.get(fields["o"], 0) + int(match.group(2))
            except (ValueError, KeyError) as error:
                raise ReportError(f"{data}:{number}: cannot read '{line[:60]}' ({error})") from None
    return counts


def planned_cover_points(section):
    """Return the cover point names listed in the given section of the test plan."""
    text = TEST_PLAN.read_text()
    match = re.search(rf"^{re.escape(section)}\n-+\n(.*?)(?=^\S[^\n]*\n[-=]+\n|\Z)", text, re.S | re.M)
    if not match:
        raise ReportError(f"the test plan has no {section} section")
    names = list(dict.fromkeys(re.findall(r"``(c_\w+)``", match.group(1))))
    if not names:
        raise ReportError(f"the test plan's {section} section names no cover point")
    return names


def line_ranges(places):
    """Write line numbers as ranges of consecutive lines."""
    runs = []
    for place in sorted(set(places)):
        if runs and place == runs[-1][1] + 1:
            runs[-1][1] = place
        else:
            runs.append([place, place])
    return ", ".join(str(first) if first == last else f"{first}-{last}" for first, last in runs)


def branch_places(places):
    """Write branch lines with the number of arms missed where it is more than one."""
    counts = {}
    for place in places:
        counts[place] = counts.get(place, 0) + 1
    return ", ".join(f"{place}" if counts[place] == 1 else f"{place} (x{counts[place]})"
                     for place in sorted(counts))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="gigha",
                        help="Gigha-TWA (gigha, the default), the heavy-hitter engine (hh) or the"
                             " distinct-user counter (du)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", type=pathlib.Path, default=os.environ.get("BUILD_DIR"),
                        help="work folder (default build/coverage for gigha, build/coverage_<block>"
                             " for the others)")
    parser.add_argument("--optimize", default="-O0",
                        help="C++ optimization of the testbench builds (default -O0)")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    default_build = "coverage" if args.block == "gigha" else f"coverage_{args.block}"
    work_root = pathlib.Path(args.build or ROOT / "build" / default_build).resolve()
    work_root.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    cpu_total = 0.0
    failed = 0
    known_failed = 0
    known = known_failures()

    # Build every testbench, the top one first, and start its tests as soon as it is built
    print(f"coverage: building and running the {args.block} testbenches in {work_root}", flush=True)
    try:
        top_list = top_tests(block)
    except ReportError as error:
        print(f"coverage: FAIL: {error}")
        return 1
    for test in block.left_out:
        print(f"coverage: {block.top_name}:{test} is left out of this run, as the test plan explains",
              flush=True)
    top_name = block.top_name
    benches = [(top_name, block.top_bench, block.file_list, block.top_sources)]
    # The unit builds take the cover file too, so a unit test can hit a cover point of its unit
    benches += [(f"unit_{unit}", f"tb_{unit}", block.file_list,
                 [f"dv/unit/{unit}/tb_{unit}.sv", block.cover_source])
                for unit in unit_benches(block)]
    tests = {top_name: [(f"{top_name}_{test}", seed, [f"+TEST={test}", f"+OUTDIR={work_root}"])
                        for test, seed in top_list]}
    tests.update({f"unit_{unit}": [(f"unit_{unit}", "1", [])] for unit in unit_benches(block)})
    build_slots = len(benches) if block.all_builds_at_once else max(1, args.jobs // 4)
    data_files = []
    waiting = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=build_slots) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as run_pool:
        builds = {build_pool.submit(build, work_root, *item, args.optimize) for item in benches}
        runs = set()
        while builds or runs:
            done, _ = concurrent.futures.wait(builds | runs,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                if job in builds:
                    builds.remove(job)
                    name, status, binary, seconds, cpu = job.result()
                    cpu_total += cpu
                    log = work_root / name / "build.log"
                    print(f"  {name}: {'built' if status == 0 else f'BUILD FAILED (log {log})'}"
                          f" in {seconds:.0f} s", flush=True)
                    failed += status != 0
                    if status == 0:
                        waiting += [(test, binary, seed, plusargs)
                                    for test, seed, plusargs in tests[name]]
                    continue
                runs.remove(job)
                name, passed, data, seconds, cpu = job.result()
                cpu_total += cpu
                # A listed test that fails neither fails the step nor adds to the figures. A passing
                # test without coverage data still fails, listed or not.
                if not passed and name in known:
                    print(f"  {name}: failed, listed as a known issue, its coverage not merged"
                          f" (log {data.parent / 'run.log'}) in {seconds:.0f} s", flush=True)
                    known_failed += 1
                    continue
                if passed and not data.exists():
                    passed = False
                    verdict = "FAILED (no coverage data)"
                else:
                    verdict = "passed" if passed else f"FAILED (log {data.parent / 'run.log'})"
                print(f"  {name}: {verdict} in {seconds:.0f} s", flush=True)
                failed += not passed
                if data.exists():
                    data_files.append(data)

            # Start waiting runs on free workers, the block's longest runs first
            waiting.sort(key=lambda item: (block.first_runs.index(item[0])
                                           if item[0] in block.first_runs else len(block.first_runs)))
            while waiting and len(runs) < args.jobs:
                test, binary, seed, plusargs = waiting.pop(0)
                runs.add(run_pool.submit(run, work_root, test, binary, seed, plusargs))

    print(f"coverage: builds and runs took {time.monotonic() - started:.0f} s,"
          f" {cpu_total:.0f} s CPU", flush=True)

    missed_points = {}
    try:
        # Merge the data into one lcov report and sum the points of the block's RTL files
        info = work_root / "merged.info"
        info.unlink(missing_ok=True)
        if not data_files:
            raise ReportError("no coverage data was written")
        merge = subprocess.run(["verilator_coverage", "--write-info", str(info)]
                               + [str(data) for data in sorted(data_files)],
                               cwd=ROOT, capture_output=True, text=True)
        if merge.returncode != 0:
            raise ReportError(f"verilator_coverage failed: {merge.stderr.strip()}")
        excluded = read_exclusions(block.exclusions, block.exclusions_required)
        totals = summarize(info, excluded, set(rtl_files(block)), missed_points)
        if not totals:
            raise ReportError(f"no RTL points in {info}")
        counts = read_cover_counts(sorted(data_files), block.cover_source)
        planned = planned_cover_points(block.cover_section)
    except ReportError as error:
        print(f"coverage: FAIL: {error}")
        return 1

    # Print the figures of each RTL file, with the points missed where a file is below the target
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
        if line_pct < TARGET or branch_pct < TARGET:
            missed_lines, missed_branches = missed_points.get(name, ([], []))
            print(f"  missed lines: {line_ranges(missed_lines) or 'none'}")
            print(f"  missed branch arms: {branch_places(missed_branches) or 'none'}")
    for (name, place), reason in sorted(excluded.items()):
        print(f"excluded {name}:{place}: {reason}")

    # Keep every missed point of the block for a closer look
    with (work_root / "missed.txt").open("w") as handle:
        for name, (missed_lines, missed_branches) in sorted(missed_points.items()):
            handle.write(f"{name} lines: {line_ranges(missed_lines)}\n")
            handle.write(f"{name} branch arms: {branch_places(missed_branches)}\n")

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
    label = "coverage" if args.block == "gigha" else f"{args.block} coverage"
    print(f"MEASURED {label} lines {line_pct:.1f}% branches {branch_pct:.1f}% (target {TARGET:.0f}%),"
          f" cover points {hit} of {len(planned)} hit, {failed} tests or builds failed"
          f" ({known_failed} known):"
          f" {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
