from types import SimpleNamespace

import numpy as np
import pytest

from igz_model.dedisp import Batch, Sweep
from igz_model.detect import Detector, boxcars, reciprocal, snr_of
from igz_model.params import Counters
from igz_model.norm import RSQRT, msb, requantize, round_s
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
    qr = requantize(power, mean, var, 3 << 12)
    ideal = 3.0 * (power - mean / 65536) / sigma
    assert np.max(np.abs(qr - ideal)) <= 0.51 + 0.01 * np.max(np.abs(ideal))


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
class _Plan:
    snr_thr = 8 << 8


def _reference_update(age, mean, dev, thr, values):
    """One entry of the group update, scalar, as the notes write it."""
    ref = 0 if age == 0 else mean
    lim = min((1 << 23) - 1, 3 * dev)
    clipped = [max(-lim, min(v, lim)) if age >= 2 else v for v in values]
    gmean = ref + ((sum(clipped) + 32) >> 6)
    gmad = (sum(abs(c) for c in clipped) + 32) >> 6
    gdev = min((1 << 22) - 1, (gmad * 20534 + (1 << 13)) >> 14)
    over = sum(1 for v in values if v > thr)
    if age < 2:
        return gmean, gdev
    if 1 <= over <= 32:
        return mean, dev
    r = min(6, age.bit_length() - 1)
    half = 1 << (r - 1)
    return mean + ((gmean - mean + half) >> r), dev + ((gdev - dev + half) >> r)


def _detector(groups, age, mean, dev):
    det = Detector(groups * 16, Counters())
    det.age[:] = age
    det.mean[:] = mean
    det.dev[:] = dev
    det.thr[:] = np.minimum((1 << 23) - 1, (_Plan.snr_thr * det.dev + 128) >> 8)
    det.recip[:], det.shift[:] = reciprocal(det.dev)
    return det


def _group_values(dev, over, level=0):
    """Noise within one deviation, with the first over values far above threshold."""
    rng = np.random.default_rng(over)
    diff = rng.integers(-dev, dev + 1, size=(1, 16, 4, 5)) + level
    diff.reshape(1, 64, 5)[0, :over, :] = 20 * dev
    return diff


def _entry(det, width=0):
    fields = (det.mean, det.dev, det.thr, det.recip, det.shift)
    return tuple(int(field[0, width]) for field in fields)


def test_group_update_matches_notes_at_every_age():
    rng = np.random.default_rng(5)
    ages = np.array([0, 1, 2, 3, 4, 7, 8, 15, 16, 31, 32, 63, 64] * 4)
    groups = ages.size
    mean = rng.integers(-3000, 3000, size=(groups, 5))
    dev = rng.integers(0, 5000, size=(groups, 5))
    det = _detector(groups, ages, mean, dev)
    thr = det.thr.copy()
    diff = rng.integers(-40000, 40000, size=(groups, 16, 4, 5))
    det._update(diff, groups, _Plan)
    held = 0
    for group in range(groups):
        for width in range(5):
            values = [int(v) for v in diff[group, :, :, width].reshape(-1)]
            old = (int(mean[group, width]), int(dev[group, width]))
            expect = _reference_update(int(ages[group]), *old, int(thr[group, width]), values)
            assert (det.mean[group, width], det.dev[group, width]) == expect
            held += ages[group] >= 2 and 1 <= sum(v > thr[group, width] for v in values) <= 32
    assert 0 < held < groups * 5
    assert list(det.age) == [min(64, a + 1) for a in ages]


@pytest.mark.parametrize("age", [2, 3, 64])
@pytest.mark.parametrize("over", [1, 17, 32])
def test_group_with_a_pulse_keeps_its_entry(age, over):
    det = _detector(1, age, 300, 640)
    det.recip[:] = 12345  # not the reciprocal of dev, so a rewrite would show
    det.shift[:] = 3
    before = [_entry(det, width) for width in range(5)]
    det._update(_group_values(640, over), 1, _Plan)
    assert [_entry(det, width) for width in range(5)] == before
    assert det.age[0] == min(64, age + 1)


@pytest.mark.parametrize("over", [0, 33, 64])
def test_group_without_a_pulse_or_mostly_over_is_updated(over):
    det = _detector(1, 64, 0, 640)
    thr = int(det.thr[0, 0])
    diff = _group_values(640, over)
    det._update(diff, 1, _Plan)
    values = [int(v) for v in diff[0, :, :, 0].reshape(-1)]
    assert (det.mean[0, 0], det.dev[0, 0]) == _reference_update(64, 0, 640, thr, values)
    assert det.thr[0, 0] == (_Plan.snr_thr * det.dev[0, 0] + 128) >> 8
    assert (det.recip[0, 0], det.shift[0, 0]) == tuple(int(x) for x in reciprocal(det.dev[0, 0]))
    if over:
        assert det.dev[0, 0] > 640


@pytest.mark.parametrize("age", [0, 1])
@pytest.mark.parametrize("over", [1, 32])
def test_young_group_is_updated_with_a_pulse(age, over):
    det = _detector(1, age, 0, 640)
    thr = int(det.thr[0, 0])
    diff = _group_values(640, over)
    det._update(diff, 1, _Plan)
    values = [int(v) for v in diff[0, :, :, 0].reshape(-1)]
    assert (det.mean[0, 0], det.dev[0, 0]) == _reference_update(age, 0, 640, thr, values)
    assert det.dev[0, 0] > 640
    assert det.age[0] == age + 1


def test_hold_is_decided_per_width():
    det = _detector(1, 64, 0, 640)
    diff = _group_values(640, 0)
    diff[0, 0, 0, 1] = 20 * 640
    before = _entry(det, 1)
    det._update(diff, 1, _Plan)
    assert _entry(det, 1) == before
    assert det.dev[0, 0] != 640 and det.dev[0, 4] != 640


def test_hold_ignores_floor_and_blanking():
    plan = SimpleNamespace(ndm=16, max_delay=100, snr_warm=8, snr_thr=_Plan.snr_thr, snr_floor=255)
    det = _detector(1, 10, 0, 640)
    det.epoch, det.plan, det.t0 = 0, plan, 0
    det.history[:] = 0
    before = [_entry(det, width) for width in range(5)]
    dd = np.zeros((16, 4), dtype=np.int64)
    dd[5, 0] = 400  # 40 deviations at width 1
    batch = Batch(t=8, counts=[8, 9, 10, 11], fills=[False] * 4, epoch=0, restart=False)
    hits, blanked = det.sweep(Sweep(batch=batch, order=np.arange(16), dd=dd), plan)
    assert blanked and hits == []
    assert [_entry(det, width) for width in range(5)] == before
    assert det.age[0] == 11


def test_update_clips_at_three_deviations_both_ways():
    dev = 640  # ten units
    det = _detector(1, 64, 0, dev)
    diff = np.zeros((1, 16, 4, 5), dtype=np.int64)
    diff[0, 0, 0, :] = 6 * dev  # above the clip, under the threshold
    diff[0, 1, 0, :] = -100 * dev  # a deep dip
    det._update(diff, 1, _Plan)
    gmad = (2 * 3 * dev + 32) >> 6
    gdev = (gmad * 20534 + (1 << 13)) >> 14
    assert det.mean[0, 0] == 0
    assert det.dev[0, 0] == dev + ((gdev - dev + 32) >> 6)


def test_update_before_age_two_is_not_clipped():
    det = _detector(1, 1, 0, 640)
    diff = np.zeros((1, 16, 4, 5), dtype=np.int64)
    diff[0, 0, 0, :] = 64 * 6400
    det._update(diff, 1, _Plan)
    assert det.mean[0, 0] == 6400


def test_level_step_raises_settled_deviation_by_under_five_percent():
    dev = 6400
    det = _detector(1, 64, 0, dev)
    det._update(np.full((1, 16, 4, 5), 1000 * dev, dtype=np.int64), 1, _Plan)
    assert dev < det.dev[0, 0] < dev * 1.05
