#!/usr/bin/env python3
"""Runs the test list under the simulator and prints one line per test and a total."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split(None, 2))
    return rows


def run(cmd, log, timeout):
    start = time.monotonic()
    with open(log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(word) for word in cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            code = -1
    return code, time.monotonic() - start


def passed(code, log):
    text = Path(log).read_text(errors="replace")
    lines = [line.strip() for line in text.splitlines()]
    return code == 0 and "PASS" in lines and "FAIL" not in lines


def run_test(name, kind, target, args, out_dir):
    log = out_dir / f"{name}.log"
    sim = shlex.split(args.sim)
    if kind == "unit":
        top = "tb_" + Path(target).name
        cmd = sim + ["-f", f"{target}/files.f", "--top", top]
        code, took = run(cmd, log, args.timeout)
    elif kind == "top":
        words = target.split()
        plusargs = [word for word in words if word.startswith("+")]
        cases = [word for word in words if not word.startswith("+")]
        took = 0.0
        if cases:
            bundle = out_dir / "cases" / name
            gen = [sys.executable, "-m", "igz_model", "gen", "--case", cases[0], "--out",
                   str(bundle)]
            gen_log = out_dir / f"{name}.gen.log"
            code, took = run(gen, gen_log, args.timeout)
            if code != 0:
                Path(log).write_text(Path(gen_log).read_text(errors="replace")
                                     + "\ncase generation failed\n")
                return name, False, took
            plusargs.append(f"+CASE={bundle}")
        cmd = sim + ["-f", f"rtl/igz_frb_{args.variant}.f", "-f", "dv/tb/files.f",
                     "--top", "tb_top"] + plusargs
        if args.random_start:
            cmd += shlex.split(args.random_start) + [f"igz_frb_{args.variant}"]
        code, more = run(cmd, log, args.timeout)
        took += more
    elif kind == "system":
        folder, top = target.split(":")
        cmd = sim + ["-f", f"rtl/igz_frb_{args.variant}.f", "-f", f"{folder}/files.f", "--top", top]
        code, took = run(cmd, log, args.timeout)
    elif kind == "pytest":
        cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", target]
        code, took = run(cmd, log, args.timeout)
        text = Path(log).read_text(errors="replace")
        return name, code == 0 and " passed" in text, took
    elif kind == "script":
        cmd = [sys.executable] + shlex.split(target)
        code, took = run(cmd, log, args.timeout)
        return name, code == 0, took
    else:
        Path(log).write_text(f"unknown kind {kind}\n")
        return name, False, 0.0
    return name, passed(code, log), took


def main():
    global ROOT
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "dv/tests/tests.txt"))
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.txt"))
    parser.add_argument("--sim", required=True, help="simulator command and common options")
    parser.add_argument("--random-start", default="", help="options for a random start state")
    parser.add_argument("--variant", default="stream")
    parser.add_argument("--test", default="")
    parser.add_argument("--out", default=str(ROOT / "build/tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--root", default=str(ROOT), help="tree whose rtl/ is simulated")
    args = parser.parse_args()
    ROOT = Path(args.root).resolve()

    if args.variant != "stream":
        print(f"variant {args.variant}: not built, so its tests cannot run")
        print("0 passed, 1 failed")
        return 1

    tests = read_table(Path(args.list))
    if args.test:
        tests = [row for row in tests if row[0] == args.test]
        if not tests:
            print(f"no test named {args.test}")
            print("0 passed, 1 failed")
            return 1
    known = {row[0]: row[1] + (" " + row[2] if len(row) > 2 else "")
             for row in read_table(Path(args.known))} if Path(args.known).exists() else {}

    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    env_path = str(Path(__file__).resolve().parent / "model")
    os.environ["PYTHONPATH"] = env_path + os.pathsep + os.environ.get("PYTHONPATH", "")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, row[0], row[1], row[2], args, out_dir) for row in tests]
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
