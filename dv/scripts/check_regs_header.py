#!/usr/bin/env python3
"""Check the C register headers against the register tables of their interface specifications."""

import ast
import operator
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GTW_DOC = ROOT / "doc" / "interface.rst"
HH_DOC = ROOT / "doc" / "hh_interface.rst"
DU_DOC = ROOT / "doc" / "du_interface.rst"

# Specification, header, macro prefix, and the section holding each field table. The specifications
# of the engine and the counter keep the CTRL bits of Gigha-TWA and give no table of their own.
PAIRS = [
    (GTW_DOC, ROOT / "include" / "gtw_regs.h", "GTW_",
     [("CTRL", GTW_DOC, "CTRL"), ("STATUS", GTW_DOC, "STATUS")]),
    (HH_DOC, ROOT / "include" / "gtw_hh_regs.h", "GTW_HH_",
     [("CTRL", GTW_DOC, "CTRL"), ("STATUS", HH_DOC, "CTRL and STATUS")]),
    (DU_DOC, ROOT / "include" / "gtw_du_regs.h", "GTW_DU_",
     [("CTRL", GTW_DOC, "CTRL"), ("STATUS", DU_DOC, "CTRL and STATUS")]),
]
HEADING_CHARS = "=-~^\"'`#*+.:_"
BORDER = re.compile(r"^=+( +=+)*\s*$")


def find_headings(lines):
    """Return (line index, title, underline character) for every section title."""
    headings = []
    for n in range(len(lines) - 1):
        title = lines[n].rstrip()
        under = lines[n + 1].rstrip()
        if (title and under and under[0] in HEADING_CHARS and len(set(under)) == 1
                and len(under) >= len(title) and not BORDER.match(under)):
            headings.append((n, title.strip(), under[0]))
    return headings


def section(lines, title):
    """Return the lines of the section named title, up to the next title of its level or above."""
    headings = find_headings(lines)
    levels = []
    for _, _, char in headings:
        if char not in levels:
            levels.append(char)
    for k, (start, name, char) in enumerate(headings):
        if name != title:
            continue
        end = len(lines)
        for later, _, later_char in headings[k + 1:]:
            if levels.index(later_char) <= levels.index(char):
                end = later
                break
        return lines[start + 2:end]
    raise ValueError(f"section '{title}' not found")


def first_table(lines):
    """Parse the first simple table in lines into a header and rows of cells."""
    borders = [n for n, line in enumerate(lines) if BORDER.match(line)]
    if len(borders) < 3:
        raise ValueError("no simple table found")
    top, mid, bottom = borders[0], borders[1], borders[2]
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[top])]

    def cells(line):
        out = []
        for k, (start, end) in enumerate(spans):
            stop = len(line) if k == len(spans) - 1 else spans[k + 1][0]
            out.append(line[start:stop].strip())
        return out

    header = cells(lines[top + 1])
    rows = []
    for line in lines[mid + 1:bottom]:
        if not line.strip():
            continue
        row = cells(line)
        if row[0] == "" and rows:
            # Continuation line: extend the last column only
            rows[-1][-1] += " " + row[-1]
            continue
        rows.append(row)
    return header, rows


def strip_literals(text):
    return text.replace("``", "")


def register_section(path):
    return section(path.read_text().splitlines(), "Registers")


def parse_document(path, prefix, fields):
    """Return the expected definitions: name -> value, or name -> (index, function of index)."""
    regs = register_section(path)
    expected = {}

    # Counter indices
    header, rows = first_table(section(regs, "Counters"))
    counter_indices = []
    for row in rows:
        index = int(row[0])
        counter_indices.append(index)
        expected[f"{prefix}COUNTER_{row[1]}"] = index
    if counter_indices:
        expected[f"{prefix}COUNTER_NUM"] = len(counter_indices)
    print(f"document: {len(counter_indices)} counters")

    # Register map
    header, rows = first_table(regs)
    if header[:2] != ["Offset", "Name"]:
        raise ValueError(f"unexpected register table header {header}")
    for row in rows:
        offset, name, reset, description = row[0], row[1], row[3], strip_literals(row[4])
        indexed = re.fullmatch(r"(0x[0-9A-Fa-f]+)\s*\+\s*(\d+)\s*([a-z])", offset)
        if indexed:
            base, stride, var = int(indexed.group(1), 16), int(indexed.group(2)), indexed.group(3)
            macro = "_".join(part for part in name.split("_") if part != var)
            span = re.search(r"\((\d+) to (\d+)\)", description)
            if span:
                indices = list(range(int(span.group(1)), int(span.group(2)) + 1))
            elif var == "i":
                indices = counter_indices
            else:
                raise ValueError(f"no index range for {name}")
            expected[f"{prefix}{macro}_OFFSET"] = (
                indices, lambda k, base=base, stride=stride: base + stride * k)
        else:
            expected[f"{prefix}{name}_OFFSET"] = int(offset, 16)
        if name in ("ID", "VERSION"):
            expected[f"{prefix}{name}_VALUE"] = int(reset, 16)
    print(f"document: {len(rows)} register rows")

    # CTRL and STATUS fields
    for reg, field_doc, title in fields:
        header, rows = first_table(section(register_section(field_doc), title))
        for row in rows:
            bits = [int(b) for b in row[0].split(":")]
            msb, lsb = max(bits), min(bits)
            expected[f"{prefix}{reg}_{row[1]}_SHIFT"] = lsb
            expected[f"{prefix}{reg}_{row[1]}_MASK"] = ((1 << (msb - lsb + 1)) - 1) << lsb
        print(f"document: {len(rows)} {reg} fields from {field_doc.name}")
    return expected


OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.LShift: operator.lshift,
    ast.RShift: operator.rshift,
    ast.BitOr: operator.or_,
    ast.BitAnd: operator.and_,
    ast.BitXor: operator.xor,
}


def evaluate(text, names):
    """Evaluate a C integer constant expression made of literals, names and plain operators."""
    text = re.sub(r"\(\s*(unsigned( int)?|uint32_t|int)\s*\)", "", text)
    text = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", text)

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in names:
            return names[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
            return ~walk(node.operand)
        raise ValueError(f"cannot evaluate '{text}'")

    return walk(ast.parse(text.strip(), mode="eval"))


def parse_header(path):
    """Return the header's definitions: name -> value, or name -> function of its argument."""
    text = path.read_text()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    found = {}
    values = {}

    guard = re.search(r"#\s*ifndef\s+(\w+)\s*\n\s*#\s*define\s+\1\s*\n", text)
    guard_name = guard.group(1) if guard else None

    for match in re.finditer(r"^\s*#\s*define\s+(\w+)(\(\s*(\w+)\s*\))?[ \t]*(.*)$", text, re.M):
        name, arg, body = match.group(1), match.group(3), match.group(4).strip()
        if name == guard_name:
            continue
        if arg:
            found[name] = (lambda k, body=body, arg=arg:
                           evaluate(re.sub(rf"\b{arg}\b", str(k), body), values))
        else:
            values[name] = evaluate(body, values)
            found[name] = values[name]

    for match in re.finditer(r"\benum\b[^{]*\{(.*?)\}", text, re.S):
        last = -1
        for entry in match.group(1).split(","):
            entry = entry.strip()
            if not entry:
                continue
            name, _, value = entry.partition("=")
            name = name.strip()
            last = evaluate(value, values) if value.strip() else last + 1
            values[name] = last
            found[name] = last
    return found


def check_pair(doc, header, prefix, fields):
    """Compare one header with its specification and return 0 when they agree."""
    print(f"reading {doc.name} and {header.name}")
    try:
        expected = parse_document(doc, prefix, fields)
        actual = parse_header(header)
    except (OSError, ValueError, SyntaxError) as err:
        print(f"FAIL: {err}")
        return 1
    print(f"header: {len(actual)} definitions")
    if not expected or not actual:
        print("FAIL: nothing parsed")
        return 1

    compared = 0
    failures = 0
    for name, want in expected.items():
        have = actual.get(name)
        if have is None:
            print(f"FAIL {name}: missing from the header")
            failures += 1
            continue
        if isinstance(want, tuple):
            indices, formula = want
            if not callable(have):
                print(f"FAIL {name}: header defines no macro of an index")
                failures += 1
                continue
            bad = [k for k in indices if have(k) != formula(k)]
            compared += len(indices)
            if bad:
                print(f"FAIL {name}({bad[0]}): header 0x{have(bad[0]):03X}, "
                      f"document 0x{formula(bad[0]):03X}")
                failures += 1
            else:
                print(f"ok   {name}(0..{indices[-1]}) = 0x{formula(indices[0]):03X} + "
                      f"0x{formula(indices[1]) - formula(indices[0]) if len(indices) > 1 else 0:X} * index")
        else:
            compared += 1
            if callable(have) or have != want:
                shown = "a macro of an index" if callable(have) else f"0x{have:X}"
                print(f"FAIL {name}: header {shown}, document 0x{want:X}")
                failures += 1
            else:
                print(f"ok   {name} = 0x{want:X}")

    for name in actual:
        if name not in expected:
            print(f"FAIL {name}: defined in the header but not in the document")
            failures += 1

    print(f"{compared} values compared, {failures} mismatches")
    return 1 if failures or compared == 0 else 0


def main():
    failed = [header.name for doc, header, prefix, fields in PAIRS
              if check_pair(doc, header, prefix, fields)]
    print(f"headers: {len(PAIRS) - len(failed)} of {len(PAIRS)} agree with their specifications"
          + (f", {', '.join(failed)} not" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
