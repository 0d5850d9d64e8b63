#!/usr/bin/env python3
"""Writes the file of one row of the planted-fault table, with the row applied, to a folder."""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/mutants"))

from run import find_line  # noqa: E402


def main():
    ident, out_dir = sys.argv[1], Path(sys.argv[2])
    for line in (ROOT / "dv/mutants/mutants.tsv").read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        row, name, number, _, old, new, _ = line.split("\t")
        if row != ident:
            continue
        lines = (ROOT / name).read_text().splitlines(keepends=True)
        index = find_line(lines, dict(line=int(number), old=old))
        if index is None:
            sys.exit(f"row {ident}: {name} no longer holds '{old}' at line {number} or once elsewhere")
        current = lines[index]
        indent = current[: len(current) - len(current.lstrip())]
        lines[index] = indent + new + "\n"
        out_dir.mkdir(parents=True, exist_ok=True)
        (out_dir / Path(name).name).write_text("".join(lines))
        return 0
    sys.exit(f"no row {ident}")


if __name__ == "__main__":
    sys.exit(main())
