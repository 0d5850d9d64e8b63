#!/usr/bin/env python3
"""Runs the test list under the simulator and prints one line per test and a total."""

import argparse
import collections
import concurrent.futures
import json
import os
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(Path(__file__).resolve().parent / "tests"))

from random_four_beam import random_case  # noqa: E402
from random_tiers import random_tier_case  # noqa: E402

# Bytes kept from each end of a test's output, 0 for all of it
LOG_LIMIT = 16 << 20

# Run by name only: the constrained-random case drawn from the run's own seed
RANDOM_TEST = "top_random"

VARIANTS = ("stream", "pkt")

# Test lists of the single-beam build, of the four-beam test build and of
# the tiered test build
LISTS = {1: "dv/tests/tests.txt", 4: "dv/tests/tests4.txt"}
TIER_LIST = "dv/tests/tests_tiers.txt"

KINDS = ("unit", "top", "system", "pytest", "script")

# Seconds a row is expected to take where no earlier run has timed it. They
# only order the rows, longest first.
GUESS = {"script": 600.0, "pytest": 120.0, "system": 60.0, "top": 20.0, "unit": 10.0}


def random_name(variant, beams=1, tiers=1):
    prefix = "fb_" if beams > 1 else "tier_" if tiers > 1 else "top_"
    return prefix + ("random" if variant == "stream" else "pkt_random")


def build_defines(variant, args):
    defines = [f"+define+IGZ_VARIANT_{variant.upper()}"]
    if args.beams > 1:
        defines.append(f"+define+IGZ_BEAMS{args.beams}")
    if args.tiers > 1:
        defines.append(f"+define+IGZ_TIERS{args.tiers}")
    return defines


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split(None, 2))
    return rows


# Test list rows: name, kind, the variant whose top it simulates ("-" for
# none, such rows run whatever the variant) and target.
def read_tests(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        row = line.split(None, 3)
        if len(row) < 3 or (row[2] != "-" and row[2] not in VARIANTS):
            raise ValueError(f"{path}:{number}: want 'name kind variant target'")
        rows.append(row + [""] * (4 - len(row)))
    return rows


def run(cmd, log, timeout, seed, note=""):
    start = time.monotonic()
    with open(log, "wb") as out:
        out.write((f"seed {seed}\n" + note).encode())
        out.write(("$ " + " ".join(shlex.quote(word) for word in cmd) + "\n").encode())
        out.flush()
        timed_out = False
        if not LOG_LIMIT:
            try:
                proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                      timeout=timeout)
                code = proc.returncode
            except subprocess.TimeoutExpired:
                timed_out = True
        else:
            proc = subprocess.Popen(cmd, cwd=ROOT, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT)
            copier = threading.Thread(target=copy_ends, args=(proc.stdout, out, LOG_LIMIT))
            copier.start()
            try:
                code = proc.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                proc.kill()
                proc.wait()
                timed_out = True
            copier.join()
            proc.stdout.close()
        if timed_out:
            code = -1
            out.write(f"\nwall-clock limit of {timeout} s reached\n".encode())
    return code, time.monotonic() - start


# A failing bench can print an assertion message every cycle, gigabytes in a
# minute. Only the first and the last `limit` bytes of its output are kept,
# and the PASS and FAIL lines of the part left out are written in its place,
# so that the log gives the same verdict as the whole output.
def copy_ends(stream, out, limit):
    head = 0
    tail = collections.deque()
    tail_size = 0
    left_out = 0
    verdicts = []
    for block, continued in line_blocks(stream):
        if not tail and head + len(block) <= limit:
            out.write(block)
            head += len(block)
            continue
        tail.append((block, continued))
        tail_size += len(block)
        while tail_size - len(tail[0][0]) >= limit:
            old, old_continued = tail.popleft()
            tail_size -= len(old)
            left_out += len(old)
            if b"PASS" in old or b"FAIL" in old:
                lines = old.decode(errors="replace").splitlines()
                for line in lines[1:] if old_continued else lines:
                    if line.strip() in ("PASS", "FAIL") and line.strip() not in verdicts:
                        verdicts.append(line.strip())
    if left_out:
        out.write(f"\n[{left_out} bytes of output left out here; "
                  f"their verdict lines follow]\n".encode())
        out.write("".join(word + "\n" for word in verdicts).encode())

        # The end of a cut line is left out too, so that it cannot read as a line of its own
        while tail and tail[0][1]:
            block = tail.popleft()[0]
            rest = block[block.find(b"\n") + 1:] if b"\n" in block else b""
            if rest:
                tail.appendleft((rest, False))
    out.writelines(block for block, _ in tail)


# Output in blocks of whole lines. A line longer than LONG_LINE is cut, and the
# block after a cut is marked as continuing a line.
LONG_LINE = 64 << 20


def line_blocks(stream):
    carry = b""
    continued = False
    while True:
        chunk = stream.read1(1 << 20)
        if not chunk:
            if carry:
                yield carry, continued
            return
        carry += chunk
        end = carry.rfind(b"\n") + 1
        if end:
            yield carry[:end], continued
            carry = carry[end:]
            continued = False
        elif len(carry) > LONG_LINE:
            yield carry, continued
            carry = b""
            continued = True


def passed(code, log):
    text = Path(log).read_text(errors="replace")
    lines = [line.strip() for line in text.splitlines()]
    return code == 0 and "PASS" in lines and "FAIL" not in lines


# A bundle may carry bench settings of its own, one plusarg a line. Those of
# the test list come first on the command line and so take precedence.
def bench_plusargs(bundle):
    path = Path(bundle) / "plusargs.txt"
    if not path.exists():
        return []
    return [line.strip() for line in path.read_text().splitlines() if line.strip()]


def bench_command(variant, args, plusargs):
    cmd = shlex.split(args.sim) + build_defines(variant, args) + [
        "-f", f"rtl/igz_frb_{variant}.f", "-f", "dv/tb/files.f", "--top", "tb_top"
    ] + plusargs + [f"+SEED={args.seed}"]
    if args.random_start:
        cmd += shlex.split(args.random_start) + [f"igz_frb_{variant}"]
    return cmd


# A four-beam or tiered random case is drawn here and generated like a listed
# case. The model refuses a four-beam draw that would put a checked beam near
# an input slot drop, and the next attempt of the same seed is taken then.
def run_random_case(name, variant, seed, plusargs, args, out_dir, attempts=6):
    draw = random_tier_case if args.tiers > 1 else random_case
    log = out_dir / f"{name}.log"
    bundle = out_dir / "cases" / name
    case_file = out_dir / "cases" / f"{name}.json"
    case_file.parent.mkdir(parents=True, exist_ok=True)
    gen_log = out_dir / f"{name}.gen.log"
    took = 0.0
    notes = ""
    for attempt in range(attempts):
        case_file.write_text(json.dumps(draw(seed, variant, attempt), indent=1) + "\n")
        gen = [sys.executable, "-m", "igz_model", "gen", "--case", str(case_file),
               "--seed", str(args.seed), "--out", str(bundle), "--variant", variant]
        code, more = run(gen, gen_log, args.timeout, args.seed)
        took += more
        text = Path(gen_log).read_text(errors="replace")
        notes += f"draw {seed} attempt {attempt}: exit {code}\n" + text.split("\n", 2)[-1]
        if code == 0:
            break
    else:
        Path(log).write_text(notes + f"\nno accepted draw in {attempts} attempts\n")
        return name, False, took
    cmd = bench_command(variant, args, plusargs + [f"+CASE={bundle}"] + bench_plusargs(bundle))
    code, more = run(cmd, log, args.timeout, args.seed, notes)
    return name, passed(code, log), took + more


def run_test(name, kind, variant, target, args, out_dir):
    log = out_dir / f"{name}.log"
    sim = shlex.split(args.sim)
    top_list = f"rtl/igz_frb_{variant}.f"
    if kind in ("top", "system") and not (ROOT / top_list).exists():
        Path(log).write_text(f"{top_list} is missing, so the {variant} top cannot be built\n")
        return name, False, 0.0
    variant_define = build_defines(variant, args)
    if kind == "unit":
        words = target.split()
        bench = words[0]
        top = "tb_" + Path(bench).name
        cmd = sim + ["-f", f"{bench}/files.f", "--top", top, f"+SEED={args.seed}"] + words[1:]
        code, took = run(cmd, log, args.timeout, args.seed)
    elif kind == "top":
        words = target.split()
        plusargs = [word for word in words if word.startswith("+")]
        cases = [word for word in words if not word.startswith("+")]
        took = 0.0
        note = ""
        if cases:
            bundle = out_dir / "cases" / name
            if cases[0].startswith("random:") and (args.beams > 1 or args.tiers > 1):
                return run_random_case(name, variant, int(cases[0].split(":", 1)[1]), plusargs,
                                       args, out_dir)
            if cases[0].startswith("random:"):
                source = ["--random", cases[0].split(":", 1)[1]]
            else:
                source = ["--case", cases[0]]
            gen = ([sys.executable, "-m", "igz_model", "gen"] + source
                   + ["--seed", str(args.seed), "--out", str(bundle)])
            if variant != "stream":
                gen += ["--variant", variant]
            gen_log = out_dir / f"{name}.gen.log"
            code, took = run(gen, gen_log, args.timeout, args.seed)
            note = Path(gen_log).read_text(errors="replace").split("\n", 2)[-1]
            if code != 0:
                Path(log).write_text(Path(gen_log).read_text(errors="replace")
                                     + "\ncase generation failed\n")
                return name, False, took
            plusargs.append(f"+CASE={bundle}")
            plusargs += bench_plusargs(bundle)
        cmd = sim + variant_define + ["-f", top_list, "-f", "dv/tb/files.f",
                                      "--top", "tb_top"] + plusargs + [f"+SEED={args.seed}"]
        if args.random_start:
            cmd += shlex.split(args.random_start) + [f"igz_frb_{variant}"]
        code, more = run(cmd, log, args.timeout, args.seed, note)
        took += more
    elif kind == "system":
        words = target.split()
        folder, top = words[0].split(":")
        cmd = sim + variant_define + ["-f", top_list, "-f", f"{folder}/files.f", "--top", top
                                      ] + words[1:] + [f"+SEED={args.seed}"]
        code, took = run(cmd, log, args.timeout, args.seed)
    elif kind == "pytest":
        cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", target]
        code, took = run(cmd, log, args.timeout, args.seed)
        text = Path(log).read_text(errors="replace")
        return name, code == 0 and " passed" in text, took
    elif kind == "script":
        cmd = [sys.executable] + shlex.split(target)
        code, took = run(cmd, log, args.timeout, args.seed)
        return name, code == 0, took
    else:
        Path(log).write_text(f"unknown kind {kind}\n")
        return name, False, 0.0
    return name, passed(code, log), took


def main():
    global ROOT, LOG_LIMIT
    home = ROOT
    parser = argparse.ArgumentParser()
    parser.add_argument("--beams", type=int, default=1, choices=sorted(LISTS),
                        help="beams of the build; 4 runs the four-beam list on the test build")
    parser.add_argument("--tiers", type=int, default=1, choices=(1, 4),
                        help="tiers of the build; 4 runs the tiered list on the testt build")
    parser.add_argument("--list", default="", help="test list, by default that of --beams and --tiers")
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.txt"))
    parser.add_argument("--sim", required=True, help="simulator command and common options")
    parser.add_argument("--random-start", default="", help="options for a random start state")
    parser.add_argument("--variant", default="stream",
                        help="variant, or several separated by commas")
    parser.add_argument("--test", default="", help="tests to run, separated by commas")
    parser.add_argument("--kinds", default=",".join(KINDS),
                        help="kinds of row to run, separated by commas")
    parser.add_argument("--seed", type=int, default=1,
                        help="seed of the bench's random timing and of the case noise")
    parser.add_argument("--out", default=str(ROOT / "build/tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--root", default=str(ROOT), help="tree whose rtl/ is simulated")
    parser.add_argument("--log-limit", type=int, default=LOG_LIMIT,
                        help="bytes kept from each end of a test's output, 0 for all of it")
    args = parser.parse_args()
    ROOT = Path(args.root).resolve()
    LOG_LIMIT = max(0, args.log_limit)

    if args.beams > 1 and args.tiers > 1:
        print("a build has either four beams or four tiers, not both")
        print("0 passed, 1 failed")
        return 1

    variants = args.variant.split(",")
    unknown = [name for name in variants if name not in VARIANTS]
    if unknown or not variants:
        print(f"unknown variant {' '.join(unknown)}, want {' or '.join(VARIANTS)}")
        print("0 passed, 1 failed")
        return 1

    try:
        default_list = home / (TIER_LIST if args.tiers > 1 else LISTS[args.beams])
        listed = read_tests(Path(args.list) if args.list else default_list)
    except ValueError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1
    kinds = args.kinds.split(",")
    unknown = [kind for kind in kinds if kind not in KINDS]
    if unknown:
        print(f"unknown kind {' '.join(unknown)}, want {' or '.join(KINDS)}")
        print("0 passed, 1 failed")
        return 1
    tests = [row for row in listed if row[2] in variants + ["-"] and row[1] in kinds]

    # Named tests run in the variant of their rows
    if args.test:
        names = args.test.split(",")
        tests = [row for row in listed if row[0] in names]
        if not tests and names == [RANDOM_TEST]:
            tests = [[random_name(variant, args.beams, args.tiers), "top", variant, f"random:{args.seed}"]
                     for variant in variants]
        missing = [name for name in names if name not in [row[0] for row in tests]]
        if missing and names != [RANDOM_TEST]:
            print(f"no test named {' '.join(missing)}")
            print("0 passed, 1 failed")
            return 1
    known = {row[0]: row[1] + (" " + row[2] if len(row) > 2 else "")
             for row in read_table(Path(args.known))} if Path(args.known).exists() else {}

    build_note = f", {args.beams} beams" if args.beams > 1 else f", {args.tiers} tiers" if args.tiers > 1 else ""
    print(f"seed {args.seed}" + build_note, flush=True)
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    env_path = str(Path(__file__).resolve().parent / "model")
    os.environ["PYTHONPATH"] = env_path + os.pathsep + os.environ.get("PYTHONPATH", "")

    # Longest first, by the times of the last run where there are any
    build_tag = str(args.beams) if args.beams > 1 else "t" if args.tiers > 1 else ""
    times_file = out_dir / f"times{build_tag}.txt"
    times = {}
    if times_file.exists():
        for line in times_file.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and words[1].replace(".", "", 1).isdigit():
                times[words[0]] = float(words[1])
    tests.sort(key=lambda row: -times.get(row[0], GUESS.get(row[1], 0.0)))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, row[0], row[1], variants[0] if row[2] == "-" else row[2],
                               row[3], args, out_dir) for row in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, took = future.result()
            if ok:
                state = "PASS"
            elif name in known:
                state = "KNOWN"
            else:
                state = "FAIL"
            print(f"{state:5s} {name:32s} {took:7.1f} s   {out_dir / (name + '.log')}", flush=True)
            results.append((name, state))
            if ok:
                times[name] = took
    times_file.write_text("".join(f"{name} {took:.1f}\n" for name, took in sorted(times.items())))

    npass = sum(1 for _, state in results if state == "PASS")
    nknown = sum(1 for _, state in results if state == "KNOWN")
    nfail = sum(1 for _, state in results if state == "FAIL")
    for name, state in sorted(results):
        if state == "KNOWN":
            print(f"known issue, not counted: {name}: {known[name]}")
    print(f"{nknown} known issues ran and failed as listed")
    print(f"{npass} passed, {nfail} failed")
    return 1 if nfail else 0


if __name__ == "__main__":
    sys.exit(main())
