#!/usr/bin/env python3
"""Draw mutant lines from the RTL and add them to the mutant table."""

import argparse
import hashlib
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLES = {
    "gigha": (ROOT / "dv" / "mutants" / "mutants.tsv", "M"),
    "hh": (ROOT / "dv" / "mutants" / "hh_mutants.tsv", "H"),
    "du": (ROOT / "dv" / "mutants" / "du_mutants.tsv", "D"),
}
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Unit of each RTL file, and the test that should catch a fault in it
UNITS = {
    "gtw_port_rx.sv": ("port_rx", "unit:port_rx"),
    "gtw_lane_classifier.sv": ("lane_classifier", "unit:lane_classifier"),
    "gtw_lane_queues.sv": ("lane_queues", "unit:lane_queues"),
    "gtw_bank_xbar.sv": ("bank_xbar", "unit:bank_xbar"),
    "gtw_counter_bank.sv": ("counter_bank", "unit:counter_bank"),
    "gtw_wm_tracker.sv": ("wm_tracker", "unit:wm_tracker"),
    "gtw_window_ctrl.sv": ("window_ctrl", "unit:window_ctrl"),
    "gtw_flush_scanner.sv": ("flush_scanner", "unit:flush_scanner"),
    "gtw_side_ring.sv": ("side_ring", "unit:side_ring"),
    "gtw_out_merger.sv": ("out_merger", "unit:out_merger"),
    "gtw_regs.sv": ("regs", "unit:regs"),
}

# Units of the heavy-hitter engine, which has its own table
HH_UNITS = {
    "gtw_hh_sketch_bank.sv": ("hh_sketch_bank", "unit:hh_sketch_bank"),
    "gtw_hh_reporter.sv": ("hh_reporter", "unit:hh_reporter"),
    "gtw_hh_regs.sv": ("hh_regs", "unit:hh_regs"),
}

# Units of the distinct-user counter, which has its own table
DU_UNITS = {
    "gtw_du_user_hash.sv": ("du_user_hash", "unit:du_user_hash"),
    "gtw_du_register_bank.sv": ("du_register_bank", "unit:du_register_bank"),
    "gtw_du_estimator.sv": ("du_estimator", "unit:du_estimator"),
    "gtw_du_divider.sv": ("du_estimator", "unit:du_estimator"),
    "gtw_du_regs.sv": ("du_regs", "unit:du_regs"),
}

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|pop|push|full|empty|busy|grant|state|enable|done|"
    r"start|stall|hold|freeze|open|owns|release|fire|clear|take|go\b")

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("invert-equality", r"==", "!="),
    ("invert-inequality", r"!=", "=="),
    ("swap-and-or", r"&&", "||"),
    ("swap-or-and", r"\|\|", "&&"),
    ("flip-less", r"(?<![<=])<(?![<=])", ">="),
    ("flip-greater-equal", r">=", "<"),
    ("flip-less-equal", r"<=", ">"),
    ("off-by-one-plus", r"\+ 1(?!['\w])", "+ 2"),
    ("off-by-one-minus", r"- 1(?!['\w])", "- 2"),
    ("swap-add-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("drop-negation", r"!(?=[a-z(])", ""),
    ("stuck-one-bit", r"1'b1\b", "1'b0"),
    ("stuck-zero-bit", r"1'b0\b", "1'b1"),
]

SKIP = re.compile(r"^\s*(//|input|output|logic|parameter|localparam|typedef|module|endmodule|"
                  r"import|`|assert|a_[a-z_]+\s*:|end\b|begin\b|else\s*begin\s*$|\)|\}|function|"
                  r"endfunction|return|for\b|generate|endgenerate|always|assign\s+o_cnt)")


def candidates(units):
    """Return logic lines that some operator can change, split by kind."""
    pools = {"control": [], "data": []}
    for name in sorted(units):
        path = ROOT / "rtl" / name
        in_assertions = False
        lines = path.read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            if "`ifndef SYNTHESIS" in text:
                in_assertions = True
            if in_assertions:
                if "`endif" in text:
                    in_assertions = False
                continue
            # A parameter check guards an $error, and a fault in it does not build
            guards_error = number < len(lines) and "$error" in lines[number]
            if SKIP.match(text) or "i_rst_n" in text or guards_error:
                continue
            if "<=" not in text and "=" not in text and "if (" not in text:
                continue
            if mutate(text, "probe")[0] is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            pools[kind].append(f"{name}:{number}")
    return pools


def shuffled(items, seed):
    """Shuffle items with shuf, fed from a fixed byte stream."""
    source = pathlib.Path(os.environ.get("BUILD_DIR", ROOT / "build" / "mutants")) / f"random_{seed}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    source.write_bytes(stream)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


ASSIGNMENT = re.compile(r"^(\s*[\w\[\]\.]+\s*(<=|=)\s*)")


def mutate(text, seed):
    """Apply the first operator, in a per-line rotation, that changes the line.

    The assignment operator itself is kept out of reach, so that a nonblocking
    assignment is never turned into a comparison.
    """
    head = ASSIGNMENT.match(text)
    prefix = head.group(1) if head else ""
    body = text[len(prefix):]
    start = int(hashlib.sha256(f"{seed}:{text}".encode()).hexdigest(), 16) % len(OPERATORS)
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        new, count = re.subn(pattern, replacement, body, count=1)
        if count and new != body:
            return name, prefix + new
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="gigha-twa-mutants")
    parser.add_argument("--block", choices=sorted(TABLES), default="gigha")
    parser.add_argument("--kind", choices=["both", "control", "data"], default="both",
                        help="draw only this kind, to replace a row that left the table")
    args = parser.parse_args()
    table_path, prefix = TABLES[args.block]
    units = {"gigha": UNITS, "hh": HH_UNITS, "du": DU_UNITS}[args.block]

    rows = []
    if table_path.exists():
        rows = [line.split("\t") for line in table_path.read_text().splitlines()
                if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {f"{pathlib.Path(row[2]).name}:{row[3]}" for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    pools = candidates(units)
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data lines")
    half = args.count // 2
    wanted_kinds = (("control", half), ("data", args.count - half))
    if args.kind != "both":
        wanted_kinds = ((args.kind, args.count),)
    drawn = []
    for kind, wanted in wanted_kinds:
        picked = 0
        for place in shuffled(pools[kind], f"{args.seed}:{kind}:{next_id}"):
            if picked == wanted:
                break
            if place in taken:
                continue
            name, number = place.split(":")
            text = (ROOT / "rtl" / name).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text, args.seed)
            if operator is None:
                continue
            drawn.append((kind, name, int(number), operator, text.strip(), new.strip()))
            taken.add(place)
            picked += 1

    with table_path.open("a" if rows else "w") as table:
        if not rows:
            table.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n")
            table.write("# the RTL and run against its test. Rows are only ever added.\n")
            table.write("\t".join(COLUMNS) + "\n")
        for kind, name, number, operator, old, new in drawn:
            unit, test = units[name]
            row = [f"{prefix}{next_id:02d}", unit, f"rtl/{name}", str(number), kind, operator, old, new,
                   test]
            table.write("\t".join(row) + "\n")
            print(f"draw: {prefix}{next_id:02d} {name}:{number} {kind} {operator}")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
