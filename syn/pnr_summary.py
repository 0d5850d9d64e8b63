#!/usr/bin/env python3
import json
import pathlib
import sys
import time


def load_metrics(log_dir, stage):
    path = log_dir / f"{stage}.json"
    return json.loads(path.read_text()) if path.exists() else {}


def main():
    flow_dir = pathlib.Path(sys.argv[1])
    start = int(pathlib.Path(sys.argv[2]).read_text())

    log_dir = next((flow_dir / "logs").glob("*/*/base"))
    report_dir = next((flow_dir / "reports").glob("*/*/base"))
    finish = load_metrics(log_dir, "6_report")
    route = load_metrics(log_dir, "5_2_route")
    cts = load_metrics(log_dir, "4_1_cts")
    global_route = load_metrics(log_dir, "5_1_grt")
    cts_hold_buffers = cts.get("cts__design__instance__count__hold_buffer", 0)
    both_passes = report_dir / "4_cts_hold_buffers.txt"
    if both_passes.exists():
        cts_hold_buffers = int(both_passes.read_text().split()[-1])
    hold_buffers = (cts_hold_buffers
                    + global_route.get("globalroute__design__instance__count__hold_buffer", 0))

    signoff = {}
    for line in (report_dir / "6_signoff.txt").read_text().splitlines():
        words = line.split()
        value = float(words[-1])
        signoff[" ".join(words[:-1])] = int(value) if value.is_integer() else value

    rows = [
        ("standard cells", finish.get("finish__design__instance__count__stdcell")),
        ("macros", finish.get("finish__design__instance__count__macros")),
        ("standard cell area (um2)", finish.get("finish__design__instance__area__stdcell")),
        ("macro area (um2)", finish.get("finish__design__instance__area__macros")),
        ("core utilization", finish.get("finish__design__instance__utilization")),
        ("hold buffers", hold_buffers),
        ("router DRC violations", route.get("detailedroute__route__drc_errors")),
    ]
    rows += [(name, value) for name, value in signoff.items()]
    rows.append(("run time (min)", round((time.time() - start) / 60.0, 1)))
    for name, value in rows:
        print(f"{name:26} {value}")

    # Slacks are timed with the SDC's clock uncertainty, which is the sign-off
    # margin, so any figure under zero fails.
    failures = []
    for corner in ("slow", "fast"):
        for check in ("setup_slack", "hold_slack"):
            if f"{check} {corner}" not in signoff:
                failures.append(f"no {check} {corner}")
    if route.get("detailedroute__route__drc_errors", 1) != 0:
        failures.append("router DRC violations")
    if signoff.get("unrouted_nets", 1) != 0:
        failures.append("unrouted nets")
    for name, value in signoff.items():
        if name.startswith(("setup_slack", "hold_slack")) and value < 0.0:
            failures.append(f"negative {name}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
