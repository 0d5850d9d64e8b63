#!/usr/bin/env python3
import pathlib
import re
import sys


def fail(message):
    print(f"FAIL {message}")
    return 1


def main():
    estimate_path, sdc_path, top = sys.argv[1:4]

    match = re.search(r"^set clock_period ([0-9.]+)", pathlib.Path(sdc_path).read_text(), re.M)
    if not match:
        return fail(f"no clock period in {sdc_path}")
    period = float(match.group(1))

    estimate = pathlib.Path(estimate_path)
    if not estimate.exists():
        return fail(f"no estimate report {estimate_path}")
    text = estimate.read_text()

    # gatesyn relaxes the whole clock when one path misses it by far (FLOW-042),
    # and its slacks then belong to the period it found, so that period must
    # still be the SDC's.
    match = re.search(rf"^Module {re.escape(top)}: period ([0-9.]+)", text, re.M)
    if not match:
        return fail(f"no period of {top} in {estimate_path}")
    timed = float(match.group(1))
    if abs(timed - period) > 0.0005:
        return fail(f"timed at {timed:.3f} ns, not the clock of {period:.3f} ns")

    paths = re.findall(r"^Path from (\S+) to (\S+): .*, slack (-?[0-9.]+)$", text, re.M)
    if not paths:
        return fail(f"no timed path in {estimate_path}")
    start, end, slack = min(paths, key=lambda path: float(path[2]))
    print(f"worst estimated setup slack {float(slack):.3f} ns at {period:.3f} ns, {start} -> {end}")
    if float(slack) < 0.0:
        return fail("negative estimated setup slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
