from types import SimpleNamespace

import numpy as np
import pytest

from igz_model.dedisp import Batch, Sweep
from igz_model import params as P
from igz_model.detect import Detector, boxcars, reciprocal, snr_of
from igz_model.params import Counters
from igz_model.norm import RSQRT, dither, msb, requantize, round_s
from igz_model.rfi import RECIP, zero_dm_mean


def test_boxcars_end_at_newest_sample():
    history = np.arange(1, 16, dtype=np.int64)[None, :]  # times t-15 .. t-1
    new = np.array([[100, 200, 300, 400]], dtype=np.int64)
    box = boxcars(history, new)
    series = list(range(1, 16)) + [100, 200, 300, 400]
    for lane in range(4):
        for code in range(5):
            width = 1 << code
            end = 15 + lane
            assert box[0, lane, code] == sum(series[end - width + 1 : end + 1])


def test_boxcar_of_single_spike():
    history = np.zeros((1, 15), dtype=np.int64)
    new = np.array([[0, 10, 0, 0]], dtype=np.int64)
    box = boxcars(history, new)
    assert list(box[0, 0]) == [0, 0, 0, 0, 0]
    assert list(box[0, 1]) == [10, 10, 10, 10, 10]
    assert list(box[0, 2]) == [0, 10, 10, 10, 10]
    assert list(box[0, 3]) == [0, 0, 10, 10, 10]


def test_snr_is_diff_over_dev():
    rng = np.random.default_rng(3)
    dev = rng.integers(1, 1 << 22, size=2000)
    diff = rng.integers(1, 1 << 22, size=2000)
    recip, shift = reciprocal(dev)
    assert np.all(recip <= 65535)
    snr = snr_of(diff, recip, shift)
    ideal = np.minimum(65535, diff / dev * 256)
    assert np.all(np.abs(snr - ideal) <= 1 + ideal / 2**14)


def test_reciprocal_exponent_and_zero():
    recip, shift = reciprocal(np.array([0, 1, 2, 3, (1 << 21), (1 << 22) - 1]))
    assert list(shift) == [0, 0, 1, 1, 21, 21]
    assert recip[0] == 65535 and recip[1] == 65535  # 2^37 / 2^21 saturates
    assert recip[2] == 65535
    assert recip[3] == (1 << 37) // (3 << 20)


def test_rsqrt_table_range():
    assert RSQRT.min() == 32800
    assert RSQRT.max() == 65408
    assert RSQRT.size == 256


def test_msb():
    values = np.array([0, 1, 2, 3, 255, 256, (1 << 41) + 5])
    assert list(msb(values)) == [0, 0, 1, 1, 7, 8, 41]


def test_requantize_tracks_gain_over_sigma():
    rng = np.random.default_rng(4)
    mean_real = rng.uniform(20, 1500, size=4000)
    sigma = rng.uniform(2, 60, size=4000)
    power = np.round(mean_real + rng.normal(0, 1, size=4000) * sigma).astype(np.int64)
    mean = np.round(mean_real * 65536).astype(np.int64)
    var = np.round(sigma**2 * 2**20).astype(np.int64)
    qr = requantize(power, mean, var, 3 << 12, 5)
    dithered = power - mean / 65536 + (dither(5, 4000) - 7.5) / 16
    ideal = 3.0 * dithered / sigma
    assert np.max(np.abs(qr - ideal)) <= 0.51 + 0.01 * np.max(np.abs(ideal))


def test_dither_covers_every_value():
    assert sorted(dither(3, 16)) == list(range(16))
    assert sorted(int(dither(t, 40)[37]) for t in range(100, 116)) == list(range(16))


def test_round_s():
    assert round_s(np.int64(5), 0) == 5
    assert round_s(np.int64(5), 1) == 3
    assert round_s(np.int64(-5), 1) == -2
    assert round_s(np.int64(-6), 2) == -1


def test_zero_dm_table_and_mean():
    assert RECIP[0] == 0 and RECIP[1] == 65536 and RECIP[3] == 21845 and RECIP[256] == 256
    assert zero_dm_mean(1, 2) == 8  # half a sample in 1/16 units
    assert zero_dm_mean(-1, 2) == -8
    assert zero_dm_mean(7 * 32, 32) == 112
    assert zero_dm_mean(-8 * 32, 32) == -128
    assert zero_dm_mean(5, 0) == 0
    for total in range(-60, 60):
        for count in (3, 7, 13, 32):
            assert abs(zero_dm_mean(total, count) - 16 * total / count) <= 0.5 + 1e-9 + abs(total) / 2**12


# GROUP UPDATE
ROOTS = (16384, 23170, 32768, 46341, 65536)


def _plan(rate=10, floor=1):
    return SimpleNamespace(snr_thr=8 << 8, snr_rate=rate, snr_floor=floor)


def _round(value):
    return (value + 512) >> 10


def _reference_update(age, run, mean_x, dev_x, values, rate=10, floor=1):
    """One group update, scalar, as the detection note writes it."""
    m = 0 if age == 0 else _round(mean_x)
    d = _round(dev_x)
    restart = age >= 2 and d < floor * 64
    ready = age >= 2 and not restart
    if ready:
        substitute = (d * 13073 + (1 << 13)) >> 14
        kept = [v for v in values if abs(v) <= 2 * d]
        total = sum(kept)
        magnitude = sum(abs(v) for v in kept) + substitute * (len(values) - len(kept))
        scale = 22561
    else:
        total = sum(values)
        magnitude = sum(abs(v) for v in values)
        scale = 20534
    gmean_x = m * 1024 + total * 16
    gdev_x = min(((1 << 22) - 1) * 1024, (magnitude * scale + 512) >> 10)
    cap = 1 << rate
    new_age = 1 if restart else min(cap, age + 1)
    if not ready:
        return gmean_x, gdev_x, new_age, 0
    far = sum(1 for v in values if v > min((1 << 23) - 1, 3 * d))
    if age >= 8 and 1 <= far <= 32 and run != 3:
        return mean_x, dev_x, new_age, run + 1
    r = min(rate, age.bit_length() - 1)
    half = 1 << (r - 1)
    return mean_x + ((gmean_x - mean_x + half) >> r), dev_x + ((gdev_x - dev_x + half) >> r), new_age, 0


def _detector(groups, age, mean_x, dev_x, run=0):
    det = Detector(groups * 16, Counters())
    det.age[:] = age
    det.mean_x[:] = mean_x
    det.dev_x[:] = dev_x
    det.held_run[:] = run
    return det


def _state(det, group=0):
    return int(det.mean_x[group]), int(det.dev_x[group]), int(det.age[group]), int(det.held_run[group])


def _noise(dev, groups=1, seed=0, scale=1.0):
    """Width-1 values of Gaussian noise of the given Q.6 deviation, [groups, 64]."""
    rng = np.random.default_rng(seed)
    return np.round(rng.normal(0.0, dev * scale, size=(groups, 64))).astype(np.int64)


def test_group_update_matches_notes():
    rng = np.random.default_rng(5)
    ages = np.array([0, 1, 2, 3, 4, 7, 8, 15, 16, 511, 512, 1023, 1024] * 8)
    groups = ages.size
    dev_x = rng.integers(0, 5000 << 10, size=groups)
    dev_x[::7] = rng.integers(0, 64 << 10, size=dev_x[::7].size)  # under the floor of 1
    mean_x = rng.integers(-(3000 << 10), 3000 << 10, size=groups)
    run = rng.integers(0, 4, size=groups)
    det = _detector(groups, ages, mean_x, dev_x, run)
    values = rng.integers(-12000, 12000, size=(groups, 64))
    values[:, :4] = np.where(rng.random((groups, 1)) < 0.5, 40000, values[:, :4])
    det._update(values, groups, _plan())
    kinds = set()
    for group in range(groups):
        args = (int(ages[group]), int(run[group]), int(mean_x[group]), int(dev_x[group]))
        expect = _reference_update(*args, [int(v) for v in values[group]])
        assert _state(det, group) == expect
        kinds.add((expect[0] == mean_x[group], expect[3]))
    assert (True, 1) in kinds or (True, 2) in kinds or (True, 3) in kinds


def test_widths_derived_from_width_one():
    mean_x = np.array([-1234567, 9876543, 0])
    dev_x = np.array([3000 << 10, (3000 << 10) + 511, 1 << 31])
    det = _detector(3, [5, 5, 0], mean_x, dev_x)
    ref, dev = det.entries(3)
    for group in range(3):
        m = _round(int(mean_x[group]))
        d = _round(int(dev_x[group]))
        for code in range(5):
            assert ref[group, code] == (0 if group == 2 else m << code)
            assert dev[group, code] == min((1 << 22) - 1, (d * ROOTS[code] + (1 << 13)) >> 14)
    assert list(dev[0, [0, 2, 4]]) == [3000, 6000, 12000]


def test_settled_group_with_a_pulse_holds_three_sweeps_then_updates():
    det = _detector(1, 1024, 0, 640 << 10)
    values = _noise(640, seed=1, scale=0.5)
    values[0, :5] = 4 * 640  # above three deviations, one-sided
    states = []
    for _ in range(5):
        det._update(values, 1, _plan())
        states.append(_state(det))
    assert [s[3] for s in states] == [1, 2, 3, 0, 1]
    assert states[0][:2] == states[2][:2] == (0, 640 << 10)
    assert states[3][:2] != (0, 640 << 10)
    assert all(s[2] == 1024 for s in states)


def test_low_values_do_not_hold():
    det = _detector(1, 1024, 0, 640 << 10)
    values = _noise(640, seed=2, scale=0.5)
    values[0, :5] = -4 * 640
    det._update(values, 1, _plan())
    assert det.held_run[0] == 0 and det.dev_x[0] != 640 << 10


@pytest.mark.parametrize("over", [0, 33, 64])
def test_group_without_a_pulse_or_mostly_over_is_updated(over):
    det = _detector(1, 1024, 0, 640 << 10, run=2)
    values = _noise(640, seed=over, scale=0.5)
    values[0, :over] = 4 * 640
    det._update(values, 1, _plan())
    assert _state(det) == _reference_update(1024, 2, 0, 640 << 10, [int(v) for v in values[0]])
    assert det.held_run[0] == 0


@pytest.mark.parametrize("age", [2, 5, 7])
def test_no_hold_before_the_eighth_update(age):
    det = _detector(1, age, 0, 640 << 10)
    values = _noise(640, seed=3, scale=0.5)
    values[0, :5] = 4 * 640
    det._update(values, 1, _plan())
    assert det.held_run[0] == 0
    assert det.age[0] == age + 1
    assert _state(det) == _reference_update(age, 0, 0, 640 << 10, [int(v) for v in values[0]])


def test_far_values_are_censored_and_replaced():
    dev = 640
    det = _detector(1, 64, 0, dev << 10)
    values = np.zeros((1, 64), dtype=np.int64)
    values[0, 0] = 2 * dev  # at the censor level, kept
    values[0, 1] = -2 * dev - 1  # beyond it on the low side
    values[0, 2] = -100 * dev  # below, so the one-sided hold stays off
    det._update(values, 1, _plan())
    substitute = (dev * 13073 + (1 << 13)) >> 14
    gmean_x = 2 * dev * 16
    gdev_x = ((2 * dev + 2 * substitute) * 22561 + 512) >> 10
    assert det.mean_x[0] == (gmean_x + 32) >> 6
    assert det.dev_x[0] == (dev << 10) + ((gdev_x - (dev << 10) + 32) >> 6)


def test_young_groups_are_not_censored():
    for age in (0, 1):
        det = _detector(1, age, 0, 640 << 10)
        values = np.zeros((1, 64), dtype=np.int64)
        values[0, 0] = 64 * 6400
        det._update(values, 1, _plan())
        assert det.mean_x[0] == 6400 << 10
        assert det.dev_x[0] == (64 * 6400 * 20534 + 512) >> 10
        assert det.age[0] == age + 1


def test_deviation_under_floor_restarts_the_group():
    det = _detector(1, 1024, 5 << 10, 63 << 10, run=2)
    values = _noise(700, seed=4)
    det._update(values, 1, _plan(floor=1))
    assert _state(det) == _reference_update(1024, 2, 5 << 10, 63 << 10, [int(v) for v in values[0]], floor=1)
    assert det.age[0] == 1 and det.held_run[0] == 0
    assert det.mean_x[0] == (5 << 10) + int(values.sum()) * 16


def test_zero_deviation_recovers():
    det = _detector(1, 0, 0, 0)
    zeros = np.zeros((1, 64), dtype=np.int64)
    det._update(zeros, 1, _plan())
    det._update(zeros, 1, _plan())
    assert det.age[0] == 2 and det.dev_x[0] == 0
    for sweep in range(4):
        det._update(_noise(700, seed=sweep), 1, _plan())
    assert 0.6 < det.dev_x[0] / (700 << 10) < 1.4


@pytest.mark.parametrize("step", [1.155, 0.866])
def test_settled_deviation_follows_a_small_step(step):
    groups = 64
    det = _detector(groups, 1024, 0, 731 << 10)
    rng = np.random.default_rng(6)
    for _ in range(6000):
        values = np.round(rng.normal(0.0, 731 * step, size=(groups, 64))).astype(np.int64)
        det._update(values, groups, _plan())
    ratio = np.median(det.dev_x) / (731 * step * 1024)
    assert 0.97 < ratio < 1.03


def test_pulse_feeds_no_more_than_its_share():
    dev = 6400
    det = _detector(1, 1024, 0, dev << 10)
    det._update(np.full((1, 64), 1000 * dev, dtype=np.int64), 1, _plan())
    assert dev << 10 < det.dev_x[0] < (dev << 10) * 1.01


def test_rate_caps_the_age():
    for rate in (6, 10):
        det = _detector(1, (1 << rate) - 1, 0, 640 << 10)
        for _ in range(3):
            det._update(_noise(640, seed=rate), 1, _plan(rate=rate))
        assert det.age[0] == 1 << rate


def test_hold_ignores_floor_and_blanking():
    plan = SimpleNamespace(ndm=16, max_delay=100, snr_warm=8, snr_thr=8 << 8, snr_floor=1, snr_rate=10)
    det = _detector(1, 1024, 0, 640 << 10)
    det.epoch, det.plan, det.t0 = 0, plan, 0
    det.history[:] = 0
    dd = np.zeros((16, 4), dtype=np.int64)
    dd[5, 0] = 400  # 40 deviations at width 1
    batch = Batch(t=8, counts=[8, 9, 10, 11], fills=[False] * 4, epoch=0, restart=False)
    hits, blanked = det.sweep(Sweep(batch=batch, order=np.arange(16), dd=dd), plan)
    assert blanked and hits == []
    assert _state(det) == (0, 640 << 10, 1024, 1)


def test_new_epoch_restarts_statistics_whatever_the_rate():
    plan = SimpleNamespace(ndm=16, max_delay=100, snr_warm=8, snr_thr=8 << 8, snr_floor=1, snr_rate=6)
    det = _detector(1, 1024, 0, 640 << 10, run=3)
    det.epoch, det.plan, det.t0 = 0, SimpleNamespace(), 0
    batch = Batch(t=8, counts=[8, 9, 10, 11], fills=[False] * 4, epoch=1, restart=False)
    det.sweep(Sweep(batch=batch, order=np.arange(16), dd=np.zeros((16, 4), dtype=np.int64)), plan)
    assert det.age[0] == 1 and det.held_run[0] == 0


def test_hit_scored_against_derived_width():
    plan = SimpleNamespace(ndm=16, max_delay=0, snr_warm=0, snr_thr=8 << 8, snr_floor=1, snr_rate=10)
    det = _detector(1, 1024, 0, 640 << 10)
    det.epoch, det.plan, det.t0, det.phase = 0, plan, 0, 2
    det.history[:] = 0
    det.history[3, -3:] = 50  # a width-4 pulse of 200 units, 10 units of width-1 deviation
    dd = np.zeros((16, 4), dtype=np.int64)
    dd[3, 0] = 50
    batch = Batch(t=8, counts=[8, 9, 10, 11], fills=[False] * 4, epoch=0, restart=False)
    hits, _ = det.sweep(Sweep(batch=batch, order=np.arange(16), dd=dd), plan)
    best = max(hits, key=lambda hit: hit.snr)
    assert best.dm == 3 and best.width == 2
    assert best.snr == snr_of(200 * 64, *reciprocal(np.int64(1280)))


# PLAN FIELD
def _apply(rate):
    counters = Counters()
    regs = P.Registers(32, 64)
    regs.write(P.REG_PLAN_NDM, 16, counters)
    regs.write(P.REG_PLAN_SNR, 0x0004_0800 | rate << 24, counters)
    return regs, regs.write(P.REG_CTRL, P.CTRL_APPLY, counters)


def test_snr_rate_reset_and_range():
    assert P.PLAN_RESET[P.REG_PLAN_SNR] >> 24 == 6
    for rate in range(16):
        regs, plan = _apply(rate)
        if 6 <= rate <= 10:
            assert plan is not None and plan.snr_rate == rate
        else:
            assert plan is None and regs.status_cause == P.CAUSE_RATE == 7
