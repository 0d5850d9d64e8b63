#!/usr/bin/env python3
import argparse
import fnmatch
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/tests"))

from random_four_beam import random_case  # noqa: E402

# Test list of each beam count, and of the tiered build at one beam. Four-beam
# rows run on the test4 build and tiered rows on testt, which tb_top and the
# system benches select by a define.
LISTS = {1: "dv/tests/tests.txt", 4: "dv/tests/tests4.txt"}
TIERS_LIST = "dv/tests/tests_tiers.txt"

VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "-Wno-fatal"]
# Random start state of the top-level builds. The bound module clears the
# counts after the first reset edge, so the random contents at time zero add
# no hits. Verilator counts the loop bodies of some combinational blocks only
# in the evaluation at time zero, so each of these builds also runs one row
# from a zero start without clearing, as the unit and system builds do.
RANDOM_START_BUILD = ["--x-assign", "unique", "--x-initial", "unique",
                      "dv/coverage/reset_zero.sv", ROOT / "dv/coverage/reset_zero.cpp"]

# The generated C++ is large and most binaries run for seconds, so the
# compiler's light optimization levels save more time than they cost. A unit
# bench runs once, for a few seconds, so its model is not optimized at all
# (the register bench compiled in 230 s of CPU time at -O0 against 580 at -O1
# and ran in 3 s against 1).
MAKE_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
UNIT_MAKE_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Seconds a row is expected to take where no earlier run has timed it. They
# only order the work, longest first.
GUESS = {"system": 300.0, "top4": 40.0, "topt": 40.0, "top": 20.0, "unit": 15.0}
BUILD_PRIORITY = 1e6

RTL_GLOB = "rtl/igz_*.sv"
TARGET = 90.0


# ==========================================================================
# TEST LIST
# ==========================================================================
def read_table(path, columns=3):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split(None, columns - 1))
    return rows


def variant_define(variant):
    return f"+define+IGZ_VARIANT_{variant.upper()}"


# A build is a pair of beam and tier counts, of which one is always 1
def build_defines(beams, tiers):
    return ([f"+define+IGZ_BEAMS{beams}"] if beams > 1 else []) \
        + ([f"+define+IGZ_TIERS{tiers}"] if tiers > 1 else [])


def build_tag(beams, tiers):
    return str(beams) if beams > 1 else "t" if tiers > 1 else ""


def part_name(variant, beams, tiers):
    return variant + (f" x{beams}" if beams > 1 else "") + (f" {tiers} tiers" if tiers > 1 else "")


def list_path(args, beams, tiers):
    return Path(args.list_tiers if tiers > 1 else args.list4 if beams > 1 else args.list)


class Build:
    def __init__(self, name, top, file_lists, params=(), random_start=False, defines=()):
        self.name = name
        self.top = top
        self.file_lists = file_lists
        self.params = list(params)
        self.defines = list(defines)
        self.random_start = random_start
        self.make_opt = MAKE_OPT
        self.dir = None
        self.ok = False
        self.error = ""


class Run:
    def __init__(self, name, build, plusargs=(), case=None):
        self.name = name
        self.build = build
        self.plusargs = list(plusargs)
        self.case = case
        self.state = "FAIL"
        self.error = ""
        self.seconds = 0.0
        self.dat = None
        self.variant = "stream"
        self.beams = 1
        self.tiers = 1
        self.part = None  # (variant, beams, tiers) of a top-level or system run
        self.kind = "unit"
        self.row = name
        self.zero_start = False


def read_list(path):
    listed = read_table(path, 4) if path.exists() else []
    return [row + [""] * (4 - len(row)) for row in listed]


# Rows are name, kind, variant ("-" where no top is simulated) and target.
# Unit benches come from the single-beam list and the unit folders, top-level
# and system rows from the list of each build.
def collect(args, variants, build_counts):
    builds = {}
    runs = []
    lists = {counts: read_list(list_path(args, *counts)) for counts in build_counts}
    listed = lists.get((1, 1), [])
    unknown = [f"{row[0]} names the unknown variant '{row[2]}'"
               for rows in lists.values() for row in rows
               if row[2] != "-" and row[2] not in ("stream", "pkt")]
    for counts in build_counts:
        path = list_path(args, *counts)
        if not path.exists():
            unknown.append(f"test list {path} is missing")

    # Unit benches: every folder, named as in the list where listed
    unit_names = {}
    for row in listed:
        if row[1] == "unit" and row[3]:
            unit_names[(ROOT / row[3].split()[0]).resolve()] = row[0]
    folders = {path.resolve() for path in (ROOT / "dv/unit").glob("*/") if path.is_dir()}
    folders |= set(unit_names)
    for folder in sorted(folders):
        name = unit_names.get(folder, folder.name)
        build = Build(name, "tb_" + folder.name, [folder / "files.f"])
        build.make_opt = UNIT_MAKE_OPT
        builds[name] = build
        runs.append(Run(name, build))

    # Top-level cases share one binary per variant and build
    for beams, tiers in build_counts:
        rows = lists[(beams, tiers)]
        tag = build_tag(beams, tiers)
        for variant in variants:
            variant_list = ROOT / f"rtl/igz_frb_{variant}.f"
            defines = [variant_define(variant)] + build_defines(beams, tiers)
            top_rows = [row for row in rows if row[1] == "top" and row[2] == variant]
            if top_rows:
                top = Build(f"tb_top_{variant}{tag}", "tb_top",
                            [variant_list, ROOT / "dv/tb/files.f"],
                            random_start=args.random_start, defines=defines)
                builds[top.name] = top
                for row in top_rows:
                    words = row[3].split()
                    plusargs = [word for word in words if word.startswith("+")]
                    cases = [word for word in words if not word.startswith("+")]
                    run = Run(row[0], top, plusargs, cases[0] if cases else None)
                    run.kind = "top4" if beams > 1 else "topt" if tiers > 1 else "top"
                    run.variant = variant
                    run.beams = beams
                    run.tiers = tiers
                    run.part = (variant, beams, tiers)
                    runs.append(run)

            # Full-design benches with a top of their own. Rows of one bench
            # that differ only in plusargs share its binary.
            system_builds = {}
            for row in rows:
                if row[1] == "system" and row[2] == variant:
                    words = row[3].split()
                    bench = words[0] if words else ""
                    folder, _, top_name = bench.partition(":")
                    build = system_builds.get(bench)
                    if build is None:
                        build = Build(row[0], top_name or "(none)",
                                      [variant_list, ROOT / folder / "files.f"], defines=defines)
                        builds[row[0]] = build
                        system_builds[bench] = build
                    run = Run(row[0], build, words[1:])
                    run.kind = "system"
                    run.variant = variant
                    run.beams = beams
                    run.tiers = tiers
                    run.part = (variant, beams, tiers)
                    runs.append(run)

    every_row = [row for rows in lists.values() for row in rows]
    others = [row[0] for row in every_row if row[1] in ("pytest", "script")]
    unknown += [f"{row[0]} has the unknown kind '{row[1]}'" for row in every_row
                if row[1] not in ("unit", "top", "system", "pytest", "script")]
    unique = {}
    for run in runs:
        if run.name in unique:
            unknown.append(f"{run.name} is listed twice, only its first entry ran")
        else:
            unique[run.name] = run
    return builds, list(unique.values()), others, unknown


# ==========================================================================
# BUILD AND RUN
# ==========================================================================
def call(cmd, log, timeout, cwd=ROOT):
    start = time.monotonic()
    with open(log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(str(word)) for word in cmd) + "\n")
        out.flush()
        try:
            code = subprocess.run([str(word) for word in cmd], cwd=cwd, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            code = -1
        except OSError as error:
            out.write(f"\n{error}\n")
            code = -2
    return code, time.monotonic() - start


def first_error(log):
    lines = Path(log).read_text(errors="replace").splitlines()
    tail = [line for line in lines if line.strip()]
    for line in lines:
        if line.startswith("Traceback"):
            return tail[-1].strip()[:240]
        if re.search(r"%(Error|Fatal)|wall-clock limit", line):
            return line.strip()[:240]
    for line in lines:
        if re.search(r"\b(error|FAIL)\b", line, re.IGNORECASE):
            return line.strip()[:240]
    return tail[-1].strip()[:240] if tail else "no output"


def build_one(build, out_dir, jobs, timeout):
    build.dir = out_dir / "obj" / build.name
    log = out_dir / "logs" / f"{build.name}.build.log"
    missing = [str(path.relative_to(ROOT)) for path in build.file_lists if not path.exists()]
    if missing:
        log.write_text(f"missing file list: {' '.join(missing)}\n")
        build.error = f"missing file list {' '.join(missing)}"
        return build
    if build.dir.exists():
        shutil.rmtree(build.dir)
    build.dir.mkdir(parents=True)
    cmd = VERILATOR + ["-j", str(jobs), "--build-jobs", str(jobs), "-MAKEFLAGS", build.make_opt,
                       "--Mdir", build.dir, "--top-module", build.top]
    if build.random_start:
        cmd += RANDOM_START_BUILD
    cmd += [f"-G{param}" for param in build.params]
    cmd += build.defines
    for path in build.file_lists:
        cmd += ["-f", path.relative_to(ROOT)]
    code, _ = call(cmd, log, timeout)
    build.ok = code == 0 and (build.dir / f"V{build.top}").exists()
    if not build.ok:
        build.error = first_error(log)

    # Only the binary is needed from here on. The generated C++, the objects and
    # the precompiled headers take about 300 MB a build, and a failed build can
    # be repeated from the command at the top of its log.
    if build.ok:
        remove_except(build.dir, build.dir / f"V{build.top}")
    else:
        shutil.rmtree(build.dir, ignore_errors=True)
    return build


def remove_except(folder, keep):
    for path in folder.iterdir():
        if path == keep:
            continue
        if path.is_dir() and not path.is_symlink():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink(missing_ok=True)


def run_one(run, out_dir, seed, timeout):
    log = out_dir / "logs" / f"{run.name}.log"
    if not run.build.ok:
        log.write_text(f"not run: {run.build.name} did not build\n")
        run.error = f"{run.build.name} did not build: {run.build.error}"
        return run
    run_dir = out_dir / "runs" / run.name
    run_dir.mkdir(parents=True, exist_ok=True)
    dat = run_dir / "coverage.dat"
    dat.unlink(missing_ok=True)
    cmd = [run.build.dir / f"V{run.build.top}", f"+verilator+seed+{seed}",
           f"+verilator+coverage+file+{dat}"]
    if run.build.random_start and not run.zero_start:
        cmd += ["+verilator+rand+reset+2", "+COVERAGE_FROM_RESET"]
    took = 0.0

    if run.case is not None:
        bundle = run_dir / "bundle"
        gen_log = out_dir / "logs" / f"{run.name}.gen.log"
        # A four-beam or tiered draw the model refuses is drawn again, as make test does
        if run.case.startswith("random:") and (run.beams > 1 or run.tiers > 1):
            attempts = [run_dir / f"random_{attempt}.json" for attempt in range(6)]
        elif run.case.startswith("random:"):
            attempts = [["--random", run.case.split(":", 1)[1]]]
        else:
            attempts = [["--case", ROOT / run.case]]
        for attempt, source in enumerate(attempts):
            if isinstance(source, Path):
                draw_case = random_case
                if run.tiers > 1:
                    from random_tiers import random_tier_case as draw_case
                draw = draw_case(int(run.case.split(":", 1)[1]), run.variant, attempt)
                source.write_text(json.dumps(draw, indent=1) + "\n")
                source = ["--case", source]
            gen = [sys.executable, "-m", "igz_model", "gen"] + source + ["--seed", str(seed),
                                                                        "--out", bundle]
            if run.variant != "stream":
                gen += ["--variant", run.variant]
            code, more = call(gen, gen_log, timeout)
            took += more
            if code == 0:
                break
        if code != 0:
            log.write_text(gen_log.read_text(errors="replace") + "\ncase generation failed\n")
            run.error = "case generation failed: " + first_error(gen_log)
            run.seconds = took
            return run
        cmd.append(f"+CASE={bundle}")
    cmd += run.plusargs + [f"+SEED={seed}"]

    # Bench settings of the bundle come after those of the list, which win
    if run.case is not None and (bundle / "plusargs.txt").exists():
        cmd += [line.strip() for line in (bundle / "plusargs.txt").read_text().splitlines()
                if line.strip()]

    code, more = call(cmd, log, timeout, cwd=run_dir)
    run.seconds = took + more
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if code == 0 and "PASS" in lines and "FAIL" not in lines and dat.exists():
        run.state = "PASS"
    elif code == 0 and "PASS" in lines and not dat.exists():
        run.error = "passed but wrote no coverage data"
    else:
        run.error = first_error(log)
    if dat.exists():
        run.dat = dat

    # A passing case needs its bundle no more, and a failing one keeps it
    if run.state == "PASS" and run.case is not None:
        shutil.rmtree(bundle, ignore_errors=True)
    return run


# ==========================================================================
# JOB POOL
# ==========================================================================
# One pool takes every build and run. A run is queued when its build is done,
# the longest expected job goes first, and builds, which compile on two
# threads each, take at most half the workers.
class Pool:
    def __init__(self, workers, build_slots):
        self.workers = workers
        self.build_slots = build_slots
        self.builds_running = 0
        self.queue = []
        self.pending = 0
        self.order = 0
        self.lock = threading.Condition()

    def add(self, priority, is_build, job):
        with self.lock:
            self.order += 1
            self.queue.append((-priority, self.order, is_build, job))
            self.pending += 1
            self.lock.notify_all()

    def take(self):
        with self.lock:
            while self.pending:
                for entry in sorted(self.queue):
                    if not entry[2] or self.builds_running < self.build_slots:
                        self.queue.remove(entry)
                        self.builds_running += int(entry[2])
                        return entry
                self.lock.wait()
            return None

    def done(self, entry):
        with self.lock:
            self.builds_running -= int(entry[2])
            self.pending -= 1
            self.lock.notify_all()

    def work(self):
        while True:
            entry = self.take()
            if entry is None:
                return
            try:
                entry[3]()
            finally:
                self.done(entry)

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def read_times(path):
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2:
                try:
                    times[words[0]] = float(words[1])
                except ValueError:
                    pass
    return times


# ==========================================================================
# COVERAGE DATA
# ==========================================================================
def parse_dat(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            if line.strip() and not line.startswith("#"):
                raise ValueError(f"{path}: unreadable line '{line[:80]}'")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                      if "\x02" in item)
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            continue
        source = Path(fields.get("f", ""))
        if not source.is_absolute():
            source = ROOT / source
        try:
            source = source.resolve().relative_to(ROOT)
        except ValueError:
            continue
        spans = []
        for part in fields.get("S", "").split(","):
            if "-" in part:
                low, high = part.split("-", 1)
                spans.extend(range(int(low), int(high) + 1))
            elif part.isdigit():
                spans.append(int(part))
        key = (str(source), int(fields.get("l", 0)), int(fields.get("n", 0)), kind,
               fields.get("o", ""))
        count, lines = points.get(key, (0, set()))
        points[key] = (count + int(match.group(2)), lines | set(spans))
    return points


# ==========================================================================
# EXCLUSIONS
# ==========================================================================
def read_exclusions(path):
    entries = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ", 2)]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{path}:{number}: want 'files | selector | reason'")
        entries.append((number, fields[0], fields[1], fields[2]))
    return entries


def select_lines(text, selector):
    lines = text.splitlines()
    chosen = set()
    if selector == "`ifndef SYNTHESIS":
        depth = 0
        inside = 0
        for number, line in enumerate(lines, 1):
            word = line.strip().split(None, 1)[0] if line.strip() else ""
            if word in ("`ifdef", "`ifndef"):
                depth += 1
                if not inside and line.strip().startswith("`ifndef SYNTHESIS"):
                    inside = depth
            if inside:
                chosen.add(number)
            if word == "`endif":
                if inside == depth:
                    inside = 0
                depth -= 1
        return chosen
    match = re.fullmatch(r"from /(.+)/ to /(.+)/", selector)
    if match:
        start, end = re.compile(match.group(1)), re.compile(match.group(2))
        opened = 0
        for number, line in enumerate(lines, 1):
            if opened:
                chosen.add(number)
                if end.search(line):
                    opened = 0
            elif start.search(line):
                chosen.add(number)
                opened = number
        return chosen
    match = re.fullmatch(r"line /(.+)/", selector)
    if match:
        pattern = re.compile(match.group(1))
        return {number for number, line in enumerate(lines, 1) if pattern.search(line)}
    raise ValueError(f"unknown selector '{selector}'")


def excluded_lines(entries, files):
    excluded = {name: set() for name in files}
    stale = []
    for number, pattern, selector, _ in entries:
        hits = 0
        for name in files:
            if fnmatch.fnmatch(name, pattern):
                chosen = select_lines((ROOT / name).read_text(errors="replace"), selector)
                excluded[name] |= chosen
                hits += len(chosen)
        if hits == 0:
            stale.append(f"exclusion on line {number} ({pattern} | {selector}) matches nothing")
    return excluded, stale


# ==========================================================================
# FIGURES
# ==========================================================================
# A source line counts once and is covered when any point that spans it was
# hit. Every point other than a plain block is one outcome of a decision: an
# if or else arm, a case item, or one side of a ?: operator.
def figures(points, files, excluded):
    per_file = {name: {"lines": {}, "branches": {}, "dropped": 0} for name in files}
    for key in points:
        source, line, _, kind, comment = key
        if source not in per_file:
            continue
        count, spans = points[key]
        entry = per_file[source]
        if line in excluded[source]:
            entry["dropped"] += 1
            continue
        for number in spans - excluded[source]:
            entry["lines"][number] = entry["lines"].get(number, 0) + count
        if not (kind == "line" and comment == "block"):
            entry["branches"][key] = count
    return per_file


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(per_file, out_dir):
    rows = []
    uncovered = []
    line_hit = line_all = branch_hit = branch_all = 0
    for name in sorted(per_file):
        entry = per_file[name]
        lines, branches = entry["lines"], entry["branches"]
        if not lines and not branches:
            rows.append(f"{name:28s} {'no coverage points':>20s}")
            continue
        lhit = sum(1 for count in lines.values() if count)
        bhit = sum(1 for count in branches.values() if count)
        line_hit += lhit
        line_all += len(lines)
        branch_hit += bhit
        branch_all += len(branches)
        rows.append(f"{name:28s} {lhit:6d}/{len(lines):<6d} {percent(lhit, len(lines)):6.1f}%"
                    f"  {bhit:6d}/{len(branches):<6d} {percent(bhit, len(branches)):6.1f}%"
                    f"  {entry['dropped']:5d}")
        for number in sorted(number for number, count in lines.items() if not count):
            uncovered.append(f"{name}:{number}: line")
        for key in sorted(key for key, count in branches.items() if not count):
            uncovered.append(f"{name}:{key[1]}:{key[2]}: branch {key[4]}")
    head = f"{'file':28s} {'lines':>14s} {'':7s}  {'branches':>14s} {'':7s}  {'excl.':>5s}"
    total = (f"{'total':28s} {line_hit:6d}/{line_all:<6d} {percent(line_hit, line_all):6.1f}%"
             f"  {branch_hit:6d}/{branch_all:<6d} {percent(branch_hit, branch_all):6.1f}%")
    (out_dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    return [head] + rows + [total], percent(line_hit, line_all), percent(branch_hit, branch_all)


# ==========================================================================
# MAIN
# ==========================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / LISTS[1]))
    parser.add_argument("--list4", default=str(ROOT / LISTS[4]))
    parser.add_argument("--list-tiers", default=str(ROOT / TIERS_LIST))
    parser.add_argument("--beams", default="1",
                        help="beam counts whose lists are run at one tier, separated by commas")
    parser.add_argument("--tiers", default="1",
                        help="tier counts whose lists are run, separated by commas; "
                             "4 runs the tiered list at one beam")
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.txt"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--variant", default="stream,pkt",
                        help="variants whose tests are counted, separated by commas")
    parser.add_argument("--test", default="", help="rows to run, separated by commas")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default=str(ROOT / "build/coverage"))
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--target", type=float, default=TARGET)
    parser.add_argument("--random-start", action="store_true",
                        help="start top-level cases from random register contents")
    args = parser.parse_args()

    out_dir = Path(args.out).resolve()
    (out_dir / "logs").mkdir(parents=True, exist_ok=True)
    os.environ["PYTHONPATH"] = str(ROOT / "dv/model") + os.pathsep + os.environ.get("PYTHONPATH", "")
    problems = []

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"missing tool: {tool}")
            print("0 passed, 1 failed")
            return 1

    variants = args.variant.split(",")
    try:
        beam_counts = [int(word) for word in args.beams.split(",")]
    except ValueError:
        beam_counts = []
    if not beam_counts or any(beams not in LISTS for beams in beam_counts):
        print(f"unknown beam count in '{args.beams}', want {' or '.join(map(str, LISTS))}")
        print("0 passed, 1 failed")
        return 1
    try:
        tier_counts = [int(word) for word in args.tiers.split(",")]
    except ValueError:
        tier_counts = []
    if not tier_counts or any(tiers not in (1, 4) for tiers in tier_counts):
        print(f"unknown tier count in '{args.tiers}', want 1 or 4")
        print("0 passed, 1 failed")
        return 1
    build_counts = [(beams, 1) for beams in beam_counts if 1 in tier_counts]
    build_counts += [(1, tiers) for tiers in tier_counts if tiers > 1]
    builds, runs, others, unknown = collect(args, variants, build_counts)
    problems += unknown
    known = {row[0]: " ".join(row[1:]) for row in read_table(Path(args.known))} \
        if Path(args.known).exists() else {}

    if args.test:
        chosen = set(args.test.split(","))
        runs = [run for run in runs if run.name in chosen]
        missing = chosen - {run.name for run in runs}
        problems += [f"no bench row named {name}" for name in sorted(missing)]
        builds = {run.build.name: run.build for run in runs}

    # POOL
    times = read_times(out_dir / "times.txt")

    def guess(run):
        return times.get(run.name, GUESS[run.kind])

    for build in [build for build in builds.values() if build.random_start]:
        shortest = min((run for run in runs if run.build is build), key=guess)
        extra = Run(shortest.name + "_zero_start", build, shortest.plusargs, shortest.case)
        for field in ("kind", "variant", "beams", "tiers", "part", "row"):
            setattr(extra, field, getattr(shortest, field))
        extra.zero_start = True
        runs.append(extra)
    users = {}
    for run in runs:
        users.setdefault(run.build.name, []).append(run)
    left = {name: len(build_runs) for name, build_runs in users.items()}
    pool = Pool(max(1, args.jobs), max(1, args.jobs // 2))
    print_lock = threading.Lock()

    def finish_run(run):
        run_one(run, out_dir, args.seed, args.timeout)
        if run.state != "PASS" and run.row in known:
            run.state = "KNOWN"
        with print_lock:
            print(f"{run.state:12s} {run.name:24s} {run.seconds:7.1f} s   "
                  f"{out_dir / 'logs' / (run.name + '.log')}", flush=True)
            left[run.build.name] -= 1
            last = left[run.build.name] == 0

        # A binary is kept only while it has rows to run or to repeat by hand
        if last and run.build.dir and all(other.state == "PASS"
                                          for other in users[run.build.name]):
            shutil.rmtree(run.build.dir, ignore_errors=True)

    def finish_build(build):
        build_one(build, out_dir, min(2, max(1, args.jobs)), args.build_timeout)
        state = "built" if build.ok else "BUILD FAILED"
        with print_lock:
            print(f"{state:12s} {build.name:24s} {out_dir / 'logs' / (build.name + '.build.log')}",
                  flush=True)
        for run in users.get(build.name, []):
            pool.add(guess(run), False, lambda run=run: finish_run(run))

    # A build goes ahead of every run, the one with the most work behind it first
    for build in builds.values():
        work = sum(guess(run) for run in users.get(build.name, []))
        pool.add(BUILD_PRIORITY + work, True, lambda build=build: finish_build(build))
    pool.run()
    times.update({run.name: run.seconds for run in runs if run.state == "PASS"})
    (out_dir / "times.txt").write_text("".join(f"{name} {seconds:.1f}\n"
                                               for name, seconds in sorted(times.items())))

    # MERGE
    # Each binary writes every coverage point of its RTL, counted or not, so
    # the merged data also lists the lines and branches that no row reaches.
    points = {}
    merged = out_dir / "merged.dat"
    merged.unlink(missing_ok=True)
    dats = [str(run.dat) for run in runs if run.dat]
    if dats:
        code, _ = call(["verilator_coverage", "--write", merged] + dats,
                       out_dir / "logs" / "merge.log", args.timeout)
        if code != 0 or not merged.exists():
            problems.append("verilator_coverage could not merge the coverage data")
        else:
            shutil.rmtree(out_dir / "annotated", ignore_errors=True)
            call(["verilator_coverage", "--annotate", out_dir / "annotated", "--annotate-min", "1",
                  merged], out_dir / "logs" / "annotate.log", args.timeout)
    else:
        problems.append("no bench wrote coverage data")
    if merged.exists():
        try:
            points = parse_dat(merged)
        except ValueError as error:
            problems.append(str(error))

    # FIGURES
    files = sorted(str(path.relative_to(ROOT)) for path in ROOT.glob(RTL_GLOB))
    try:
        excluded, stale = excluded_lines(read_exclusions(args.exclusions), files)
    except (OSError, ValueError) as error:
        print(f"exclusions unreadable: {error}")
        print("0 passed, 1 failed")
        return 1
    problems += stale
    per_file = figures(points, files, excluded)
    table, line_pct, branch_pct = report(per_file, out_dir)

    # Each variant and build on its own, over the files of its build
    part_rows = []
    parts = [(variant, beams, tiers) for beams, tiers in build_counts for variant in variants]
    for part in parts:
        part_dats = [str(run.dat) for run in runs if run.part == part and run.dat]
        label = part_name(*part)
        if not any(run.part == part for run in runs):
            continue
        if not part_dats:
            problems.append(f"part {label}: no coverage data")
            continue
        tag = part[0] + build_tag(part[1], part[2])
        part_dat = out_dir / f"merged_{tag}.dat"
        part_dat.unlink(missing_ok=True)
        code, _ = call(["verilator_coverage", "--write", part_dat] + part_dats,
                       out_dir / "logs" / f"merge_{tag}.log", args.timeout)
        try:
            part_points = parse_dat(part_dat) if code == 0 and part_dat.exists() else None
        except ValueError as error:
            problems.append(str(error))
            part_points = None
        if part_points is None:
            problems.append(f"part {label}: verilator_coverage could not merge its data")
            continue
        part_files = sorted({source for (source, *_rest) in part_points} & set(files))
        part_figures = figures(part_points, part_files,
                               {name: excluded[name] for name in part_files})
        lhit = lall = bhit = ball = 0
        for entry in part_figures.values():
            lhit += sum(1 for count in entry["lines"].values() if count)
            lall += len(entry["lines"])
            bhit += sum(1 for count in entry["branches"].values() if count)
            ball += len(entry["branches"])
        part_rows.append(f"{'top-level ' + label:28s} {lhit:6d}/{lall:<6d} "
                         f"{percent(lhit, lall):6.1f}%  {bhit:6d}/{ball:<6d} "
                         f"{percent(bhit, ball):6.1f}%")
    if part_rows:
        table += ["", "top-level and system runs of each build alone, unit benches left out:"]
        table += part_rows
    print()
    print("\n".join(table))
    (out_dir / "report.txt").write_text("\n".join(table) + "\n")

    # VERDICT
    failed = [run for run in runs if run.state == "FAIL"]
    for run in failed:
        print(f"failed under Verilator: {run.name}: {run.error}")
    for run in runs:
        if run.state == "KNOWN":
            print(f"known issue, not counted: {run.name}: {known[run.row]} ({run.error})")
    for name in others:
        print(f"not a bench, not run here: {name}")
    variant_files = set()
    for variant in variants:
        variant_list = ROOT / f"rtl/igz_frb_{variant}.f"
        if variant_list.exists():
            variant_files |= {line.strip() for line in variant_list.read_text().splitlines()}
    unbuilt = []
    for name, entry in sorted(per_file.items()):
        if entry["lines"] or entry["branches"]:
            continue
        if name not in variant_files:
            print(f"not counted, outside the {' and '.join(variants)} builds: {name}")
        elif args.test:
            print(f"not counted, outside the rows run: {name}")
        elif all(build.ok for build in builds.values()):
            print(f"not counted, no procedural code: {name}")
        else:
            unbuilt.append(Path(name).name)
    if unbuilt:
        problems.append(f"not counted, no build elaborated them: {' '.join(unbuilt)}")
    for problem in problems:
        print(problem)
    below = line_pct < args.target or branch_pct < args.target
    print(f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {args.target:.0f}%: "
          f"{'missed' if below else 'met'}")
    print(f"uncovered lines and branches: {out_dir / 'uncovered.txt'}")

    checks_failed = len(failed) + int(below) + int(bool(problems))
    checks_passed = sum(1 for run in runs if run.state == "PASS") + int(not below) \
        + int(not problems)
    print(f"coverage: {checks_passed} passed, {checks_failed} failed")
    return 1 if checks_failed else 0


if __name__ == "__main__":
    sys.exit(main())
