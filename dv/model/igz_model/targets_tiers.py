import math
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import params as P
from .gen import example_tier_plan, plan_registers, tier_position
from .model import Search
from .stimulus import Band, Pulse, Sky, coef_words, cold_plasma_coef
from .targets import (
    FALSE_LIMIT,
    FOUND_TARGET,
    PACKET_LOSS,
    PACKET_REORDER,
    SNR_TARGET,
    dedisperse_at,
    excision_steps,
    feed,
    packet_feed,
    plan_summary,
    rfi_plan,
    rfi_sky,
    sk_bounds,
    snr_plan,
)

TIERS = P.TIERS_LIMIT

# The far-reaching plan of the interface note, at the full build
FULL_TIERS = {
    "tiers": TIERS,
    "tier_ndm": [160, 80, 240, 480],
    "tier_dm0": [0, 80, 80, 160],
    "tier_region": [256, 256, 512, 1024],
}
FULL_COEF_MAX = 102220  # 1.5597 samples per DM step


def tier_plan(plan, tiers):
    """A plan of the one-tier targets with the tier fields given."""
    return dict(plan, ndm=tiers["tier_ndm"][0], dm0=tiers["tier_dm0"][0], **tiers)


def make_tier_search(nchan, ndm_max, plan, coef, seed):
    counters = P.Counters()
    regs = P.Registers(nchan, ndm_max, tiers=TIERS)
    search = Search(nchan, ndm_max, counters, seed=seed, keep_hits=True)
    for channel, word in enumerate(coef):
        regs.write(P.REG_COEF_BASE + 4 * channel, int(word), counters)
    for addr, data in plan_registers(plan, nchan, TIERS):
        regs.write(addr, data, counters)
    applied = regs.write(P.REG_CTRL, P.CTRL_APPLY, counters)
    if applied is None:
        raise RuntimeError(f"plan refused, cause {regs.status_cause}")
    search.apply(applied)
    return search, counters, applied


def settle_time(applied):
    """Decimated samples until every tier has left its blanking."""
    return max(
        (own.max_delay + 16 + P.LANES * (applied.snr_warm + 2)) << tier for tier, own in enumerate(applied.tier)
    )


# FLOAT IDEAL PER TIER
def scrunch(series, lo, tier):
    """Sums of 2^tier samples on the tier grid; series starts at decimated sample lo, a multiple of 2^tier."""
    span = 1 << tier
    usable = len(series) // span * span
    return series[:usable].reshape(-1, span).sum(axis=1)


def template(width, tier, phase):
    """Decimated samples of a top-hat pulse in each tier sample it touches."""
    span = 1 << tier
    covered = np.zeros((phase + width * span - 1) // span + 1)
    for sample in range(phase, phase + width * span):
        covered[sample // span] += 1
    return covered


def tier_ideal(z, delays, at, width, tier):
    """Matched filter of a top-hat pulse at the tier's resolution.

    The unquantized unit-noise data are dedispersed at the pulse's own delays
    in decimated samples and summed on the tier's sample grid. The filter is
    the pulse as that grid sees it, so a pulse that straddles tier samples
    loses what the grid costs and no more. Ends one tier sample either side
    of the true one are tried, as in the one-tier ideal.
    """
    span = 1 << tier
    shape = template(width, tier, (at - width * span + 1) % span)
    end = at >> tier
    first = end - len(shape) + 1
    lo = (first - 1) << tier
    hi = (end + 2) << tier
    series = scrunch(dedisperse_at(z, delays, lo, hi), lo, tier)
    best = max(float(np.dot(shape, series[shift : shift + len(shape)])) for shift in range(3))
    return best / math.sqrt(z.shape[1] * span * float(np.dot(shape, shape)))


def noiseless_ideal(width, tier, phase):
    """Tier ideal per sqrt(NCHAN) of a pulse of unit amplitude, width tier samples and the phase given."""
    shape = template(width, tier, phase)
    return math.sqrt(float(np.dot(shape, shape)) / (1 << tier))


def tier_pulses(rng, count, start, spacing, applied, first=0, tier=None):
    """Pulses of one tier, or of every tier in turn, widths 1 to 16 tier samples, on each tier's trial grid.

    Returns (at, tier, trial, width) with at the decimated sample in which
    the pulse ends in the channel of zero delay.
    """
    out = []
    for index in range(count):
        own = (first + index) % TIERS if tier is None else tier
        width = 1 + ((first + index) // (TIERS if tier is None else 1)) % 16
        at = start + index * spacing + int(rng.integers(0, 16))
        trial = int(rng.integers(0, applied.tier[own].ndm))
        out.append((at, own, trial, width))
    return out


def add_tier_pulse(sky, coef_f, plan, at, tier, trial, width, snr):
    """Add a pulse whose tier ideal (without noise) is snr; returns its delays and scrunch phase."""
    dm = plan["dm0"] + tier_position(plan, tier, trial)
    delays = np.round(coef_f * dm).astype(np.int64)
    span = 1 << tier
    phase = (at - width * span + 1) % span
    amplitude = snr / (math.sqrt(sky.nchan) * noiseless_ideal(width, tier, phase))
    sky.add_pulse(Pulse(at, 0, width * span, amplitude), delays, 1)
    return delays, phase


def tier_peak(hits, at, tier, trial):
    """Highest S/N of the tier's hits near the pulse, in time and trial."""
    end = at >> tier
    near = [
        hit.snr / 256.0 for _, hit in hits if hit.tier == tier and end - 3 <= hit.t <= end + 18 and abs(hit.dm - trial) <= 3
    ]
    return max(near, default=0.0)


# S/N TARGET
def full_tiers():
    """Plan, float COEF and COEF words of the S/N target on the full tiered build."""
    nchan, _ = P.BUILDS["fullt"]
    band = Band(1200.0, 1500.0, nchan)
    unit = cold_plasma_coef(band, 1.0, 1)
    coef_f = unit * (FULL_COEF_MAX / 65536.0) / unit.max()
    plan = tier_plan(snr_plan(FULL_TIERS["tier_ndm"][0]), FULL_TIERS)
    return plan, coef_f, coef_words(coef_f)


def _snr_chunk(args):
    count, seed, spacing, snr_range, first, tier = args
    nchan, ndm_max = P.BUILDS["fullt"]
    rng = np.random.default_rng(seed)
    plan, coef_f, coef = full_tiers()
    search, _, applied = make_tier_search(nchan, ndm_max, plan, coef, seed)
    start = settle_time(applied) + 64
    layout = tier_pulses(rng, count, start, spacing, applied, first, tier)
    sky = Sky(nchan, layout[-1][0] + 256, 64.0, 8.0, rng)
    made = []
    for at, tier, trial, width in layout:
        delays, phase = add_tier_pulse(sky, coef_f, plan, at, tier, trial, width, float(rng.uniform(*snr_range)))
        made.append((at, tier, trial, width, delays, phase))
    feed(search, sky)
    z = (sky.data + sky.signal - sky.mean) / sky.sigma
    rows = []
    for at, tier, trial, width, delays, phase in made:
        ideal = tier_ideal(z, delays, at, width, tier)
        rows.append((seed, at, tier, trial, width, phase, ideal, tier_peak(search.hits, at, tier, trial)))
    return rows


def snr_target_tiers(count=200, seed=7, spacing=384, snr_range=(15.0, 25.0), streams=4, workers=2):
    """count pulses per tier on the full tiered build, every tier against its own ideal.

    Each tier has streams of its own, because the pulses of another tier pass
    through a tier's highest trials and disturb its noise estimate.
    """
    began = time.time()
    per_stream = [count // streams + (1 if k < count % streams else 0) for k in range(streams)]
    firsts = np.cumsum([0] + per_stream[:-1])
    jobs = [
        (n, seed * 1000 + 100 * tier + k, spacing, snr_range, int(firsts[k]), tier)
        for tier in range(TIERS)
        for k, n in enumerate(per_stream)
        if n
    ]
    with ProcessPoolExecutor(max_workers=min(len(jobs), workers)) as pool:
        results = [row for chunk in pool.map(_snr_chunk, jobs) for row in chunk]

    plan, _, _ = full_tiers()
    nchan = P.BUILDS["fullt"][0]
    print(
        f"S/N target, four tiers: {count} pulses per tier in {streams} streams per tier, {nchan} channels, "
        f"trials {FULL_TIERS['tier_ndm']}, DM0 {FULL_TIERS['tier_dm0']}, regions {FULL_TIERS['tier_region']}, "
        f"largest COEF {FULL_COEF_MAX}"
    )
    print(
        f"  widths 1..16 tier samples, ideal S/N {snr_range[0]}..{snr_range[1]} at the tier's resolution, "
        f"{spacing} decimated samples between pulses"
    )
    print(f"  plan: {plan_summary(plan)}, {excision_steps(plan)}")
    print("  ideal: float matched filter on the unquantized data, dedispersed at the pulse's delays,")
    print("  summed on the tier's sample grid, boxcar of the pulse's width; model: highest hit of the")
    print("  pulse's tier within 3 trials and -3..+18 tier samples of its end")
    passed = True
    for tier in range(TIERS):
        rows = [row for row in results if row[2] == tier]
        ratios = np.array([row[7] / row[6] for row in rows])
        print(f"tier {tier}: {len(rows)} pulses, mean ratio {ratios.mean():.3f}, lowest {ratios.min():.3f}")
        print("  width  pulses  mean ratio  min ratio  under 0.80")
        for width in range(1, 17):
            values = np.array([row[7] / row[6] for row in rows if row[4] == width])
            if values.size:
                under = int(np.count_nonzero(values < SNR_TARGET))
                print(f"  {width:5d}  {values.size:6d}  {values.mean():10.3f}  {values.min():9.3f}  {under:10d}")
        misses = [row for row in rows if row[7] / row[6] < SNR_TARGET]
        for stream, at, _, trial, width, phase, ideal, peak in misses:
            print(
                f"  under 0.80: stream {stream} spectrum {at} trial {trial} width {width} phase {phase} "
                f"ideal {ideal:.2f} model {peak:.2f} ratio {peak / ideal:.3f}"
            )
        if tier == 0:
            passed = not misses
            print(f"  tier 0 against {SNR_TARGET:.2f}: {'met' if passed else 'missed'}")
        else:
            print(f"  tier {tier}: measured, {len(misses)} pulses under {SNR_TARGET:.2f}")
    print(f"({time.time() - began:.0f} s)")
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


# RFI TARGET
def rfi_setup(seed, fill=0.9):
    """Plan, float COEF, COEF words and channels with CW of the tiered RFI target on testt."""
    nchan, ndm_max = P.BUILDS["testt"]
    log2m = 8
    sk_lo, sk_hi = sk_bounds(64.0, 8.0, 1, log2m, 6.0)
    tiers, band = example_tier_plan("testt", fill=fill)
    plan = tier_plan(rfi_plan(nchan, ndm_max, 8.0, log2m, sk_lo, sk_hi), {key: tiers[key] for key in FULL_TIERS})
    coef_f = cold_plasma_coef(Band(band["f_lo"], band["f_hi"], nchan), band["dm_step"], 1)
    cw_channels = list(range(3, 32, 4))[:8]
    return plan, coef_f, coef_words(coef_f), cw_channels


def found_tier(records, at, tier, position):
    span = 1 << tier
    for record in records:
        if record.storm:
            continue
        if at - 20 * span <= record.count <= at + 8 * span and record.dm_lo - 2 * span <= position <= record.dm_hi + 2 * span:
            return True
    return False


def detection_sky(rng, count, plan, coef_f, cw_channels, applied):
    nchan = P.BUILDS["testt"][0]
    start = settle_time(applied) + 1024
    layout = tier_pulses(rng, count, start, 384, applied)
    sky, _ = rfi_sky(nchan, layout[-1][0] + 200, rng, cw_channels, 1000)
    phases = []
    for at, tier, trial, width in layout:
        _, phase = add_tier_pulse(sky, coef_f, plan, at, tier, trial, width, 15.0)
        phases.append(phase)
    return sky, layout, phases


def report_detection(records, layout, phases, plan, count):
    missed = []
    for (at, tier, trial, width), phase in zip(layout, phases):
        position = tier_position(plan, tier, trial)
        if not found_tier(records, at, tier, position):
            missed.append((at, tier, trial, width, phase))
    for at, tier, trial, width, phase in missed:
        print(f"  missed: spectrum {at} tier {tier} trial {trial} width {width} phase {phase}")
    for tier in range(TIERS):
        mine = [row for row in layout if row[1] == tier]
        lost = [row for row in missed if row[1] == tier]
        print(f"  tier {tier}: found {len(mine) - len(lost)}/{len(mine)}")
    fraction = (count - len(missed)) / count
    print(f"  found {count - len(missed)}/{count} = {fraction:.3f}, target {FOUND_TARGET:.2f}")
    return fraction


def false_records(records, settle):
    return [r for r in records if not r.storm and r.count >= settle]


def rfi_target_tiers(count=100, spectra=50000, seed=11, packet=True):
    began = time.time()
    nchan, ndm_max = P.BUILDS["testt"]
    plan, coef_f, coef, cw_channels = rfi_setup(seed)
    rng = np.random.default_rng(seed)

    # Detection at ideal S/N 15
    search, counters, applied = make_tier_search(nchan, ndm_max, plan, coef, seed)
    settle = settle_time(applied) + 1024
    sky, layout, phases = detection_sky(rng, count, plan, coef_f, cw_channels, applied)
    feed(search, sky)
    print(
        f"RFI target, four tiers: {count} pulses at ideal S/N 15 at their tier's resolution, {nchan} channels, "
        f"trials {plan['tier_ndm']}, DM0 {plan['tier_dm0']}, regions {plan['tier_region']}"
    )
    print(f"  largest delays {[own.max_delay for own in applied.tier]} tier samples, settling {settle} spectra")
    print(f"  CW in channels {cw_channels}, impulses every 1000 spectra")
    print(f"  excision steps: {excision_steps(plan)}")
    print(f"  plan: {plan_summary(plan)}")
    print(f"  SK flags raised: {counters['RFI_SK_FLAG']}, impulses blanked: {counters['RFI_IMPULSE']}")
    fraction = report_detection(search.sink.records, layout, phases, plan, count)

    # False candidates over noise and RFI
    sky_noise, _ = rfi_sky(nchan, spectra + settle, np.random.default_rng(seed + 1), cw_channels, 1000)
    search_noise, counters_noise, _ = make_tier_search(nchan, ndm_max, plan, coef, seed + 1)
    feed(search_noise, sky_noise)
    false = false_records(search_noise.sink.records, settle)
    storms = [r for r in search_noise.sink.records if r.storm]
    print(f"RFI target, four tiers, false candidates: {spectra} spectra after {settle} spectra of settling, threshold 8")
    print(f"  SK flags raised: {counters_noise['RFI_SK_FLAG']}, impulses blanked: {counters_noise['RFI_IMPULSE']}")
    for record in false:
        print(
            f"  false: spectrum {record.count} tier {record.tier} trial {record.dm} "
            f"width {1 << record.width} tier samples S/N {record.snr / 256:.2f}"
        )
    print(f"  false candidates {len(false)}, limit {FALSE_LIMIT} (storms {len(storms)})")
    stream_passed = fraction >= FOUND_TARGET and len(false) <= FALSE_LIMIT
    print(f"RFI target, four tiers, stream variant: {'met' if stream_passed else 'missed'}")

    if packet:
        packet_passed = rfi_packet_tiers(count, spectra, seed)
    else:
        packet_passed = False
        print("RFI target, four tiers, packet variant: not run")
    print(f"({time.time() - began:.0f} s)")
    passed = stream_passed and packet_passed
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


def rfi_packet_tiers(count=100, spectra=50000, seed=11):
    """The packet variant, with the pulses and skies of the stream variant."""
    nchan, ndm_max = P.BUILDS["testt"]
    plan, coef_f, coef, cw_channels = rfi_setup(seed)
    rng = np.random.default_rng(seed)
    search, counters, applied = make_tier_search(nchan, ndm_max, plan, coef, seed)
    settle = settle_time(applied) + 1024
    sky, layout, phases = detection_sky(rng, count, plan, coef_f, cw_channels, applied)
    _, sent = packet_feed(search, sky, np.random.default_rng(seed + 2))
    print(
        f"RFI target, four tiers, packet variant: {PACKET_LOSS:.0%} loss and {PACKET_REORDER:.1%} reordering, "
        f"FE_PERIOD 400, FE_TIMEOUT 1000"
    )
    print(
        f"  detection: {sky.n - sent} of {sky.n} packets lost, FE_LATE {counters['FE_LATE']}, "
        f"timeout fills {counters['FE_TIMEOUT_FILL']}, gap fills {counters['FE_GAP_FILL']}, "
        f"PKT_FULL {counters['PKT_FULL']}"
    )
    fraction = report_detection(search.sink.records, layout, phases, plan, count)

    sky_noise, _ = rfi_sky(nchan, spectra + settle, np.random.default_rng(seed + 1), cw_channels, 1000)
    search_noise, counters_noise, _ = make_tier_search(nchan, ndm_max, plan, coef, seed + 1)
    _, sent = packet_feed(search_noise, sky_noise, np.random.default_rng(seed + 3))
    false = false_records(search_noise.sink.records, settle)
    print(
        f"  false candidates: {sky_noise.n - sent} of {sky_noise.n} packets lost, "
        f"FE_LATE {counters_noise['FE_LATE']}, timeout fills {counters_noise['FE_TIMEOUT_FILL']}"
    )
    for record in false:
        print(
            f"  false: spectrum {record.count} tier {record.tier} trial {record.dm} "
            f"width {1 << record.width} tier samples S/N {record.snr / 256:.2f}"
        )
    print(f"  false candidates {len(false)}, limit {FALSE_LIMIT}")
    passed = fraction >= FOUND_TARGET and len(false) <= FALSE_LIMIT
    print(f"RFI target, four tiers, packet variant: {'met' if passed else 'missed'}")
    return passed
