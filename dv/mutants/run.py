#!/usr/bin/env python3
"""Applies each planted fault of the table to a copy of the RTL and runs its test."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent

# A compile error names a source line and the word error in lower case; a failing
# check at run time does not.
BUILD_ERROR = re.compile(r"^\S+:\d+:(\d+:)? error:", re.M)
TIME_OUT = re.compile(r"^wall-clock limit of \d+ s reached$", re.M)

# Bytes kept from each end of a test's output. The runner keeps the verdict
# lines of the rest, and this is more than read_ends reads.
LOG_LIMIT = 4 << 20


def read_rows():
    rows = []
    for line in (HERE / "mutants.tsv").read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        ident, name, number, kind, old, new, test = line.split("\t")
        rows.append(dict(id=ident, file=name, line=int(number), kind=kind, old=old, new=new,
                         test=test))
    return rows


def read_pairs(path):
    out = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, rest = line.partition(" ")
                out[key] = rest.strip()
    return out


def tiered_tests():
    path = ROOT / "dv/tests/tests_tiers.txt"
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines()
            if line.split("#", 1)[0].strip()}


def find_line(lines, row):
    """Index of the drawn line, followed to its new place when edits above it moved it.

    A line that moved is taken only when its text occurs once in the file, so an
    edited or repeated line counts as gone rather than as some other line.
    """
    number = row["line"] - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def read_ends(path, size=1 << 20):
    """First and last megabyte of a log. A fault can make a run print gigabytes
    of assertion messages, and the build errors and the time-out sit at the ends."""
    with path.open("rb") as log:
        head = log.read(size)
        log.seek(0, os.SEEK_END)
        end = log.tell()
        log.seek(max(len(head), end - size))
        tail = log.read()
    return (head + b"\n" + tail).decode(errors="replace")


def run_row(row, args):
    work = ROOT / args.out / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "dv").symlink_to(ROOT / "dv")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return row, "line gone"
    current = lines[index]
    indent = current[: len(current) - len(current.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # Four-beam rows run on the test4 build and rows of the tiered list on testt
    if row["test"].startswith("fb_"):
        build = ["--beams", "4"]
    elif row["test"] in args.tiered:
        build = ["--tiers", "4"]
    else:
        build = ["--beams", "1"]
    cmd = [sys.executable, str(ROOT / "dv/run_tests.py"), "--root", str(work), "--sim", args.sim,
           "--random-start", args.random_start, *build, "--test", row["test"], "--jobs", "1",
           "--known", "/dev/null", "--out", str(work / "tests"), "--log-limit", str(LOG_LIMIT)]
    proc = subprocess.run(cmd, capture_output=True, text=True)
    log = work / "tests" / f"{row['test']}.log"
    text = read_ends(log) if log.exists() else ""
    if proc.returncode == 0:
        return row, "SURVIVED"
    if BUILD_ERROR.search(text):
        return row, "build error"
    if TIME_OUT.search(text):
        return row, "time-out"

    # A killed fault keeps its test log alone
    shutil.rmtree(work / "rtl", ignore_errors=True)
    (work / "dv").unlink(missing_ok=True)
    shutil.rmtree(work / "tests" / "cases", ignore_errors=True)
    return row, "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--random-start", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--ids", default="", help="rows to run, as in 1,5,13; enabled or not")
    args = parser.parse_args()
    args.tiered = tiered_tests()

    enabled = set(read_pairs(HERE / "enabled.txt"))
    waived = read_pairs(HERE / "waived.txt")
    proved = read_pairs(HERE / "proved.txt")
    # A survivor listed as a known issue is reported and does not fail the run
    known = read_pairs(ROOT / "dv/tests/known_issues.txt")
    if args.ids:
        chosen = set(args.ids.split(","))
        rows = [row for row in read_rows() if row["id"] in chosen]
    else:
        rows = [row for row in read_rows() if row["test"] in enabled]
    if not rows:
        print("no planted fault has an enabled test")
        print("0 passed, 1 failed")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state in pool.map(lambda r: run_row(r, args), rows):
            note = ""
            if state == "SURVIVED" and row["id"] in proved:
                state, note = "equivalent", "proof " + proved[row["id"]]
            elif state == "SURVIVED" and row["id"] in waived:
                state, note = "waived", waived[row["id"]]
            elif state == "SURVIVED" and f"planted_fault_{row['id']}" in known:
                state, note = "known issue", "listed as planted_fault_" + row["id"]
            print(f"{row['id']:>3} {state:12s} {row['file']}:{row['line']} {row['test']} {note}",
                  flush=True)
            results.append(state)

    killed = results.count("killed") + results.count("waived") + results.count("equivalent")
    listed = results.count("known issue")
    failed = len(results) - killed - listed
    if results.count("waived") > 2:
        print("more than two waived survivors")
        failed += 1
    print(f"{killed} passed, {failed} failed, {listed} survived as listed known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
