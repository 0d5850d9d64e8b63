import os
import time
from collections import Counter
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import params as P
from .stimulus import Band, Sky, coef_words, cold_plasma_coef, dm_step_for
from .targets import (
    BOXCARS,
    DetectorProbe,
    excision_steps,
    feed,
    make_search,
    plan_summary,
    rfi_plan,
    rfi_sky,
    sk_bounds,
)

SETTLE = 1024  # as in the RFI target
CW_CHANNELS = tuple(range(3, 32, 4))  # the eight carriers of the RFI target
IMPULSE_EVERY = 1000
STEP_AT = 8192  # 7,168 spectra after settling, time for the estimate to reach its settled weight
STEP_AFTER = 8192

# Amplitude in sigma per channel and offset within every 1,000 spectra, away from the 5-sigma impulse at 500
WEAK_IMPULSES = ((1.5, 0), (2.0, 250), (2.5, 750))


def rfi_setup(sk=True, norm_shift=10):
    """Test build, band and search plan of the RFI target."""
    nchan, ndm = P.BUILDS["test"]
    band = Band(1200.0, 1500.0, nchan)
    plan = dict(rfi_plan(nchan, ndm, 8.0, 8, *sk_bounds(64.0, 8.0, 1, 8, 6.0)), sk_en=sk, norm_shift=norm_shift)
    coef = coef_words(cold_plasma_coef(band, dm_step_for(band, 1, 200, ndm - 1), 1))
    return nchan, ndm, plan, coef


def false_candidates(search, start=SETTLE):
    """Records after settling that are not storms, and the storm records."""
    records = [r for r in search.sink.records if r.count >= start]
    return [r for r in records if not r.storm], [r for r in records if r.storm]


def tally(values):
    return ", ".join(f"{key} x{count}" for key, count in sorted(Counter(values).items())) or "none"


def deviation_ratios(det, n, ndm, start):
    """Derived deviation in force over the measured spread of the boxcars about the reference
    in force, [groups, widths], from start to n."""
    groups = ndm // P.DM_PER_GROUP
    series = det.series(n, ndm)
    csum = np.concatenate([np.zeros((1, ndm)), np.cumsum(series, axis=0)])
    ends = np.array([t for t in range(start + max(BOXCARS), n) if t & ~(P.LANES - 1) in det.state])
    states = [det.state[t & ~(P.LANES - 1)] for t in ends]
    if not states or not all(ready.all() for _, _, ready in states):
        raise RuntimeError("noise estimate not ready in every group after settling")
    ref = np.array([state[0] for state in states], dtype=float)
    derived = np.mean([state[1] for state in states], axis=0)
    ratios = np.zeros((groups, len(BOXCARS)))
    for code, width in enumerate(BOXCARS):
        box = (csum[ends + 1] - csum[ends + 1 - width]).reshape(len(ends), groups, P.DM_PER_GROUP)
        diff = box * 64.0 - ref[:, :, code, None]
        ratios[:, code] = derived[:, code] / np.sqrt(np.mean(diff**2, axis=(0, 2)))
    return ratios


# RUNS
def gain_step(seed, spectra, norm_shift):
    nchan, ndm, plan, coef = rfi_setup(norm_shift=norm_shift)
    sky = Sky(nchan, STEP_AT + STEP_AFTER, 64.0, 8.0, np.random.default_rng(seed))
    sky.data[STEP_AT:] *= 2.0
    search, _, _ = make_search(nchan, ndm, plan, coef, seed)
    feed(search, sky)
    false, storms = false_candidates(search)
    after = [r for r in false if r.count >= STEP_AT]
    last = max((r.count - STEP_AT for r in after), default=0)
    return (
        f"seed {seed}: {len(after)} false candidates in the {STEP_AFTER} spectra after the step, "
        f"the last {last} spectra after it, widths {tally(1 << r.width for r in after)}; "
        f"{len(false) - len(after)} in the {STEP_AT - SETTLE} spectra before it; storms {len(storms)}"
    )


def weak_impulses(seed, spectra, norm_shift):
    nchan, ndm, plan, coef = rfi_setup(norm_shift=norm_shift)
    sky, _ = rfi_sky(nchan, spectra + SETTLE, np.random.default_rng(seed), list(CW_CHANNELS), IMPULSE_EVERY)
    for amplitude, offset in WEAK_IMPULSES:
        sky.add_impulses(IMPULSE_EVERY, amplitude, offset)
    search, counters, _ = make_search(nchan, ndm, plan, coef, seed)
    feed(search, sky)
    false, storms = false_candidates(search)

    # An impulse reaches trial 63 up to 200 spectra after trial 0
    sources = WEAK_IMPULSES + ((5.0, IMPULSE_EVERY // 2),)

    def source(record):
        for amplitude, offset in sources:
            if (record.count - offset) % IMPULSE_EVERY < 216:
                return f"{amplitude} sigma"
        return "no impulse"

    return (
        f"seed {seed}: {len(false)} false candidates over {spectra} spectra, "
        f"by impulse {tally(source(r) for r in false)}, trials {tally(r.dm for r in false)}, "
        f"widths {tally(1 << r.width for r in false)}; impulses blanked {counters['RFI_IMPULSE']}, "
        f"storms {len(storms)}"
    )


def coloured_noise(seed, spectra, norm_shift):
    nchan, ndm, plan, coef = rfi_setup(sk=False, norm_shift=norm_shift)
    sky, _ = rfi_sky(nchan, spectra + SETTLE, np.random.default_rng(seed), list(CW_CHANNELS), IMPULSE_EVERY)
    search, _, _ = make_search(nchan, ndm, plan, coef, seed)
    search.det = DetectorProbe(search.det)
    feed(search, sky)
    false, storms = false_candidates(search)
    ratios = deviation_ratios(search.det, sky.n, ndm, SETTLE)
    means = " ".join(f"{value:.3f}" for value in ratios.mean(axis=0))
    return (
        f"seed {seed}: derived over measured deviation at widths {', '.join(map(str, BOXCARS))}: {means} "
        f"(mean of {len(ratios)} groups, lowest {ratios.min():.3f}); "
        f"{len(false)} false candidates over {spectra} spectra, storms {len(storms)}"
    )


RUN_OF = {"gain-step": gain_step, "weak-impulses": weak_impulses, "coloured-noise": coloured_noise}


def _one(args):
    name, seed, spectra, norm_shift = args
    return RUN_OF[name](seed, spectra, norm_shift)


def weakness(name, seeds, spectra=50000, norm_shift=10):
    """Print the figure of one listed weakness of the search plan for every seed. A measurement, never a failure."""
    began = time.time()
    nchan, ndm, plan, _ = rfi_setup(sk=name != "coloured-noise", norm_shift=norm_shift)
    print(f"weakness {name}: {nchan} channels, {ndm} trials, threshold {plan['snr_thr']}")
    print(f"  plan: {plan_summary(plan)}, {excision_steps(plan)}")
    if name == "gain-step":
        print(f"  plain noise of mean 64 and sigma 8, every channel doubled from spectrum {STEP_AT}")
    else:
        print(f"  RFI sky: 3-sigma carriers of period 16 in channels {list(CW_CHANNELS)}, 5-sigma impulses")
        print(f"  every {IMPULSE_EVERY} spectra, {spectra} spectra after {SETTLE} of settling")
    if name == "weak-impulses":
        added = ", ".join(f"{amplitude} sigma at {offset}" for amplitude, offset in WEAK_IMPULSES)
        print(f"  added impulses every {IMPULSE_EVERY} spectra: {added}")
    jobs = [(name, seed, spectra, norm_shift) for seed in seeds]
    with ProcessPoolExecutor(max_workers=min(len(jobs), os.cpu_count() or 1)) as pool:
        for line in pool.map(_one, jobs):
            print(line)
    print(f"({time.time() - began:.0f} s)")
    return 0
