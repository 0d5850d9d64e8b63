import math
import os
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import params as P
from .beams import CounterSet
from .clus import PlanState
from .frontend import Spectrum
from .gen import plan_registers
from .model import Search
from .norm import PlanGate
from .stimulus import Band, Pulse, coef_words, cold_plasma_coef, dm_step_for
from .targets import (
    FALSE_LIMIT,
    FOUND_TARGET,
    PACKET_LOSS,
    PACKET_REORDER,
    SNR_TARGET,
    excision_steps,
    found,
    packet_arrivals,
    place_pulses,
    plan_summary,
    probe,
    rfi_plan,
    rfi_sky,
    sk_bounds,
    snr_coef,
    snr_plan,
    snr_rows,
    snr_sky,
)

BEAMS = 4
BEAM_PHASE = 100  # cycles between the spectra of two beams with the same number


def make_beam_searches(nchan, ndm_max, plan, coef, seed, beams=BEAMS):
    """The search chains of every beam under one plan, as the four-beam build holds them."""
    counters = CounterSet(beams)
    regs = P.Registers(nchan, ndm_max, beams)
    shared = PlanState()
    gate = PlanGate()
    searches = [
        Search(nchan, ndm_max, counters.beam[beam], seed=seed, keep_hits=True, beam=beam, beams=beams, shared=shared, gate=gate)
        for beam in range(beams)
    ]
    for channel, word in enumerate(coef):
        regs.write(P.REG_COEF_BASE + 4 * channel, int(word), counters)
    for addr, data in plan_registers(plan, nchan):
        regs.write(addr, data, counters)
    applied = regs.write(P.REG_CTRL, P.CTRL_APPLY, counters)
    if applied is None:
        raise RuntimeError(f"plan refused, cause {regs.status_cause}")
    searches[0].apply(applied)
    return searches, counters, applied


def feed_beams(searches, skies, period=400):
    """Every row of every beam's sky, the beams interleaved row by row."""
    for row in range(max(sky.n for sky in skies)):
        for beam, (search, sky) in enumerate(zip(searches, skies)):
            if row < sky.n:
                cycle = row * period + beam * BEAM_PHASE
                search.push(Spectrum(row, sky.powers(row), False, False, cycle, row))


# S/N TARGET
def _snr_chunk(args):
    """Model and ideal S/N of the pulses of one stream of every beam."""
    count, seed, build, ndm, spacing, snr_range, first = args
    nchan, ndm_max = P.BUILDS[build]
    rng = np.random.default_rng(seed)
    plan = snr_plan(ndm)
    coef_f, coef, start = snr_coef(nchan, ndm)
    made = [snr_sky(rng, nchan, count, start, spacing, ndm, first, snr_range, coef_f) for _ in range(BEAMS)]
    searches, _, applied = make_beam_searches(nchan, ndm_max, plan, coef, seed)
    for search in searches:
        probe(search)
    feed_beams(searches, [sky for sky, _ in made])
    out = []
    for beam, (search, (sky, pulses)) in enumerate(zip(searches, made)):
        rows = snr_rows(seed, search, sky, pulses, applied, nchan, ndm, start)
        out += [(beam,) + row for row in rows]
    return out


def snr_target4(count=200, seed=7, build="full4", spacing=384, snr_range=(15.0, 25.0), streams=8, workers=None):
    """The S/N target in every beam of the four-beam build, count pulses per beam."""
    began = time.time()
    nchan, ndm_max = P.BUILDS[build]
    ndm = ndm_max // BEAMS
    per_stream = [count // streams + (1 if k < count % streams else 0) for k in range(streams)]
    firsts = np.cumsum([0] + per_stream[:-1])
    jobs = [(n, seed * 100 + k, build, ndm, spacing, snr_range, int(firsts[k])) for k, n in enumerate(per_stream) if n]
    with ProcessPoolExecutor(max_workers=min(len(jobs), workers or os.cpu_count() or 1)) as pool:
        results = [row for chunk in pool.map(_snr_chunk, jobs) for row in chunk]

    print(
        f"S/N target, four beams: {count} pulses per beam in {len(jobs)} streams, {nchan} channels, "
        f"{ndm} trials per beam, widths 1..16, ideal S/N {snr_range[0]}..{snr_range[1]}, {spacing} samples apart"
    )
    print(f"  plan: {plan_summary(snr_plan(ndm))}, {excision_steps(snr_plan(ndm))}")
    print("beam  pulses  mean ratio  min ratio  under target")
    misses = []
    for beam in range(BEAMS):
        rows = [row for row in results if row[0] == beam]
        ratios = np.array([row[6] / row[5] for row in rows])
        under = [row for row in rows if row[6] / row[5] < SNR_TARGET]
        misses += under
        print(f"{beam:4d}  {len(rows):6d}  {ratios.mean():10.3f}  {ratios.min():9.3f}  {len(under):12d}")
    print(f"pulses under {SNR_TARGET:.2f} of the matched filter: {len(misses)}")
    for beam, stream, at, trial, width, ideal, peak, _ in misses:
        print(
            f"  miss: beam {beam} stream {stream} spectrum {at} trial {trial} width {width} "
            f"ideal {ideal:.2f} model {peak:.2f} ratio {peak / ideal:.3f}"
        )
    print(f"({time.time() - began:.0f} s)")
    passed = not misses
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


# RFI TARGET
def rfi_setup(nchan, ndm):
    band = Band(1200.0, 1500.0, nchan)
    log2m = 8
    sk_lo, sk_hi = sk_bounds(64.0, 8.0, 1, log2m, 6.0)
    plan = rfi_plan(nchan, ndm, 8.0, log2m, sk_lo, sk_hi)
    coef_f = cold_plasma_coef(band, dm_step_for(band, 1, 200, ndm - 1), 1)
    return plan, coef_f, coef_words(coef_f)


def pulse_skies(rng, count, settle, ndm, nchan, coef_f, cw_channels):
    """Sky and pulse layout of every beam for the detection part."""
    out = []
    for _ in range(BEAMS):
        layout = place_pulses(rng, count, settle, 384, ndm, list(range(1, 17)))
        sky, _ = rfi_sky(nchan, layout[-1][0] + 64, rng, cw_channels, 1000)
        for at, trial, width in layout:
            delays = np.round(coef_f * trial).astype(np.int64)
            sky.add_pulse(Pulse(at, trial, width, 15.0 / math.sqrt(nchan * width)), delays, 1)
        out.append((layout, sky))
    return out


def packet_feed_beams(searches, skies, rng, period=400, timeout=1000):
    """Every beam's sky as frames with loss and reordering, the beams interleaved on one input."""
    from .packet import InputFrame, Link, PacketFrontEnd, build_frame

    link = Link()
    cfg = P.FrontEndConfig(period=period, timeout=timeout, dst_ip=link.dst_ip, dst_port=link.dst_port)
    fes = []
    for search in searches:
        fe = PacketFrontEnd(skies[0].nchan, cfg, search.counters)
        fe.full_counters = ("PKT_FULL", "FE_SLOT_DROP")
        fe.service_share = BEAMS
        fes.append(fe)
    template, _ = build_frame(np.zeros(skies[0].nchan, dtype=np.uint8), 0, skies[0].nchan, link, {"ident": 0})
    header = template[:50]
    last_beat = -(-len(template) // 8) - 1

    def hold_until(limit):
        while True:
            due = [(fe.next_deadline(), beam) for beam, fe in enumerate(fes) if fe.next_deadline() is not None]
            due = [item for item in due if item[0] < limit]
            if not due:
                return
            _, beam = min(due)
            made = fes[beam].watchdog_fill(searches[beam])
            for spectrum in made or []:
                searches[beam].push(spectrum)

    frames = []
    for beam, sky in enumerate(skies):
        for position, number in packet_arrivals(sky.n, rng, PACKET_LOSS, PACKET_REORDER):
            frames.append((position * period + beam * BEAM_PHASE, beam, number))
    frames.sort()
    end = 0
    for ordinal, (start, beam, number) in enumerate(frames):
        end = start + last_beat
        data = header + number.to_bytes(8, "big") + skies[beam].powers(number).tobytes()
        hold_until(end)
        frame = InputFrame(ordinal, data, 0, start, end, start + 7)
        for spectrum in fes[beam].receive(frame, searches[beam]):
            searches[beam].push(spectrum)
    hold_until(end + 64 * period)
    return fes, [sum(1 for _, b, _ in frames if b == beam) for beam in range(BEAMS)]


def rfi_report(label, searches, layouts, noise_searches, settle, counters, noise_counters):
    """Per-beam figures of one variant; returns True when every beam meets both."""
    passed = True
    print(f"{label}: beam, pulses found, fraction, false candidates, SK flags, impulses blanked")
    for beam in range(BEAMS):
        records = searches[beam].sink.records
        layout = layouts[beam]
        missed = [(at, trial, width) for at, trial, width in layout if not found(records, at, trial)]
        fraction = (len(layout) - len(missed)) / len(layout)
        false = [r for r in noise_searches[beam].sink.records if not r.storm and r.count >= settle]
        met = fraction >= FOUND_TARGET and len(false) <= FALSE_LIMIT
        passed &= met
        print(
            f"  beam {beam}: found {len(layout) - len(missed)}/{len(layout)} = {fraction:.3f}, "
            f"false {len(false)}, SK flags {counters.beam[beam]['RFI_SK_FLAG']} and "
            f"{noise_counters.beam[beam]['RFI_SK_FLAG']}, impulses {counters.beam[beam]['RFI_IMPULSE']} and "
            f"{noise_counters.beam[beam]['RFI_IMPULSE']}, {'met' if met else 'missed'}"
        )
        for at, trial, width in missed:
            print(f"    missed: beam {beam} spectrum {at} trial {trial} width {width}")
        for record in false:
            print(f"    false: beam {beam} spectrum {record.count} DM {record.dm} S/N {record.snr / 256:.2f}")
    return passed


def rfi_target4(count=100, spectra=50000, seed=11, packet=True):
    """The RFI target in every beam of test4, count pulses and spectra of noise per beam."""
    began = time.time()
    nchan, ndm_max = P.BUILDS["test4"]
    ndm = ndm_max // BEAMS
    plan, coef_f, coef = rfi_setup(nchan, ndm)
    cw_channels = list(range(3, 32, 4))[:8]
    settle = 1024
    print(
        f"RFI target, four beams: {count} pulses at ideal S/N 15 and {spectra} spectra of noise per beam, "
        f"{nchan} channels, {ndm} trials per beam, CW in channels {cw_channels}, impulses every 1000 spectra"
    )
    print(f"  excision steps: {excision_steps(plan)}")
    print(f"  plan: {plan_summary(plan)}")

    variants = ["stream"] + (["packet"] if packet else [])
    passed = {}
    for variant in variants:
        rng = np.random.default_rng(seed)
        made = pulse_skies(rng, count, settle, ndm, nchan, coef_f, cw_channels)
        searches, counters, _ = make_beam_searches(nchan, ndm_max, plan, coef, seed)
        noise_rng = np.random.default_rng(seed + 1)
        noise_skies = [rfi_sky(nchan, spectra + settle, noise_rng, cw_channels, 1000)[0] for _ in range(BEAMS)]
        noise_searches, noise_counters, _ = make_beam_searches(nchan, ndm_max, plan, coef, seed + 1)
        if variant == "stream":
            feed_beams(searches, [sky for _, sky in made])
            feed_beams(noise_searches, noise_skies)
            label = "stream variant"
        else:
            _, sent = packet_feed_beams(searches, [sky for _, sky in made], np.random.default_rng(seed + 2))
            _, noise_sent = packet_feed_beams(noise_searches, noise_skies, np.random.default_rng(seed + 3))
            label = (
                f"packet variant ({PACKET_LOSS:.0%} loss, {PACKET_REORDER:.1%} reordering, "
                f"frames sent per beam {sent} and {noise_sent})"
            )
        passed[variant] = rfi_report(label, searches, [layout for layout, _ in made], noise_searches, settle, counters, noise_counters)
        print(f"RFI target, four beams, {variant} variant: {'met' if passed[variant] else 'missed'}")
    if not packet:
        print("RFI target, four beams, packet variant: not run")
    print(f"({time.time() - began:.0f} s)")
    ok = packet and all(passed.values())
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1
