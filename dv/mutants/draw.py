#!/usr/bin/env python3
"""Draws RTL lines with shuf and gives each a fault from a fixed operator list.

Rows are appended to the table and never rewritten, so a later draw only adds rows.
"""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" <= ", " < "),   # only in conditions, see below
    (" >= ", " > "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1'b1", " - 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" >> ", " << "),
    ("'0", "'1"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|start|done|last|first|busy|"
                           r"pending|full|empty|en|we|count|ptr|level|fire|close|epoch|"
                           r"restart|blank|storm)\w*|_en\b|_valid|_ready|_state|_ptr", re.I)
SKIP = re.compile(r"^\s*(//|`|module|endmodule|import|parameter|localparam|input|output|"
                  r"typedef|function|endfunction|end|begin|else\s*begin\s*$|generate|"
                  r"endgenerate|genvar|logic|assert|assume|cover|a_\w+\s*:|\.\w+\s*\()")


def changed_lines(name, since):
    """Line numbers that the tree adds to a file since a revision, with changes
    of spacing alone left out."""
    diff = subprocess.run(["git", "diff", "-w", "-U0", since, "--", name], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    out = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        out.update(range(first, first + count))
    return out


def eligible(path):
    lines = path.read_text().splitlines()
    in_assert = False
    out = []
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if "ifndef SYNTHESIS" in stripped:
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if not stripped or SKIP.match(text) or stripped.startswith(")") or "unused" in stripped:
            continue
        if mutate(text) is None:
            continue
        out.append((number, text))
    return out


def mutate(text):
    code = text.split("//", 1)[0]
    is_assign = re.match(r"^\s*(?:\w+\s*:\s*)?[\w\.]+(?:\[[^\]]*\])*\s*<=", code) is not None
    for old, new in OPERATORS:
        if old == " <= " and is_assign:
            continue
        if old == "!" and "!=" in code:
            continue
        index = code.find(old)
        if old == " <= " and index >= 0 and is_assign:
            continue
        if index >= 0:
            return text[:index] + new + text[index + len(old):], old, new
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="iguazu")
    parser.add_argument("--tests", default=str(Path(__file__).resolve().parent / "unit_tests.txt"))
    parser.add_argument("--since", default="",
                        help="draw only lines added or changed since this revision")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    tests = {}
    for line in Path(args.tests).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            unit, test = line.split()
            tests[unit] = test

    pools = {"control": [], "data": []}
    for name in args.files:
        path = ROOT / name
        changed = changed_lines(name, args.since) if args.since else None
        for number, text in eligible(path):
            if changed is not None and number not in changed:
                continue
            kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
            pools[kind].append(f"{name}:{number}")

    drawn = []
    with tempfile.NamedTemporaryFile("wb") as source:
        source.write((args.seed * 4096).encode())
        source.flush()
        for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
            with tempfile.NamedTemporaryFile("w") as pool:
                pool.write("\n".join(pools[kind]) + "\n")
                pool.flush()
                picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}",
                                         pool.name], capture_output=True, text=True, check=True)
            drawn += [(kind, item) for item in picked.stdout.split()]

    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    # Ids follow the highest one, because rows that left the table keep theirs unused
    next_id = 1 + max((int(line.split("\t")[0]) for line in existing if line and line[0].isdigit()),
                      default=0)
    rows = []
    for kind, item in drawn:
        name, number = item.rsplit(":", 1)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        new_text, _, _ = mutate(text)
        unit = Path(name).stem
        test = tests.get(unit, "none")
        rows.append("\t".join([str(next_id), name, number, kind, text.strip(), new_text.strip(), test]))
        next_id += 1

    with TABLE.open("a") as table:
        if not existing:
            table.write("# Deliberate test bugs: each row is one planted fault, applied to a copy of\n"
                        "# the RTL and never to the product. Columns: id, file, line, class, old text,\n"
                        "# new text, test that must catch it.\n")
        table.write("\n".join(rows) + "\n")
    print(f"{len(rows)} rows added to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
