import json
from fractions import Fraction
from types import SimpleNamespace

import numpy as np
import pytest

from igz_model import params as P
from igz_model.clus import Clusterer, Record
from igz_model.dedisp import Dedisperser
from igz_model.detect import Hit
from igz_model.frontend import Spectrum
from igz_model.gen import example_tier_plan, generate, tier_position
from igz_model.norm import Normalizer, Sample
from igz_model.scr import Scrunch, requantize

SCALE = {1: (181, 8), 2: (1, 1), 3: (181, 9)}


def _round_half_up(value):
    return int(np.floor(value + Fraction(1, 2)))


# TIME-SCRUNCHING
@pytest.mark.parametrize("tier", [1, 2, 3])
def test_requantization_table_follows_the_formula(tier):
    multiplier, shift = SCALE[tier]
    span = 1 << tier
    totals = np.arange(-8 * span, 7 * span + 1)
    got = requantize(totals, tier)
    for total, value in zip(totals, got):
        exact = _round_half_up(Fraction(int(total) * multiplier, 1 << shift))
        assert value == max(-8, min(7, exact))
    # Each step keeps the noise width, a factor close to 2^(-k/2)
    assert abs(multiplier / (1 << shift) - 2 ** (-tier / 2)) < 0.003


def _sample(t, q, count=None, fill=False, restart=False, plan=None):
    return Sample(t, 1000 + t if count is None else count, fill, restart, 1, np.array(q, dtype=np.int64),
                  np.zeros(len(q), dtype=np.int64), plan)


def test_tier_samples_carry_sum_flags_and_last_count():
    plan = SimpleNamespace(tiers=4)
    scr = Scrunch(2)
    rng = np.random.default_rng(3)
    values = rng.integers(-8, 8, size=(16, 2))
    out = []
    for t in range(16):
        fill = t == 5
        restart = t == 9
        q = [0, 0] if fill else values[t]
        out.append(scr.push(_sample(t, q, fill=fill, restart=restart, plan=plan)))
    # Tier 0 first, then every tier that completes, ascending
    assert [[s.tier for s in step] for step in out[:8]] == [[0], [0, 1], [0], [0, 1, 2], [0], [0, 1], [0], [0, 1, 2, 3]]
    q0 = np.where(np.arange(16)[:, None] == 5, 0, values)
    for step in out:
        for sample in step[1:]:
            k, j = sample.tier, sample.t
            covered = range((1 << k) * j, (1 << k) * (j + 1))
            assert list(sample.q) == list(requantize(q0[list(covered)].sum(axis=0), k))
            assert sample.count == 1000 + covered[-1]
            assert sample.fill == (5 in covered)
            assert sample.restart == (9 in covered)
            assert not sample.power.any() and sample.plan is plan


def test_one_tier_plan_passes_tier_zero_alone():
    scr = Scrunch(2)
    plan = SimpleNamespace(tiers=1)
    for t in range(16):
        step = scr.push(_sample(t, [1, 2], plan=plan))
        assert len(step) == 1 and step[0].tier == 0


# PLAN VALIDATION
def _registers(tiers=4, coef=1 << 16):
    counters = P.Counters()
    regs = P.Registers(32, 64, tiers=tiers)
    for channel in range(32):
        regs.write(P.REG_COEF_BASE + 4 * channel, coef, counters)
    return regs, counters


def _tier_plan(regs, counters, ndm, dm0, region, tiers=None, decim=1):
    regs.write(P.REG_PLAN_DECIM, decim, counters)
    regs.write(P.REG_PLAN_NDM, ndm[0], counters)
    regs.write(P.REG_PLAN_DM0, dm0[0], counters)
    regs.write(P.REG_PLAN_TIERS, len(ndm) if tiers is None else tiers, counters)
    regs.write(P.REG_TIER_BASE + P.TIER_REGION, region[0], counters)
    for k in range(1, len(ndm)):
        base = P.REG_TIER_BASE + P.TIER_STRIDE * k
        regs.write(base + P.TIER_NDM, ndm[k], counters)
        regs.write(base + P.TIER_DM0, dm0[k], counters)
        regs.write(base + P.TIER_REGION, region[k], counters)
    return regs.write(P.REG_CTRL, P.CTRL_APPLY, counters)


GOOD = ([16, 16, 16, 16], [0, 8, 12, 14], [256, 256, 512, 1024])


def test_example_plan_lays_the_tiers_out():
    regs, counters = _registers()
    plan = _tier_plan(regs, counters, *GOOD)
    assert plan is not None and plan.tiers == 4
    assert [own.row_base for own in plan.tier] == [0, 16, 32, 48]
    assert [own.word_base for own in plan.tier] == [0, 64, 128, 256]
    assert [own.max_delay for own in plan.tier] == [15, 23, 27, 29]
    assert plan.max_delay == 15
    assert [regs.read_tier(P.REG_TIER_BASE + P.TIER_STRIDE * k + P.TIER_MAX_DELAY) for k in range(4)] == [15, 23, 27, 29]


@pytest.mark.parametrize(
    "change,cause",
    [
        (dict(decim=9), P.CAUSE_DECIM),
        (dict(tiers=5), P.CAUSE_TIERS),
        (dict(tiers=0), P.CAUSE_TIERS),
        (dict(ndm=[16, 24, 16, 16]), P.CAUSE_NDM),
        (dict(ndm=[16, 0, 16, 16]), P.CAUSE_NDM),
        (dict(ndm=[16, 16, 16, 32]), P.CAUSE_ROWS),
        (dict(region=[256, 256, 512, 768]), P.CAUSE_REGION),
        (dict(region=[256, 256, 512, 128]), P.CAUSE_REGION),
        (dict(region=[512, 512, 512, 1024]), P.CAUSE_REGION),
        (dict(region=[256, 256, 512, 16]), P.CAUSE_REGION),
    ],
)
def test_each_cause_refuses_the_plan(change, cause):
    regs, counters = _registers()
    ndm, dm0, region = (change.get(key, value) for key, value in zip(("ndm", "dm0", "region"), GOOD))
    plan = _tier_plan(regs, counters, ndm, dm0, region, tiers=change.get("tiers"), decim=change.get("decim", 1))
    assert plan is None and regs.status_cause == cause


def test_causes_come_in_the_stated_order():
    # Every cause fails at once, and each fix uncovers the next one
    regs, counters = _registers(coef=300 << 16)
    regs.write(P.REG_PLAN_NORM, 0, counters)  # NORM_SHIFT 0
    steps = [
        (dict(decim=0, tiers=6), P.CAUSE_DECIM),
        (dict(tiers=6), P.CAUSE_TIERS),
        (dict(ndm=[16, 8, 48, 16]), P.CAUSE_NDM),
        (dict(ndm=[16, 16, 48, 16]), P.CAUSE_ROWS),
        (dict(), P.CAUSE_REGION),
    ]
    bad_region = [256, 256, 512, 2048]
    for change, cause in steps:
        ndm = change.get("ndm", [16, 16, 16, 16])
        plan = _tier_plan(regs, counters, ndm, GOOD[1], bad_region, tiers=change.get("tiers"), decim=change.get("decim", 1))
        assert plan is None and regs.status_cause == cause
    plan = _tier_plan(regs, counters, GOOD[0], GOOD[1], GOOD[2])
    assert plan is None and regs.status_cause == P.CAUSE_NORM
    regs.write(P.REG_PLAN_NORM, P.PLAN_RESET[P.REG_PLAN_NORM], counters)
    plan = _tier_plan(regs, counters, *GOOD)
    assert plan is None and regs.status_cause == P.CAUSE_DELAY


def test_delay_limit_of_each_tier():
    # Tier k's largest delay + 8 may reach its region and no further
    # with its DM0 far above the others', so that it alone comes to its limit
    for k, limit in enumerate((256, 256, 512, 1024)):
        dm0 = [0, 0, 0, 0]
        dm0[k] = 85
        regs, counters = _registers(coef=0)
        regs.write(P.REG_COEF_BASE, ((limit - 8) << 16) // 100, counters)
        assert _tier_plan(regs, counters, GOOD[0], dm0, GOOD[2]) is not None
        assert regs.tier_max_delay[k] == limit - 8
        regs.write(P.REG_COEF_BASE, ((limit - 7) << 16) // 100 + 1, counters)
        assert _tier_plan(regs, counters, GOOD[0], dm0, GOOD[2]) is None and regs.status_cause == P.CAUSE_DELAY
        assert regs.tier_max_delay[k] == limit - 7


def test_unplanned_tiers_are_not_checked():
    regs, counters = _registers()
    plan = _tier_plan(regs, counters, [32, 24, 0, 0], [0, 16, 0, 0], [1024, 768, 0, 0], tiers=1)
    assert plan is not None and plan.tiers == 1 and len(plan.tier) == 1
    assert plan.tier[0].region == 1024
    assert regs.tier_max_delay == [31, 0, 0, 0]


def test_one_tier_build_has_no_tier_block():
    regs, counters = _registers(tiers=1)
    regs.write(P.REG_PLAN_NDM, 64, counters)
    regs.write(P.REG_PLAN_TIERS, 3, counters)
    plan = regs.write(P.REG_CTRL, P.CTRL_APPLY, counters)
    assert plan.tiers == 1 and plan.tier[0].region == P.DEPTH
    assert regs.read_tier(P.REG_PLAN_TIERS) is None


# PLAN SWITCH
def _spectrum(count):
    return Spectrum(count=count, powers=np.full(4, 64, dtype=np.uint8), fill=False, resync=False, cycle=0, source=count)


def _plan(tiers, decim=1, epoch=0):
    return SimpleNamespace(tiers=tiers, decim=decim, epoch=epoch, norm_gain=8192, norm_shift=6, dead_floor=0,
                           dead_spectra=256)


@pytest.mark.parametrize("old,new,step", [(1, 1, 4), (1, 2, 8), (4, 1, 32), (2, 4, 32), (3, 3, 16)])
def test_switch_waits_for_the_larger_tier_batch(old, new, step):
    norm = Normalizer(4, P.Counters())
    norm.set_pending(_plan(old))
    count = 0
    for _ in range(5):
        norm.push(_spectrum(count))
        count += 1
    norm.set_pending(_plan(new, epoch=1))
    while True:
        sample = norm.push(_spectrum(count))
        count += 1
        if sample.epoch == 1:
            break
    assert sample.t == -(-5 // step) * step


def test_first_plan_starts_at_time_zero():
    norm = Normalizer(4, P.Counters())
    norm.set_pending(_plan(4))
    assert norm.push(_spectrum(0)).t == 0


# DELAY LINES
def test_tier_sweeps_read_their_own_region():
    rng = np.random.default_rng(8)
    coef = rng.integers(0, 40 << 16, size=4)
    tiers = [P.TierPlan(16, 0, 256, 0, 0, 0), P.TierPlan(16, 3, 512, 0, 16, 64)]
    plan = SimpleNamespace(tiers=2, tier=tiers, coef=coef, ndm=16, dm0=0)
    dd = Dedisperser(4, rng, depth=P.DEPTH)
    history = {0: [], 1: []}
    for step in range(600):
        for tier in (0, 1):
            if tier and step % 2 == 0:
                continue
            q = rng.integers(-8, 8, size=4)
            history[tier].append(q)
            j = len(history[tier]) - 1
            sample = Sample(j, 0, False, False, 0, q, np.zeros(4, dtype=np.int64), plan, tier=tier)
            sweep = dd.push(sample, plan, None)
            if sweep is None or j < 600:
                continue
            assert sweep.batch.tier == tier and list(sweep.order) == list(range(16))
            delays = P.delay_table(plan, tier)
            for trial in range(16):
                for lane in range(4):
                    time = sweep.batch.t + lane
                    want = sum(history[tier][time - delays[trial, c]][c] for c in range(4))
                    assert sweep.dd[trial, lane] == want


def test_one_tier_sweeps_stay_serpentine():
    plan = SimpleNamespace(tiers=1, tier=[P.TierPlan(16, 0, 2048)], coef=np.zeros(2, dtype=np.int64), ndm=16, dm0=0)
    dd = Dedisperser(2)
    orders = []
    for t in range(12):
        sweep = dd.push(Sample(t, 0, False, False, 0, np.zeros(2, dtype=np.int64), None, plan), plan, None)
        if sweep is not None:
            orders.append(int(sweep.order[0]))
    assert orders == [0, 15, 0]


# CLUSTERING
def _limits(tiers=4, w=4, dmwin=2, dm0=(0, 8, 12, 14)):
    tier = [P.TierPlan(16, value, 256) for value in dm0[:tiers]]
    return SimpleNamespace(clus_w=w, clus_dmwin=dmwin, span_max=256, storm_hits=64, storm_batches=4, tiers=tiers,
                           tier=tier, ndm=16, dm0=dm0[0])


def _hit(tier, t, dm, snr):
    return Hit(t=t, count=1000 + ((t + 1) << tier) - 1, dm=dm, width=0, snr=snr, fill=False, epoch=1, tier=tier)


def _batch(tier, t):
    return SimpleNamespace(t=t, tier=tier, counts=[1000 + ((t + k) << tier) for k in range(4)], epoch=1)


def _run(clus, plan, events):
    out = []
    for tier, t, hits in events:
        batch = _batch(tier, t)
        clus.batch_start(batch, plan)
        for hit in hits:
            clus.hit(hit)
        out += clus.batch_end(batch, plan)
    return out


def _events(upto, hits):
    """Batches of four tiers in completion order up to decimated sample upto, with the hits given per (tier, t)."""
    events = []
    for time in range(upto):
        for tier in range(4):
            span = 4 << tier
            if (time + 1) % span == 0:
                t = (time + 1) // (1 << tier) - 4
                events.append((tier, t, hits.get((tier, t), [])))
    return events


def test_a_boundary_pulse_is_one_cluster():
    # Tier 0 trials 14, 15 and tier 1 trial 0 (position 16) at the same time
    counters = P.Counters()
    clus = Clusterer(counters)
    plan = _limits()
    hits = {(0, 40): [_hit(0, 41, 14, 3000), _hit(0, 41, 15, 3200)], (1, 20): [_hit(1, 20, 0, 3100)]}
    records = _run(clus, plan, _events(160, hits))
    assert counters["CL_CLUSTERS"] == 1 and counters["CL_TRIGGERS"] == 1
    assert len(records) == 1
    record = records[0]
    assert (record.tier, record.dm, record.dm_lo, record.dm_hi, record.t) == (0, 15, 14, 16, 41)
    # Its positions stay out of reach of tier 2, so it waits on tier 1
    assert clus.fires[0].tier == 1


def test_records_leave_in_time_order_across_tiers():
    counters = P.Counters()
    clus = Clusterer(counters)
    plan = _limits(dmwin=0)
    hits = {
        (3, 124): [_hit(3, 124, 5, 3000)],  # decimated 999
        (0, 1000): [_hit(0, 1000, 3, 3000)],
        (2, 248): [_hit(2, 249, 2, 3000)],  # decimated 999
    }
    records = _run(clus, plan, _events(1200, hits))
    assert [(r.t, r.tier) for r in records] == [(999, 2), (999, 3), (1000, 0)]
    assert [r.count for r in records] == sorted(r.count for r in records)


def test_a_dropped_tier_fires_and_closes_at_the_switch():
    counters = P.Counters()
    clus = Clusterer(counters)
    four = _limits()
    one = _limits(tiers=1)
    one.epoch = 0
    _run(clus, four, _events(1024, {(3, 124): [_hit(3, 126, 5, 3000)]}))
    assert counters["CL_TRIGGERS"] == 0
    batch = SimpleNamespace(t=1024, tier=0, counts=[0] * 4, epoch=0)
    clus.batch_start(batch, one)
    released = clus.batch_end(batch, one)
    assert counters["CL_TRIGGERS"] == 1 and len(released) == 1 and released[0].t == 1015


# RECORDS
def test_tiered_record_layout():
    record = Record(count=0x123456789, dm=0x2AB, width=3, snr=0x1234, size=7, dm_lo=0x1555, dm_hi=0x0AAA, tier=3)
    beat0, beat1 = record.beats()
    assert beat0 >> 61 == 3 and (beat0 >> 48) & 0x3FF == 0x2AB and (beat0 >> 58) & 7 == 3
    assert (beat1 >> 40) & 0x3FF == 0x155 and (beat1 >> 37) & 7 == 5
    assert (beat1 >> 50) & 0x3FF == 0x2AA and (beat1 >> 60) & 7 == 2
    assert beat1 & 0xFFFF == 0x1234 and (beat1 >> 16) & 0xFFFF == 7


def test_positions_are_clipped_and_tier_zero_keeps_the_one_tier_layout():
    beat0, beat1 = Record(count=5, dm=9, width=1, snr=1, size=1, dm_lo=-40, dm_hi=9000, tier=1).beats()
    assert (beat1 >> 40) & 0x3FF == 0 and (beat1 >> 37) & 7 == 0
    assert (beat1 >> 50) & 0x3FF == 0x3FF and (beat1 >> 60) & 7 == 7
    one = Record(count=5, dm=900, width=1, snr=1, size=1, dm_lo=899, dm_hi=1001)
    beat0, beat1 = one.beats()
    assert beat0 >> 61 == 0 and (beat1 >> 37) & 7 == 0 and beat1 >> 60 == 0


def test_example_plan_helper():
    plan, band = example_tier_plan()
    assert plan["tier_ndm"] == [16] * 4 and plan["tier_dm0"] == [0, 8, 12, 14]
    assert plan["tier_region"] == [256, 256, 512, 1024]
    assert tier_position(plan, 2, 3) == 4 * (12 + 3)
    json.dumps(band)


# ONE TIER ON THE TIERED BUILD
def test_one_tier_plan_gives_the_one_tier_results(tmp_path):
    case = {
        "slots": 500,
        "band": {"f_lo": 1200, "f_hi": 1500, "max_delay": 120},
        "plan": {"w": 4},
        "pulses": [{"at": 300, "trial": 20, "width": 2, "amplitude": 3.0}, {"at": 420, "trial": 50, "width": 4, "amplitude": 3.0}],
    }
    generate(dict(case, build="test"), tmp_path / "one")
    generate(dict(case, build="testt"), tmp_path / "tiered")
    for name in ("records.txt", "triggers.txt", "counters.txt", "input.txt"):
        assert (tmp_path / "one" / name).read_text() == (tmp_path / "tiered" / name).read_text()
    assert (tmp_path / "one" / "records.txt").read_text().count("\n") == 2


def test_a_pulse_in_each_tier_is_found_at_its_trial(tmp_path):
    plan, band = example_tier_plan(fill=0.3)
    pulses = [{"time": 600 + 200 * tier, "tier": tier, "trial": 5 + tier, "width": 2 << tier, "snr": 25} for tier in range(4)]
    case = {"build": "testt", "slots": 1400, "seed": 3, "plan": dict(plan, w=4), "band": band, "pulses": pulses}
    builder, meta = generate(case, tmp_path)
    records = builder.result.records
    assert [(r.tier, r.dm, r.width) for r in records] == [(tier, 5 + tier, 1) for tier in range(4)]
    for record, pulse in zip(records, pulses):
        assert record.dm_lo <= tier_position(plan, pulse["tier"], pulse["trial"]) <= record.dm_hi
        assert pulse["time"] - (8 << pulse["tier"]) <= record.t <= pulse["time"] + (2 << pulse["tier"])
    assert meta["triggers"] == 4 and not builder.warnings

    # Each tier is blanked for its largest delay + 16 of its samples and SNR_WARM of its batches
    regs = P.Registers(32, 64, tiers=4)
    for op in builder.regops:
        if op.kind == "W":
            regs.write(op.addr, op.data, P.Counters())
    blanked = sum(-(-(delay + 16) // 4) + 4 for delay in regs.tier_max_delay)
    assert builder.result.counters[P.CNT["SNR_BLANKED"]] == blanked


def test_record_bounds_count_from_the_batch_of_the_first_time(tmp_path):
    plan, band = example_tier_plan(fill=0.3)
    pulses = [{"time": 600 + 200 * tier, "tier": tier, "trial": 5 + tier, "width": 2 << tier, "snr": 25} for tier in range(4)]
    case = {"build": "testt", "slots": 1400, "seed": 3, "plan": dict(plan, w=4), "band": band, "pulses": pulses}
    builder, meta = generate(case, tmp_path)
    lines = [line.split() for line in (tmp_path / "record_bounds.txt").read_text().splitlines()]
    triggers = [line.split() for line in (tmp_path / "triggers.txt").read_text().splitlines()]
    assert len(lines) == len(builder.result.records) == len(triggers) == 4
    ends = builder.ends
    deadlines = []
    for record, (tier, ordinal, bound) in zip(builder.result.records, lines):
        tier, ordinal, bound = int(tier), int(ordinal), int(bound)
        assert tier == record.fire.tier
        # W + 8 periods of the tier from a spectrum that arrived, at DECIM 1
        assert bound == (12 << tier) * builder.period
        batch_end = ((((record.fire.first >> tier) & ~3) + 4) << tier) - 1
        assert builder.result.spectra_out[ordinal].count == batch_end + builder.result.spectra_out[0].count
        deadlines.append(ends[ordinal] + bound)
    assert sorted(deadlines) == sorted(ends[int(o)] + int(b) for o, b in triggers)
