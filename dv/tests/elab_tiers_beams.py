import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TOPS = ("igz_frb_stream", "igz_frb_pkt")
TEST_BUILD = ["NCHAN=32", "NDM_MAX=64"]


# The elaboration command is kept with the other tool commands
def elab_command():
    show = subprocess.run(["make", "-s", "--no-print-directory", "-f", "tools/tools.mk",
                           "--eval", "show: ; @echo $(ELAB_RUN)", "show"],
                          cwd=ROOT, capture_output=True, text=True, check=True)
    return shlex.split(show.stdout)


def elaborate(command, top, params):
    words = [word for param in TEST_BUILD + params for word in ("-G", param)]
    run = subprocess.run(command + ["--top", top] + words + ["-f", f"rtl/{top}.f"],
                         cwd=ROOT, capture_output=True, text=True, timeout=300)
    return run.returncode, run.stdout + run.stderr


def main():
    command = elab_command()
    failures = 0
    for top in TOPS:
        # Each parameter alone must elaborate, so the stop below is the combination's
        for params in (["TIERS=4", "BEAMS=1"], ["TIERS=1", "BEAMS=4"]):
            code, text = elaborate(command, top, params)
            ok = code == 0
            failures += not ok
            print(f"{'PASS' if ok else 'FAIL'} {top} {' '.join(params)}: exit {code}, expected 0")
            if not ok:
                print(text)

        code, text = elaborate(command, top, ["TIERS=4", "BEAMS=4"])
        stops = [line for line in text.splitlines() if "TIERS" in line and "BEAMS" in line]
        ok = code != 0 and bool(stops)
        failures += not ok
        print(f"{'PASS' if ok else 'FAIL'} {top} TIERS=4 BEAMS=4: exit {code}, expected a stop naming both")
        for line in stops or text.splitlines():
            print("  " + line)
    print(f"{failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
