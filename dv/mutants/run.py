#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
BUILD = pathlib.Path(os.environ.get("BUILD_DIR", ROOT / "build" / "mutants"))
TIMEOUT_S = 600


def read_rows(table):
    rows = []
    for line in table.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new",
                              "test"], fields)))
    return rows


def read_waivers(table):
    waivers = table.with_name(table.name.replace("mutants", "waivers"))
    if not waivers.exists():
        return {}
    waived = {}
    for line in waivers.read_text().splitlines():
        if line and not line.startswith("#"):
            mutant, reason = line.split("\t", 1)
            waived[mutant] = reason
    return waived


def top_seed(name, bench):
    """Return the seed that the test list of a bench gives a top-level test."""
    for line in (ROOT / "dv" / bench / "tests.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == name:
            return fields[1] if len(fields) > 1 else "1"
    raise ValueError(f"top-level test {name} is not in the test list")


def test_command(test, file_list, outdir):
    """Build the simulator command of a unit or top-level test, as make test runs it."""
    sim = shlex.split(os.environ["SIM"])
    seed_option = os.environ.get("SIM_SEED", "--seed")
    kind, name = test.split(":")
    if kind == "unit":
        return sim + ["-f", str(file_list), f"dv/unit/{name}/tb_{name}.sv", "--top", f"tb_{name}",
                      seed_option, "1"]
    if kind == "du":
        return sim + ["-f", str(file_list), "-f", "formal/gtw_du_walk_props.f", "-f", "formal/gtw_du_props.f",
                      "-f", "dv/du_top/tb.f",
                      "--top", "tb_du_top", seed_option,
                      top_seed(name, "du_top"), f"+TEST={name}", f"+OUTDIR={outdir}"]
    if kind == "hh":
        return sim + ["-f", str(file_list), "-f", "formal/gtw_hh_props.f", "-f", "dv/hh_top/tb.f",
                      "--top", "tb_hh_top", seed_option, top_seed(name, "hh_top"), f"+TEST={name}",
                      f"+OUTDIR={outdir}"]
    return sim + ["-f", str(file_list), "-f", "formal/gtw_props.f", "-f", "dv/top/tb.f", "--top",
                  "tb_top", seed_option, top_seed(name, "top"), f"+TEST={name}", f"+OUTDIR={outdir}"]


def base_list(test):
    """Return the file list of the block that a test builds."""
    kind, name = test.split(":")
    if kind == "du" or name.startswith("du_"):
        return ROOT / "rtl" / "gtw_du.f"
    engine = kind == "hh" or name.startswith("hh_")
    return ROOT / "rtl" / ("gtw_hh.f" if engine else "gtw.f")


def run_mutant(row):
    """Return the outcome of one mutant: killed, equivalent, survived, no-build or line-gone."""
    work = BUILD / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    (work / "rtl").mkdir(parents=True)
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that edits above it have moved, as long as its text is unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line-gone", ""
        index = matches[0]
    text = lines[index]
    lines[index] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
    mutated = work / "rtl" / source.name
    mutated.write_text("".join(lines))

    file_list = work / "files.f"
    entries = base_list(row["test"]).read_text().split()
    file_list.write_text("\n".join(str(mutated) if entry == row["file"] else entry
                                   for entry in entries) + "\n")

    log = work / "run.log"
    elab = shlex.split(os.environ["SIM_ELAB"])
    command = test_command(row["test"], file_list, work)
    build = subprocess.run(elab + command[len(shlex.split(os.environ["SIM"])):], cwd=ROOT,
                           capture_output=True, text=True)
    if build.returncode != 0:
        log.write_text(build.stdout + build.stderr)
        return row, "no-build", str(log)
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=TIMEOUT_S)
        output = result.stdout + result.stderr
        status = result.returncode
    except subprocess.TimeoutExpired:
        log.write_text("wall-clock time-out\n")
        return row, "time-out", str(log)
    log.write_text(output)
    passed = status == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    if passed and (EQUIV / f"{row['id']}.ys").exists():
        return row, prove_equivalent(row, work, mutated), str(work / "equiv.log")
    return row, "survived" if passed else "killed", str(log)


def prove_equivalent(row, work, mutated):
    """Run the equivalence proof of a surviving mutant against the original RTL."""
    script = (EQUIV / f"{row['id']}.ys").read_text()
    script = script.replace("@ROOT@", str(ROOT)).replace("@MUTANT@", str(mutated))
    (work / "equiv.ys").write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", str(work / "equiv.ys")], cwd=work,
                                capture_output=True, text=True, timeout=TIMEOUT_S)
        (work / "equiv.log").write_text(result.stdout + result.stderr)
        return "equivalent" if result.returncode == 0 else "survived"
    except subprocess.TimeoutExpired:
        (work / "equiv.log").write_text("wall-clock time-out\n")
        return "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("ids", nargs="*", help="mutant ids to run (default: all)")
    args = parser.parse_args()

    rows = [row for row in read_rows(args.table) if not args.ids or row["id"] in args.ids]
    if not rows:
        print("mutants: the table has no rows to run")
        return 1
    waived = read_waivers(args.table)
    BUILD.mkdir(parents=True, exist_ok=True)
    print(f"mutants: running {len(rows)} deliberate test bugs of {args.table.name} on {args.jobs} jobs")

    failures = 0
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, log in pool.map(run_mutant, rows):
            counts[outcome] = counts.get(outcome, 0) + 1
            note = ""
            if outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif outcome not in ("killed", "equivalent"):
                failures += 1
            print(f"  {row['id']} {row['file']}:{row['line']} {row['operator']} "
                  f"-> {row['test']}: {outcome}{note} {log}")
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most two are allowed")
        failures += 1
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
