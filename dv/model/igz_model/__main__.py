import argparse
import sys
from pathlib import Path

from .gen import generate, load_case, mix_seed


def main(argv=None):
    parser = argparse.ArgumentParser(prog="igz_model")
    sub = parser.add_subparsers(dest="command", required=True)

    gen = sub.add_parser("gen", help="write a stimulus and expected-results bundle from a case")
    source = gen.add_mutually_exclusive_group(required=True)
    source.add_argument("--case", nargs="+", help="case JSON files")
    source.add_argument("--random", type=int, metavar="N", help="constrained-random case drawn from seed N")
    gen.add_argument("--out", required=True, help="bundle folder, or parent folder with several cases")
    gen.add_argument("--variant", choices=("stream", "pkt"), default="stream", help="input of the top")
    gen.add_argument("--seed", type=int, default=1, help="run seed, mixed into each case seed unless 1")

    cases = sub.add_parser("sk-cases", help="write the four-beam SK block-end cases built in sk_cases")
    cases.add_argument("--out", default="dv/tests/cases", help="case folder")

    snr = sub.add_parser("snr-target", help="model S/N against the float matched filter")
    snr.add_argument("--pulses", type=int, default=200)
    snr.add_argument("--seed", type=int, default=7)
    snr.add_argument("--beams", type=int, choices=(1, 4), default=1, help="4: every beam of full4, pulses per beam")
    snr.add_argument("--tiers", type=int, choices=(1, 4), default=1, help="4: every tier of fullt, pulses per tier")
    snr.add_argument("--jobs", type=int, default=0, help="processes, all cores by default")

    draws = sub.add_parser("snr-draws", help="S/N of short streams on coarse grids, never fails")
    draws.add_argument("--case", default="dv/tests/cases/snr/draws.json")
    draws.add_argument("--jobs", type=int, default=3)

    budget = sub.add_parser("snr-budget", help="S/N loss of every stage of the chain, never fails")
    budget.add_argument("--seed", type=int, nargs="+", default=[7, 8, 9], help="pulse seeds of snr-target")
    budget.add_argument("--beams", type=int, choices=(1, 4), default=1)
    budget.add_argument("--jobs", type=int, default=3)

    rfi = sub.add_parser("rfi-target", help="detection and false candidates under RFI")
    rfi.add_argument("--pulses", type=int, default=100)
    rfi.add_argument("--spectra", type=int, default=50000)
    rfi.add_argument("--seed", type=int, default=11)
    rfi.add_argument("--no-packet", action="store_true", help="leave out the packet variant's part")
    rfi.add_argument("--beams", type=int, choices=(1, 4), default=1, help="4: every beam of test4, pulses per beam")
    rfi.add_argument("--tiers", type=int, choices=(1, 4), default=1, help="4: a four-tier plan on testt")

    weak = sub.add_parser("weakness", help="measure a listed weakness of the search plan, never fails")
    weak.add_argument("--run", required=True, choices=("gain-step", "weak-impulses", "coloured-noise"))
    weak.add_argument("--seed", type=int, nargs="+", default=[1, 2, 3], help="one run per seed, in parallel")
    weak.add_argument("--spectra", type=int, default=50000, help="spectra after settling, RFI sky runs")
    weak.add_argument("--norm-shift", type=int, default=10, help="NORM_SHIFT of the plan")

    args = parser.parse_args(argv)
    if args.command == "gen":
        status = 0
        if args.random is not None and args.variant == "pkt":
            from .randcase import packet_case_builder

            builder, draws = packet_case_builder(args.random, args.seed)
            case = builder.case
            meta = builder.write(args.out)
            print(f"{case['name']}: case seed {args.random}, run seed {args.seed}, noise seed {case['seed']}, draw {draws}")
            print(
                f"{case['name']}: {meta['spectra']} spectra, {meta['records']} records, "
                f"{meta['triggers']} triggers, drain {meta['drain']} -> {args.out}"
            )
            for warning in builder.warnings:
                print(f"{case['name']}: warning: {warning}")
                status = 1
            return status
        if args.random is not None:
            from .randcase import random_case

            cases = [random_case(args.random)]
        else:
            cases = [load_case(path) for path in args.case]
        for case in cases:
            out = Path(args.out)
            if len(cases) > 1:
                out = out / case["name"]
            case_seed = case.get("seed", 1)
            case["seed"] = mix_seed(case_seed, args.seed)
            print(f"{case['name']}: case seed {case_seed}, run seed {args.seed}, noise seed {case['seed']}")
            builder, meta = generate(case, out, args.variant)
            print(
                f"{case['name']}: {meta['spectra']} spectra, {meta['records']} records, "
                f"{meta['triggers']} triggers, drain {meta['drain']} -> {out}"
            )
            for warning in builder.warnings:
                print(f"{case['name']}: warning: {warning}")
                status = 1
        return status
    if args.command == "sk-cases":
        from .sk_cases import write_cases

        for path in write_cases(args.out):
            print(path)
        return 0
    if args.command in ("snr-target", "rfi-target") and args.beams == 4 and args.tiers == 4:
        print("a build has either four beams or four tiers, not both")
        return 2
    if args.command == "snr-target" and args.tiers == 4:
        from .targets_tiers import snr_target_tiers

        return snr_target_tiers(args.pulses, args.seed, workers=args.jobs or 2)
    if args.command == "rfi-target" and args.tiers == 4:
        from .targets_tiers import rfi_target_tiers

        return rfi_target_tiers(args.pulses, args.spectra, args.seed, packet=not args.no_packet)
    if args.command == "snr-target" and args.beams == 4:
        from .targets4 import snr_target4

        return snr_target4(args.pulses, args.seed, workers=args.jobs or None)
    if args.command == "snr-budget":
        from .budget import snr_budget

        return snr_budget(args.seed, args.beams, args.jobs)
    if args.command == "rfi-target" and args.beams == 4:
        from .targets4 import rfi_target4

        return rfi_target4(args.pulses, args.spectra, args.seed, packet=not args.no_packet)
    if args.command == "snr-target":
        from .targets import snr_target

        return snr_target(args.pulses, args.seed, workers=args.jobs or None)
    if args.command == "snr-draws":
        from .targets import snr_draws

        return snr_draws(args.case, args.jobs)
    if args.command == "rfi-target":
        from .targets import rfi_target

        return rfi_target(args.pulses, args.spectra, args.seed, packet=not args.no_packet)
    if args.command == "weakness":
        from .weakness import weakness

        return weakness(args.run, args.seed, args.spectra, args.norm_shift)
    return 2


if __name__ == "__main__":
    sys.exit(main())
