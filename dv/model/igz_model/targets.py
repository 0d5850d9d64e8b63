import math
import os
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import params as P
from .frontend import Spectrum
from .gen import DEFAULT_PLAN, plan_registers
from .ideal import matched_filter_snr
from .model import Search
from .stimulus import Band, Pulse, Sky, coef_words, cold_plasma_coef, dm_step_for

SNR_TARGET = 0.80
FOUND_TARGET = 0.95
FALSE_LIMIT = 2


def sk_bounds(mean, sigma, decim, log2m, spread):
    """Host computation of the SK bounds for Gaussian powers of the given mean and sigma."""
    mu = mean * decim
    var = sigma * sigma * decim
    centre = 1.0 + var / (mu * mu)
    width = spread * math.sqrt(2.0 / (1 << log2m)) * var / (mu * mu)
    return centre - width, centre + width


def make_search(nchan, ndm_max, plan, coef, seed):
    counters = P.Counters()
    regs = P.Registers(nchan, ndm_max)
    search = Search(nchan, ndm_max, counters, seed=seed, keep_hits=True)
    for channel, word in enumerate(coef):
        regs.write(P.REG_COEF_BASE + 4 * channel, int(word), counters)
    for addr, data in plan_registers(plan, nchan):
        regs.write(addr, data, counters)
    applied = regs.write(P.REG_CTRL, P.CTRL_APPLY, counters)
    if applied is None:
        raise RuntimeError(f"plan refused, cause {regs.status_cause}")
    search.apply(applied)
    return search, counters, applied


def feed(search, sky, period=400):
    for row in range(sky.n):
        search.push(
            Spectrum(
                count=row,
                powers=sky.powers(row),
                fill=False,
                resync=False,
                cycle=row * period,
                source=row,
            )
        )


def place_pulses(rng, count, start, spacing, ndm, widths, first=0):
    pulses = []
    for index in range(count):
        width = widths[(first + index) % len(widths)]
        at = start + index * spacing + int(rng.integers(0, 4))
        trial = int(rng.integers(0, ndm))
        pulses.append((at, trial, width))
    return pulses


# S/N TARGET
def _snr_chunk(args):
    """Peak model S/N and ideal S/N of the pulses of one stream."""
    count, seed, build, ndm, spacing, snr_range, first = args
    nchan, ndm_max = P.BUILDS[build]
    rng = np.random.default_rng(seed)
    band = Band(1200.0, 1500.0, nchan)
    plan = dict(DEFAULT_PLAN, ndm=ndm, snr_warm=8, w=4)
    step = dm_step_for(band, 1, 500, ndm - 1)
    coef_f = cold_plasma_coef(band, step, 1)
    coef = coef_words(coef_f)
    max_delay = int(np.max(P.delay_of(coef, ndm - 1)))
    start = max_delay + 16 + 4 * 16 + 64
    layout = place_pulses(rng, count, start, spacing, ndm, list(range(1, 17)), first)
    slots = layout[-1][0] + 64
    sky = Sky(nchan, slots, 64.0, 8.0, rng)
    pulses = []
    for at, trial, width in layout:
        ideal_snr = float(rng.uniform(*snr_range))
        amplitude = ideal_snr / math.sqrt(nchan * width)
        delays = np.round(coef_f * trial).astype(np.int64)
        sky.add_pulse(Pulse(at, trial, width, amplitude), delays, 1)
        pulses.append((at, trial, width, delays))

    search, _, _ = make_search(nchan, ndm_max, plan, coef, seed)
    feed(search, sky)
    hit_t = np.array([h.t for _, h in search.hits])
    hit_snr = np.array([h.snr for _, h in search.hits]) / 256.0

    unquantized = sky.data + sky.signal
    out = []
    for at, trial, width, delays in pulses:
        ideal = matched_filter_snr(unquantized, sky.mean, sky.sigma, delays, width, at - 1, at + 2)
        near = (hit_t >= at - 3) & (hit_t <= at + 18)
        peak = float(hit_snr[near].max()) if near.any() else 0.0
        out.append((seed, at, trial, width, ideal, peak))
    return out


def snr_target(count=200, seed=7, build="full", ndm=256, spacing=384, snr_range=(15.0, 25.0), streams=8):
    """Pulses far enough apart that the noise estimate has settled before each one."""
    began = time.time()
    nchan = P.BUILDS[build][0]
    per_stream = [count // streams + (1 if k < count % streams else 0) for k in range(streams)]
    firsts = np.cumsum([0] + per_stream[:-1])
    jobs = [(n, seed * 100 + k, build, ndm, spacing, snr_range, int(firsts[k])) for k, n in enumerate(per_stream) if n]
    with ProcessPoolExecutor(max_workers=min(len(jobs), os.cpu_count() or 1)) as pool:
        results = [row for chunk in pool.map(_snr_chunk, jobs) for row in chunk]

    ratios = []
    misses = []
    by_width = {}
    for stream, at, trial, width, ideal, peak in results:
        ratio = peak / ideal
        ratios.append(ratio)
        by_width.setdefault(width, []).append(ratio)
        if ratio < SNR_TARGET:
            misses.append((stream, at, trial, width, ideal, peak, ratio))

    mean_ratio = float(np.mean(ratios))
    print(
        f"S/N target: {len(results)} pulses in {len(jobs)} streams, {nchan} channels, {ndm} trials, "
        f"widths 1..16, ideal S/N {snr_range[0]}..{snr_range[1]}, {spacing} samples apart"
    )
    print("width  pulses  mean ratio  min ratio  under target")
    for width in sorted(by_width):
        values = np.array(by_width[width])
        under = int(np.count_nonzero(values < SNR_TARGET))
        print(f"{width:5d}  {values.size:6d}  {values.mean():10.3f}  {values.min():9.3f}  {under:12d}")
    print(f"pulses under {SNR_TARGET:.2f} of the matched filter: {len(misses)}")
    for stream, at, trial, width, ideal, peak, ratio in misses:
        print(
            f"  miss: stream {stream} spectrum {at} trial {trial} width {width} "
            f"ideal {ideal:.2f} model {peak:.2f} ratio {ratio:.3f}"
        )
    undetected = sum(1 for miss in misses if miss[5] == 0.0)
    print(f"pulses without any hit: {undetected}")
    print(
        f"mean ratio {mean_ratio:.3f}, lowest {min(ratios):.3f}, "
        f"{len(results) - len(misses)}/{len(results)} pulses at or above {SNR_TARGET:.2f} "
        f"({time.time() - began:.0f} s)"
    )
    passed = not misses
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


# RFI TARGET
def rfi_plan(nchan, ndm, snr_thr, log2m, sk_lo, sk_hi):
    return dict(
        DEFAULT_PLAN,
        ndm=ndm,
        zerodm=True,
        impulse=True,
        impulse_thresh=2.0,
        sk_en=True,
        sk_log2m=log2m,
        sk_lo=sk_lo,
        sk_hi=sk_hi,
        snr_thr=snr_thr,
        snr_warm=96,
        w=4,
    )


def rfi_sky(nchan, slots, rng, cw_channels, impulse_every):
    sky = Sky(nchan, slots, 64.0, 8.0, rng)
    sky.add_cw(cw_channels, 3.0, 16, 0.5)
    rows = sky.add_impulses(impulse_every, 5.0, offset=impulse_every // 2)
    return sky, rows


def zero_dm_loss(delays, width, live):
    """Fraction of a pulse's boxcar that zero-DM subtraction removes, as the RFI note states it."""
    ends = -np.asarray(delays)[live]
    lo = int(ends.min()) - width + 1
    present = np.zeros(int(ends.max()) - lo + 1, dtype=np.int64)
    for end in ends:
        present[end - width + 1 - lo : end + 1 - lo] += 1
    return float(np.sum(present**2)) / (width * np.count_nonzero(live) ** 2)


def found(records, at, trial):
    for record in records:
        if record.storm:
            continue
        if at - 20 <= record.count <= at + 8 and record.dm_lo - 2 <= trial <= record.dm_hi + 2:
            return True
    return False


def rfi_target(count=100, spectra=50000, seed=11):
    began = time.time()
    nchan, ndm = P.BUILDS["test"]
    rng = np.random.default_rng(seed)
    band = Band(1200.0, 1500.0, nchan)
    log2m = 8
    sk_lo, sk_hi = sk_bounds(64.0, 8.0, 1, log2m, 6.0)
    plan = rfi_plan(nchan, ndm, 8.0, log2m, sk_lo, sk_hi)
    step = dm_step_for(band, 1, 200, ndm - 1)
    coef_f = cold_plasma_coef(band, step, 1)
    coef = coef_words(coef_f)
    cw_channels = list(range(3, 32, 4))[:8]
    settle = 1024  # first SK block, its flag lag and the warm-up

    # Detection at ideal S/N 15
    spacing = 384
    layout = place_pulses(rng, count, settle, spacing, ndm, list(range(1, 17)))
    slots = layout[-1][0] + 64
    sky, impulse_rows = rfi_sky(nchan, slots, rng, cw_channels, 1000)
    live = np.ones(nchan, dtype=bool)
    live[cw_channels] = False
    losses = []
    for at, trial, width in layout:
        amplitude = 15.0 / math.sqrt(nchan * width)
        delays = np.round(coef_f * trial).astype(np.int64)
        sky.add_pulse(Pulse(at, trial, width, amplitude), delays, 1)
        losses.append((zero_dm_loss(delays, width, live), int(delays.max())))
    search, counters, _ = make_search(nchan, ndm, plan, coef, seed)
    feed(search, sky)
    records = search.sink.records
    blanked = np.array(search.rfi.impulse_times, dtype=np.int64)
    hits = sum(1 for at, trial, _ in layout if found(records, at, trial))
    fraction = hits / count
    print(f"RFI target, detection: {count} pulses at ideal S/N 15, {nchan} channels, {ndm} trials")
    print(f"  CW in channels {cw_channels}, impulses every 1000 spectra, zero-DM and impulse excision on")
    print(f"  SK flags raised: {counters['RFI_SK_FLAG']}, impulses blanked: {counters['RFI_IMPULSE']}")
    print("  zero-DM loss is the fraction the RFI note states for the pulse, with the CW channels out of use")
    # Pulses that the stated zero-DM loss alone takes under the threshold
    lost_limit = 1.0 - plan["snr_thr"] / 15.0
    lost = sum(1 for loss, _ in losses if loss > lost_limit)
    missed_lost = 0
    for (at, trial, width), (loss, spread) in zip(layout, losses):
        if found(records, at, trial):
            continue
        own = int(np.count_nonzero((blanked > at - spread - width) & (blanked <= at)))
        missed_lost += loss > lost_limit
        print(
            f"  missed: spectrum {at} trial {trial} width {width} "
            f"zero-DM loss {loss:.2f} own spectra blanked as impulses {own}"
        )
    print(
        f"  pulses whose zero-DM loss exceeds {lost_limit:.2f} (15 x (1 - loss) under the threshold): {lost}, "
        f"missed {missed_lost}; other pulses missed: {count - hits - missed_lost}"
    )
    print(f"  found {hits}/{count} = {fraction:.3f}, target {FOUND_TARGET:.2f}")

    # False candidates over noise and RFI
    rng_noise = np.random.default_rng(seed + 1)
    sky_noise, _ = rfi_sky(nchan, spectra + settle, rng_noise, cw_channels, 1000)
    search_noise, counters_noise, _ = make_search(nchan, ndm, plan, coef, seed + 1)
    feed(search_noise, sky_noise)
    false = [r for r in search_noise.sink.records if not r.storm and r.count >= settle]
    early = [r for r in search_noise.sink.records if not r.storm and r.count < settle]
    storms = [r for r in search_noise.sink.records if r.storm]
    print(f"RFI target, false candidates: {spectra} spectra after {settle} spectra of settling, threshold 8")
    print(f"  SK flags raised: {counters_noise['RFI_SK_FLAG']}, impulses blanked: {counters_noise['RFI_IMPULSE']}")
    for record in false:
        print(f"  false: spectrum {record.count} DM {record.dm} width {1 << record.width} S/N {record.snr / 256:.2f}")
    print(f"  false candidates {len(false)}, limit {FALSE_LIMIT} (storms {len(storms)}, during settling {len(early)})")
    stream_passed = fraction >= FOUND_TARGET and len(false) <= FALSE_LIMIT
    print(f"RFI target, stream variant: {'met' if stream_passed else 'missed'}")
    print("RFI target, packet variant with 1% loss and 0.5% reordering: not run, the model has no packet front end")
    print(f"({time.time() - began:.0f} s)")
    print("FAIL")
    return 1
