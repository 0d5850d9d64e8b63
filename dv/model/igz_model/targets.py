import json
import math
import os
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

from . import params as P
from .frontend import Spectrum
from .gen import DEFAULT_PLAN, plan_registers
from .ideal import matched_filter_snr
from .model import Search
from .norm import Q_MAX, Q_MIN, Normalizer
from .rfi import zero_dm_mean
from .stimulus import Band, Pulse, Sky, coef_words, cold_plasma_coef, dm_step_for

SNR_TARGET = 0.80
FOUND_TARGET = 0.95
FALSE_LIMIT = 2

# Search plan of the interface specification, every other field at its reset value
SEARCH_PLAN = dict(
    norm_shift=10,
    norm_gain=2.0,
    snr_thr=8.0,
    snr_rate=10,
    snr_warm=96,
    sk_en=True,
    sk_log2m=8,
    zerodm=False,
    impulse=True,
    impulse_thresh=5.0,
    w=4,
    storm_hits=128,
    storm_batches=32,
)
SK_SPREAD = 6.0  # SK bounds in standard deviations of the statistic


def sk_bounds(mean, sigma, decim, log2m, spread):
    """Host computation of the SK bounds for Gaussian powers of the given mean and sigma."""
    mu = mean * decim
    var = sigma * sigma * decim
    centre = 1.0 + var / (mu * mu)
    width = spread * math.sqrt(2.0 / (1 << log2m)) * var / (mu * mu)
    return centre - width, centre + width


def search_plan(ndm, snr_warm, log2m, sk_lo, sk_hi):
    """The plan the interface note recommends to a host, with the SK bounds of the sky."""
    plan = dict(DEFAULT_PLAN)
    plan.update(SEARCH_PLAN)
    plan.update(ndm=ndm, snr_warm=snr_warm, sk_log2m=log2m, sk_lo=sk_lo, sk_hi=sk_hi)
    return plan


def excision_steps(plan):
    sk = f"SK over 2^{plan['sk_log2m']} spectra, bounds {plan['sk_lo']:.3f}..{plan['sk_hi']:.3f}"
    steps = [sk if plan["sk_en"] else "SK off", "zero-DM subtraction" if plan["zerodm"] else "zero-DM off"]
    steps.append(f"impulse blanking at {plan['impulse_thresh']}" if plan["impulse"] else "impulse blanking off")
    return ", ".join(steps)


def plan_summary(plan):
    return (
        f"NORM_SHIFT {plan['norm_shift']}, NORM_GAIN {plan['norm_gain']}, SNR_THR {plan['snr_thr']}, "
        f"SNR_RATE {plan['snr_rate']}, SNR_WARM {plan['snr_warm']}, W {plan['w']}, "
        f"STORM_HITS {plan['storm_hits']}, STORM_BATCHES {plan['storm_batches']}"
    )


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


# LOSS BUDGET
BOXCARS = (1, 2, 4, 8, 16)
SNR_STAGES = ("box", "norm", "requant", "dedisp", "estimate", "hits", "model")


class NormProbe:
    """Keeps the normalized power before requantization and the sample of every time.

    z uses the model's own statistics. zf uses statistics kept in floating
    point with the model's weights, and fq is zf requantized in floating point.
    """

    def __init__(self, norm):
        self.inner = norm
        self.z = {}
        self.q = {}
        self.zf = {}
        self.fq = {}
        self.float_mean = None
        self.float_var = None

    def __getattr__(self, name):
        return getattr(self.inner, name)

    def push(self, spectrum):
        norm = self.inner
        mean = norm.mean.copy()
        var = norm.var.copy()
        sample = norm.push(spectrum)
        if sample is not None and not sample.fill:
            j = norm.j - 1
            if j >= 2:
                z = (sample.power - mean / 2.0**16) / np.sqrt(np.maximum(var, 1) / 2.0**20)
            else:
                z = np.zeros(norm.nchan)
            self.z[sample.t] = np.where(sample.power == 0, 0.0, z)
            self.q[sample.t] = sample.q.astype(float)
            self._float_stage(sample, j)
        return sample

    def _float_stage(self, sample, j):
        plan = sample.plan
        power = sample.power.astype(float)
        if j == 0 or self.float_mean is None:
            zf = np.zeros(power.shape)
            self.float_mean = power.copy()
            self.float_var = np.zeros(power.shape)
        else:
            zf = (power - self.float_mean) / np.sqrt(np.maximum(self.float_var, 1e-9)) if j >= 2 else np.zeros(power.shape)
            weight = 2.0 ** -min(plan.norm_shift, (j + 1).bit_length() - 1)
            diff = power - self.float_mean
            self.float_mean += weight * diff
            self.float_var += weight * (diff * diff - self.float_var)
        zf = np.where(sample.power == 0, 0.0, zf)
        self.zf[sample.t] = zf
        self.fq[sample.t] = np.clip(np.floor(plan.norm_gain / 4096.0 * zf + 0.5), Q_MIN, Q_MAX)


class ExcisionProbe:
    """Keeps the exclusion, the zero-DM output before blanking and the output of every time."""

    def __init__(self, rfi):
        self.inner = rfi
        self.excluded = {}
        self.zerodm = {}
        self.out = {}

    def __getattr__(self, name):
        return getattr(self.inner, name)

    def push(self, sample, plan):
        rfi = self.inner
        fresh = rfi.epoch is None or sample.epoch != rfi.epoch or plan is not rfi.plan or sample.restart
        flags = np.zeros(rfi.nchan, dtype=bool) if fresh else rfi.sk_flag.copy()
        out = rfi.push(sample, plan)
        if not sample.fill:
            excluded = plan.mask | flags | sample.dead
            q = sample.q.astype(np.int64)
            mean = zero_dm_mean(int(np.sum(q[~excluded])), int(np.count_nonzero(~excluded)))
            if plan.zerodm_en:
                q = np.clip((16 * q - mean + 8) >> 4, Q_MIN, Q_MAX)
            self.excluded[sample.t] = excluded
            self.zerodm[sample.t] = np.where(excluded, 0.0, q)
            self.out[sample.t] = out.q.astype(float)
        return out


class DetectorProbe:
    """Keeps the dedispersed samples and the noise estimate in force at every sweep."""

    def __init__(self, det):
        self.inner = det
        self.dd = {}
        self.state = {}

    def __getattr__(self, name):
        return getattr(self.inner, name)

    def sweep(self, sweep, plan):
        det = self.inner
        groups = plan.ndm // P.DM_PER_GROUP
        ref, dev = det.entries(groups)
        self.state[sweep.batch.t] = (ref, dev, det.age[:groups] >= 2)
        self.dd[sweep.batch.t] = sweep.dd.copy()
        return det.sweep(sweep, plan)

    def series(self, n, ndm):
        out = np.zeros((n, ndm))
        for t, beat in self.dd.items():
            rows = min(P.LANES, n - t)
            if rows > 0:
                out[t : t + rows] = beat[:, :rows].T
        return out


def probe(search):
    search.norm = NormProbe(search.norm)
    search.rfi = ExcisionProbe(search.rfi)
    search.det = DetectorProbe(search.det)
    return search


def stacked(store, n, nchan):
    out = np.zeros((n, nchan))
    for t, row in store.items():
        if t < n:
            out[t] = row
    return out


def dedisperse_at(data, delays, lo, hi):
    """Sum over channels of data[t - delay] for t in lo..hi-1."""
    times = np.arange(lo, hi)[:, None] - np.asarray(delays)[None, :]
    inside = (times >= 0) & (times < data.shape[0])
    picked = data[np.clip(times, 0, data.shape[0] - 1), np.arange(data.shape[1])[None, :]]
    return np.where(inside, picked, 0.0).sum(axis=1)


def best_boxcar(series, lo, sigma, ends):
    """Highest boxcar over sigma, at the five widths, ending at the given times; series starts at lo."""
    csum = np.concatenate([[0.0], np.cumsum(series)])
    index = np.asarray(ends) - lo + 1
    return max(float(np.max(csum[index] - csum[index - width])) / sigma[width] for width in BOXCARS)


def pulse_snr(data, delays, at, sigma):
    """Best boxcar S/N of a pulse ending near at, for stage data [time, channel]."""
    lo = at - 32
    return best_boxcar(dedisperse_at(data, delays, lo, at + 3), lo, sigma, range(at - 16, at + 3))


def channel_sigma(data, start):
    """Noise of a boxcar summed over independent channels, per width."""
    csum = np.concatenate([np.zeros((1, data.shape[1])), np.cumsum(data[start:], axis=0)])
    return {w: float(np.sqrt(np.sum(np.var(csum[w:] - csum[:-w], axis=0)))) for w in BOXCARS}


def estimate_snr(series, state, group, at, sigma=None):
    """Best S/N of a pulse at its own trial with the reference of the S/N stage, over
    its noise estimate, or over the given true deviation per width (Q.6 units)."""
    csum = np.concatenate([[0.0], np.cumsum(series)])
    best = 0.0
    for code, width in enumerate(BOXCARS):
        for end in range(at - 16, at + 3):
            ref, dev, ready = state[end & ~(P.LANES - 1)]
            if ready[group] and dev[group, code] > 0:
                value = (csum[end + 1] - csum[end + 1 - width]) * 64 - ref[group, code]
                best = max(best, value / (dev[group, code] if sigma is None else 64.0 * sigma[width]))
    return best


def deviation_ratio(state, group, at, sigma):
    """Deviation in force at the pulse over the true deviation of the quantized stage, per width."""
    _, dev, _ = state[at & ~(P.LANES - 1)]
    return [dev[group, code] / (64.0 * sigma[width]) for code, width in enumerate(BOXCARS)]


def noise_sigma(sky, plan, nchan, start):
    """Boxcar noise of every normalized stage, from the same sky without pulses."""
    norm = NormProbe(Normalizer(nchan, P.Counters()))
    norm.set_pending(plan)
    for row in range(sky.n):
        powers = np.clip(np.round(sky.data[row]), 0, 255).astype(np.uint8)
        norm.push(Spectrum(count=row, powers=powers, fill=False, resync=False, cycle=0, source=row))
    return {name: channel_sigma(stacked(getattr(norm, name), sky.n, nchan), start) for name in ("z", "q", "zf", "fq")}


def print_budget(rows, stages, key, label="width"):
    """Mean and lowest ratio of every stage, per group of pulses (their width unless told)."""
    print(f"{label:>5}  pulses  " + "  ".join(f"{stage:>13s}" for stage in stages))
    by_width = {}
    for row in rows:
        by_width.setdefault(row[0], []).append(row[1])
    by_width["all"] = [row[1] for row in rows]
    for width, values in by_width.items():
        cells = []
        for stage in stages:
            ratios = np.array([key(value, stage) for value in values])
            cells.append(f"{ratios.mean():.3f} {ratios.min():.3f}")
        print(f"{width!s:>5}  {len(values):6d}  " + "  ".join(f"{cell:>13s}" for cell in cells))


# S/N TARGET
def snr_plan(ndm):
    return search_plan(ndm, 8, 8, *sk_bounds(64.0, 8.0, 1, 8, SK_SPREAD))


def snr_coef(nchan, ndm, deepest=None):
    """COEF of the S/N target: about 1.96 samples of delay per trial at the bottom of the
    band (500 samples at trial 255), or the step that puts trial ndm - 1 at deepest."""
    band = Band(1200.0, 1500.0, nchan)
    step = dm_step_for(band, 1, 500, 255) if deepest is None else dm_step_for(band, 1, deepest, ndm - 1)
    coef_f = cold_plasma_coef(band, step, 1)
    coef = coef_words(coef_f)
    max_delay = int(np.max(P.delay_of(coef, ndm - 1)))
    return coef_f, coef, max_delay + 16 + 4 * 16 + 64


def snr_sky(rng, nchan, count, start, spacing, ndm, first, snr_range, coef_f):
    """Sky of one stream of the S/N target, and its pulses."""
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
    return sky, pulses


def snr_rows(seed, search, sky, pulses, applied, nchan, ndm, start):
    """Ideal, model and stage S/N of every pulse of one stream, after the search has run over it."""
    hit_t = np.array([h.t for _, h in search.hits])
    hit_snr = np.array([h.snr for _, h in search.hits]) / 256.0
    records = [record for record in search.sink.records if not record.storm]
    record_t = np.array([record.t for record in records])
    record_snr = np.array([record.snr for record in records]) / 256.0
    storms = [(record.t, record.t + 4 * record.size) for record in search.sink.records if record.storm]

    unquantized = sky.data + sky.signal
    n = sky.n
    sigma_true = {w: math.sqrt(nchan * w) for w in BOXCARS}
    sigma = noise_sigma(sky, applied, nchan, start)
    data = {name: stacked(getattr(search.norm, name), n, nchan) for name in ("z", "q", "zf", "fq")}
    dedispersed = search.det.series(n, ndm)
    model_delays = P.delay_table(applied)
    out = []
    for at, trial, width, delays in pulses:
        ideal = matched_filter_snr(unquantized, sky.mean, sky.sigma, delays, width, at - 1, at + 2)
        near = (hit_t >= at - 19) & (hit_t <= at + 18)
        hit_peak = float(hit_snr[near].max()) if near.any() else 0.0
        reported = (record_t >= at - 19) & (record_t <= at + 18)
        peak = float(record_snr[reported].max()) if reported.any() else 0.0
        around = hit_t[(hit_t >= at - 64) & (hit_t <= at + 64)] >> 2
        per_batch = np.bincount(around - around.min()) if around.size else np.zeros(1, dtype=np.int64)
        stormy = np.concatenate([[0], (per_batch > applied.storm_hits).astype(np.int64), [0]])
        edges = np.flatnonzero(np.diff(stormy))
        storm = sum(1 for first, last in storms if first <= at + 64 and last >= at - 64)
        own = model_delays[trial]
        group = trial // P.DM_PER_GROUP
        stages = {
            "box": pulse_snr((unquantized - sky.mean) / sky.sigma, delays, at, sigma_true),
            "norm": pulse_snr(data["z"], delays, at, sigma["z"]),
            "requant": pulse_snr(data["q"], delays, at, sigma["q"]),
            "dedisp": pulse_snr(data["q"], own, at, sigma["q"]),
            "estimate": estimate_snr(dedispersed[:, trial], search.det.state, group, at),
            "hits": hit_peak,
            "model": peak,
            "most_hits": int(per_batch.max()),
            "stormy_run": int(np.max(edges[1::2] - edges[::2], initial=0)),
            "storms": storm,
            "delay": pulse_snr((unquantized - sky.mean) / sky.sigma, own, at, sigma_true),
            "fnorm": pulse_snr(data["zf"], own, at, sigma["zf"]),
            "fquant": pulse_snr(data["fq"], own, at, sigma["fq"]),
            "truedev": estimate_snr(dedispersed[:, trial], search.det.state, group, at, sigma["q"]),
            "deviation": deviation_ratio(search.det.state, group, at, sigma["q"]),
        }
        out.append((seed, at, trial, width, ideal, peak, stages))
    return out


def _snr_chunk(args):
    """Peak model S/N and ideal S/N of the pulses of one stream.

    A draw of snr-draws adds the deepest delay of its grid and the first pulse's
    place, either a sample or, when negative, that many samples after the search
    goes live at the end of the blanking and the SNR_WARM batches.
    """
    count, seed, build, ndm, spacing, snr_range, first, *draw = args
    nchan, ndm_max = P.BUILDS[build]
    rng = np.random.default_rng(seed)
    plan = snr_plan(ndm)
    coef_f, coef, start = snr_coef(nchan, ndm, draw[0] if draw else None)
    if draw:
        live = int(np.max(P.delay_of(coef, ndm - 1))) + 16 + 4 * plan["snr_warm"]
        start = draw[1] if draw[1] >= 0 else live - draw[1]
    sky, pulses = snr_sky(rng, nchan, count, start, spacing, ndm, first, snr_range, coef_f)
    search, _, applied = make_search(nchan, ndm_max, plan, coef, seed)
    probe(search)
    feed(search, sky)
    return snr_rows(seed, search, sky, pulses, applied, nchan, ndm, start)


def snr_report(results):
    """Ratio per width, loss budget and misses of S/N rows; returns the misses."""
    by_width = {}
    for row in results:
        by_width.setdefault(row[3], []).append(row[5] / row[4])
    print("width  pulses  mean ratio  min ratio  under target")
    for width in sorted(by_width):
        values = np.array(by_width[width])
        under = int(np.count_nonzero(values < SNR_TARGET))
        print(f"{width:5d}  {values.size:6d}  {values.mean():10.3f}  {values.min():9.3f}  {under:12d}")
    print("loss budget, mean and lowest S/N over the matched filter after each stage:")
    print("  box: best of the five boxcars on the unquantized data at the true delays and sigma")
    print("  norm: after the running normalization, requant: after 4-bit requantization,")
    print("  dedisp: at the delays of the plan, all three against the true noise of that stage")
    print("  estimate: with the noise estimate of the S/N stage, hits: highest hit near the pulse,")
    print("  model: highest S/N among the candidate records of the pulse, storm records aside")
    print_budget([(row[3], row) for row in results], SNR_STAGES, lambda row, stage: row[6][stage] / row[4])

    most = max(results, key=lambda row: row[6]["most_hits"])
    storms = sum(row[6]["storms"] for row in results)
    print(
        f"most hits of one pulse in a batch: {most[6]['most_hits']} (trial {most[2]}, width {most[3]}, "
        f"ideal {most[4]:.2f}); longest run of batches over STORM_HITS: "
        f"{max(row[6]['stormy_run'] for row in results)}; storms around pulses: {storms}"
    )
    misses = [row for row in results if row[5] / row[4] < SNR_TARGET]
    print(f"pulses under {SNR_TARGET:.2f} of the matched filter: {len(misses)}")
    for stream, at, trial, width, ideal, peak, stages in misses:
        print(
            f"  miss: stream {stream} spectrum {at} trial {trial} width {width} "
            f"ideal {ideal:.2f} model {peak:.2f} ratio {peak / ideal:.3f} (best hit {stages['hits'] / ideal:.3f})"
        )
    print(f"pulses without any record: {sum(1 for row in misses if row[5] == 0.0)}")
    ratios = [row[5] / row[4] for row in results]
    print(
        f"mean ratio {np.mean(ratios):.3f}, lowest {min(ratios):.3f}, "
        f"{len(results) - len(misses)}/{len(results)} pulses at or above {SNR_TARGET:.2f}"
    )
    return misses


def snr_target(count=200, seed=7, build="full", ndm=1024, spacing=384, snr_range=(15.0, 25.0), streams=8, workers=None):
    """Pulses far enough apart that the noise estimate has settled before each one."""
    began = time.time()
    nchan = P.BUILDS[build][0]
    per_stream = [count // streams + (1 if k < count % streams else 0) for k in range(streams)]
    firsts = np.cumsum([0] + per_stream[:-1])
    jobs = [(n, seed * 100 + k, build, ndm, spacing, snr_range, int(firsts[k])) for k, n in enumerate(per_stream) if n]
    with ProcessPoolExecutor(max_workers=min(len(jobs), workers or os.cpu_count() or 1)) as pool:
        results = [row for chunk in pool.map(_snr_chunk, jobs) for row in chunk]

    deepest = int(np.max(P.delay_of(snr_coef(nchan, ndm)[1], ndm - 1)))
    print(
        f"S/N target: {len(results)} pulses in {len(jobs)} streams, {nchan} channels, {ndm} trials "
        f"(deepest delay {deepest}), widths 1..16, ideal S/N {snr_range[0]}..{snr_range[1]}, {spacing} samples apart"
    )
    print(f"  plan: {plan_summary(snr_plan(ndm))}, {excision_steps(snr_plan(ndm))}")
    misses = snr_report(results)
    print(f"({time.time() - began:.0f} s)")
    print("FAIL" if misses else "PASS")
    return 1 if misses else 0


def snr_draws(path, workers=3):
    """Short streams on coarse grids, as a case file describes them. A measurement, never fails."""
    began = time.time()
    families = json.loads(Path(path).read_text())["draws"]
    for family in families:
        ndm, count = family["ndm"], family["pulses"]
        low, high = family["deepest"]
        jobs = []
        for seed in family["seeds"]:
            deepest = int(np.random.default_rng([seed, ndm]).integers(low, high + 1))
            place = family["start"] if "start" in family else -family["after_live"]
            first = (seed * count) % 16
            jobs.append((count, seed, family["build"], ndm, family["spacing"], tuple(family["snr"]), first, deepest, place))
        with ProcessPoolExecutor(max_workers=workers) as pool:
            results = [row for chunk in pool.map(_snr_chunk, jobs) for row in chunk]
        print(
            f"S/N draws {family['name']}: seeds {family['seeds'][0]}..{family['seeds'][-1]}, {count} pulses each, "
            f"{ndm} trials, deepest delay {low}..{high}, ideal S/N {family['snr'][0]}..{family['snr'][1]}, "
            f"{family['spacing']} samples apart"
        )
        print(f"  plan: {plan_summary(snr_plan(ndm))}, {excision_steps(snr_plan(ndm))}")
        snr_report(results)
    print(f"({time.time() - began:.0f} s)")
    return 0


# RFI TARGET
def rfi_plan(nchan, ndm, snr_thr, log2m, sk_lo, sk_hi):
    return dict(search_plan(ndm, 96, log2m, sk_lo, sk_hi), snr_thr=snr_thr)


def rfi_sky(nchan, slots, rng, cw_channels, impulse_every):
    sky = Sky(nchan, slots, 64.0, 8.0, rng)
    sky.add_cw(cw_channels, 3.0, 16, 0.5)
    rows = sky.add_impulses(impulse_every, 5.0, offset=impulse_every // 2)
    return sky, rows


EXCISION_STAGES = ("sk", "norm", "requant", "zerodm", "impulse", "estimate", "model")
TRIAL_BANDS = ((0, 4), (4, 16), (16, 64))


def excision_data(search, sky, nchan):
    """Stage outputs [time, channel] of an RFI run, excluded channels at zero."""
    n = sky.n
    excluded = stacked(search.rfi.excluded, n, nchan).astype(bool)
    return {
        "sk": np.where(excluded, 0.0, (sky.data + sky.signal - sky.mean) / sky.sigma),
        "norm": np.where(excluded, 0.0, stacked(search.norm.z, n, nchan)),
        "requant": np.where(excluded, 0.0, stacked(search.norm.q, n, nchan)),
        "zerodm": stacked(search.rfi.zerodm, n, nchan),
        "impulse": stacked(search.rfi.out, n, nchan),
    }


def trial_sigma(data, delays, start):
    """Boxcar noise per width and trial, from the median absolute deviation so that impulses do not count."""
    n = data.shape[0]
    series = np.zeros((n, len(delays)))
    for trial, row in enumerate(delays):
        for channel, delay in enumerate(row):
            series[delay:, trial] += data[: n - delay, channel]
    csum = np.concatenate([np.zeros((1, series.shape[1])), np.cumsum(series[start:], axis=0)])
    sigma = {}
    for width in BOXCARS:
        values = csum[width:] - csum[:-width]
        sigma[width] = 1.4826 * np.median(np.abs(values - np.median(values, axis=0)), axis=0)
    return sigma


def excision_budget(layout, search, sky, noise_search, noise_sky, delays, nchan, settle, ideal):
    """S/N of every pulse after each excision stage, against the noise of that stage in the run without pulses."""
    data = excision_data(search, sky, nchan)
    noise = excision_data(noise_search, noise_sky, nchan)
    sigma = {stage: trial_sigma(noise[stage], delays, settle) for stage in noise}
    dedispersed = search.det.series(sky.n, len(delays))
    rows = []
    for at, trial, _ in layout:
        stages = {
            stage: pulse_snr(data[stage], delays[trial], at, {w: sigma[stage][w][trial] for w in BOXCARS})
            for stage in data
        }
        stages["estimate"] = estimate_snr(dedispersed[:, trial], search.det.state, trial // P.DM_PER_GROUP, at)
        near = [hit.snr / 256.0 for _, hit in search.hits if at - 3 <= hit.t <= at + 18 and abs(hit.dm - trial) <= 3]
        stages["model"] = max(near, default=0.0)
        band = next(f"{lo}..{hi - 1}" for lo, hi in TRIAL_BANDS if lo <= trial < hi)
        rows.append((band, stages))
    print(f"  loss budget, mean and lowest S/N over the ideal {ideal:.0f} after each stage, per trial band:")
    print("  sk: live channels after the static mask and SK flags, unquantized, zerodm: after zero-DM")
    print("  subtraction (same as requant when it is off), impulse: after impulse blanking")
    order = {f"{lo}..{hi - 1}": index for index, (lo, hi) in enumerate(TRIAL_BANDS)}
    rows.sort(key=lambda row: order[row[0]])
    print_budget(rows, EXCISION_STAGES, lambda stages, stage: stages[stage] / ideal, label="trial")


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


def rfi_target(count=100, spectra=50000, seed=11, packet=True):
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
    search, counters, applied = make_search(nchan, ndm, plan, coef, seed)
    probe(search)
    feed(search, sky)
    records = search.sink.records
    blanked = np.array(search.rfi.impulse_times, dtype=np.int64)
    hits = sum(1 for at, trial, _ in layout if found(records, at, trial))
    fraction = hits / count
    print(f"RFI target, detection: {count} pulses at ideal S/N 15, {nchan} channels, {ndm} trials")
    print(f"  CW in channels {cw_channels}, impulses every 1000 spectra")
    print(f"  excision steps: {excision_steps(plan)}")
    print(f"  plan: {plan_summary(plan)}")
    print(f"  SK flags raised: {counters['RFI_SK_FLAG']}, impulses blanked: {counters['RFI_IMPULSE']}")
    if plan["zerodm"]:
        print("  zero-DM loss is the fraction the RFI note states for the pulse, with the CW channels out of use")
    # Pulses that the stated zero-DM loss alone takes under the threshold
    lost_limit = 1.0 - plan["snr_thr"] / 15.0 if plan["zerodm"] else math.inf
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
    if plan["zerodm"]:
        print(
            f"  pulses whose zero-DM loss exceeds {lost_limit:.2f} (15 x (1 - loss) under the threshold): {lost}, "
            f"missed {missed_lost}; other pulses missed: {count - hits - missed_lost}"
        )
    print(f"  found {hits}/{count} = {fraction:.3f}, target {FOUND_TARGET:.2f}")

    # False candidates over noise and RFI
    rng_noise = np.random.default_rng(seed + 1)
    sky_noise, _ = rfi_sky(nchan, spectra + settle, rng_noise, cw_channels, 1000)
    search_noise, counters_noise, _ = make_search(nchan, ndm, plan, coef, seed + 1)
    probe(search_noise)
    feed(search_noise, sky_noise)
    false = [r for r in search_noise.sink.records if not r.storm and r.count >= settle]
    early = [r for r in search_noise.sink.records if not r.storm and r.count < settle]
    storms = [r for r in search_noise.sink.records if r.storm]
    print(f"RFI target, false candidates: {spectra} spectra after {settle} spectra of settling, threshold 8")
    print(f"  SK flags raised: {counters_noise['RFI_SK_FLAG']}, impulses blanked: {counters_noise['RFI_IMPULSE']}")
    for record in false:
        print(f"  false: spectrum {record.count} DM {record.dm} width {1 << record.width} S/N {record.snr / 256:.2f}")
    print(f"  false candidates {len(false)}, limit {FALSE_LIMIT} (storms {len(storms)}, during settling {len(early)})")
    excision_budget(layout, search, sky, search_noise, sky_noise, P.delay_table(applied), nchan, settle, 15.0)
    stream_passed = fraction >= FOUND_TARGET and len(false) <= FALSE_LIMIT
    print(f"RFI target, stream variant: {'met' if stream_passed else 'missed'}")
    if packet:
        packet_passed = rfi_target_packet(count, spectra, seed)
    else:
        packet_passed = False
        print("RFI target, packet variant: not run")
    print(f"({time.time() - began:.0f} s)")
    passed = stream_passed and packet_passed
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


# RFI TARGET, PACKET VARIANT
PACKET_LOSS = 0.01
PACKET_REORDER = 0.005


def packet_arrivals(n, rng, loss, reorder):
    """Arrival order of n numbered packets: each lost with probability loss, and each
    moved one or two places later with probability reorder."""
    order = list(range(n))
    for number in np.flatnonzero(rng.random(n) < reorder):
        place = order.index(int(number))
        order.insert(min(place + int(rng.integers(1, 3)), n - 1), order.pop(place))
    kept = rng.random(n) >= loss
    return [(position, number) for position, number in enumerate(order) if kept[number]]


def packet_feed(search, sky, rng, period=400, timeout=1000):
    """Send every row of the sky as a frame, with loss and reordering, through the packet front end."""
    from .packet import InputFrame, Link, PacketFrontEnd, build_frame

    link = Link()
    cfg = P.FrontEndConfig(period=period, timeout=timeout, dst_ip=link.dst_ip, dst_port=link.dst_port)
    fe = PacketFrontEnd(sky.nchan, cfg, search.counters)

    # The header never changes, so the frames share one built by scapy.
    template, _ = build_frame(np.zeros(sky.nchan, dtype=np.uint8), 0, sky.nchan, link, {"ident": 0})
    header = template[:50]
    last_beat = -(-len(template) // 8) - 1

    def forward(spectra):
        for spectrum in spectra:
            search.push(spectrum)

    def hold_until(limit):
        while fe.next_deadline() is not None and fe.next_deadline() < limit:
            made = fe.watchdog_fill(search)
            if made is not None:
                forward(made)

    arrivals = packet_arrivals(sky.n, rng, PACKET_LOSS, PACKET_REORDER)
    end = 0
    for ordinal, (position, number) in enumerate(arrivals):
        start = position * period
        end = start + last_beat
        data = header + number.to_bytes(8, "big") + sky.powers(number).tobytes()
        hold_until(end)
        forward(fe.receive(InputFrame(ordinal, data, 0, start, end, start + 7), search))
    hold_until(end + 64 * period)
    return fe, len(arrivals)


def rfi_target_packet(count=100, spectra=50000, seed=11):
    """The RFI target of the packet variant: returns True when both of its figures are met."""
    nchan, ndm = P.BUILDS["test"]
    rng = np.random.default_rng(seed)
    band = Band(1200.0, 1500.0, nchan)
    log2m = 8
    sk_lo, sk_hi = sk_bounds(64.0, 8.0, 1, log2m, 6.0)
    plan = rfi_plan(nchan, ndm, 8.0, log2m, sk_lo, sk_hi)
    coef_f = cold_plasma_coef(band, dm_step_for(band, 1, 200, ndm - 1), 1)
    coef = coef_words(coef_f)
    cw_channels = list(range(3, 32, 4))[:8]
    settle = 1024

    # Detection at ideal S/N 15, the pulses and sky of the stream variant
    layout = place_pulses(rng, count, settle, 384, ndm, list(range(1, 17)))
    sky, _ = rfi_sky(nchan, layout[-1][0] + 64, rng, cw_channels, 1000)
    for at, trial, width in layout:
        delays = np.round(coef_f * trial).astype(np.int64)
        sky.add_pulse(Pulse(at, trial, width, 15.0 / math.sqrt(nchan * width)), delays, 1)
    search, counters, _ = make_search(nchan, ndm, plan, coef, seed)
    _, sent = packet_feed(search, sky, np.random.default_rng(seed + 2))
    records = search.sink.records
    missed = [(at, trial, width) for at, trial, width in layout if not found(records, at, trial)]
    fraction = (count - len(missed)) / count
    print(
        f"RFI target, packet variant: {PACKET_LOSS:.0%} loss and {PACKET_REORDER:.1%} reordering, "
        f"FE_PERIOD 400, FE_TIMEOUT 1000"
    )
    print(
        f"  detection: {sky.n - sent} of {sky.n} packets lost, FE_LATE {counters['FE_LATE']}, "
        f"timeout fills {counters['FE_TIMEOUT_FILL']}, gap fills {counters['FE_GAP_FILL']}, "
        f"PKT_FULL {counters['PKT_FULL']}"
    )
    for at, trial, width in missed:
        print(f"  missed: spectrum {at} trial {trial} width {width}")
    print(f"  found {count - len(missed)}/{count} = {fraction:.3f}, target {FOUND_TARGET:.2f}")

    # False candidates
    sky_noise, _ = rfi_sky(nchan, spectra + settle, np.random.default_rng(seed + 1), cw_channels, 1000)
    search_noise, counters_noise, _ = make_search(nchan, ndm, plan, coef, seed + 1)
    _, sent = packet_feed(search_noise, sky_noise, np.random.default_rng(seed + 3))
    false = [r for r in search_noise.sink.records if not r.storm and r.count >= settle]
    print(
        f"  false candidates: {sky_noise.n - sent} of {sky_noise.n} packets lost, "
        f"FE_LATE {counters_noise['FE_LATE']}, timeout fills {counters_noise['FE_TIMEOUT_FILL']}"
    )
    for record in false:
        print(f"  false: spectrum {record.count} DM {record.dm} width {1 << record.width} S/N {record.snr / 256:.2f}")
    print(f"  false candidates {len(false)}, limit {FALSE_LIMIT}")
    passed = fraction >= FOUND_TARGET and len(false) <= FALSE_LIMIT
    print(f"RFI target, packet variant: {'met' if passed else 'missed'}")
    return passed
