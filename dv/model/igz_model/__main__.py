import argparse
import sys
from pathlib import Path

from .gen import generate, load_case


def main(argv=None):
    parser = argparse.ArgumentParser(prog="igz_model")
    sub = parser.add_subparsers(dest="command", required=True)

    gen = sub.add_parser("gen", help="write a stimulus and expected-results bundle from a case")
    gen.add_argument("--case", required=True, nargs="+", help="case JSON files")
    gen.add_argument("--out", required=True, help="bundle folder, or parent folder with several cases")

    snr = sub.add_parser("snr-target", help="model S/N against the float matched filter")
    snr.add_argument("--pulses", type=int, default=200)
    snr.add_argument("--seed", type=int, default=7)

    rfi = sub.add_parser("rfi-target", help="detection and false candidates under RFI")
    rfi.add_argument("--pulses", type=int, default=100)
    rfi.add_argument("--spectra", type=int, default=50000)
    rfi.add_argument("--seed", type=int, default=11)

    args = parser.parse_args(argv)
    if args.command == "gen":
        status = 0
        for path in args.case:
            case = load_case(path)
            out = Path(args.out)
            if len(args.case) > 1:
                out = out / case["name"]
            builder, meta = generate(case, out)
            print(
                f"{case['name']}: {meta['spectra']} spectra, {meta['records']} records, "
                f"{meta['triggers']} triggers, drain {meta['drain']} -> {out}"
            )
            for warning in builder.warnings:
                print(f"{case['name']}: warning: {warning}")
                status = 1
        return status
    if args.command == "snr-target":
        from .targets import snr_target

        return snr_target(args.pulses, args.seed)
    if args.command == "rfi-target":
        from .targets import rfi_target

        return rfi_target(args.pulses, args.spectra, args.seed)
    return 2


if __name__ == "__main__":
    sys.exit(main())
