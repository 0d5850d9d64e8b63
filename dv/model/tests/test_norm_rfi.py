import numpy as np

from igz_model import params as P
from igz_model.frontend import Spectrum
from igz_model.norm import Normalizer
from igz_model.rfi import Excision

NCHAN = 32


def plan(epoch=1, **fields):
    counters = P.Counters()
    regs = P.Registers(NCHAN, 64)
    regs.write(P.REG_PLAN_NDM, 16, counters)
    for addr, data in fields.items():
        regs.write(getattr(P, "REG_" + addr), data, counters)
    out = regs.decode()
    out.epoch = epoch
    return out


def spectrum(count, value=64, fill=False, resync=False):
    return Spectrum(count, np.full(NCHAN, value, dtype=np.uint8), fill, resync, 0, count)


def test_idle_spectra_dropped_before_first_plan():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    for count in range(5):
        assert norm.push(spectrum(count)) is None
    assert counters["NORM_IDLE_DROP"] == 5
    norm.set_pending(plan())
    sample = norm.push(spectrum(5))
    assert sample.t == 0 and sample.restart and sample.count == 5


def test_decimation_sums_and_counts_first_spectrum():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    norm.set_pending(plan(PLAN_DECIM=3))
    out = [norm.push(spectrum(10 + k, value=10 + k)) for k in range(6)]
    samples = [s for s in out if s is not None]
    assert [s.count for s in samples] == [10, 13]
    assert list(samples[0].power[:2]) == [33, 33]
    assert counters["NORM_SPECTRA"] == 2


def test_fill_in_group_makes_a_fill_sample():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    norm.set_pending(plan(PLAN_DECIM=2))
    norm.push(spectrum(0))
    sample = norm.push(spectrum(1, fill=True))
    assert sample.fill and not sample.q.any() and not sample.power.any()


def test_plan_switch_waits_for_batch_boundary():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    first = plan()
    norm.set_pending(first)
    for count in range(2):
        norm.push(spectrum(count))
    second = plan(epoch=0, PLAN_DECIM=2)
    norm.set_pending(second)
    epochs = []
    for count in range(2, 8):
        sample = norm.push(spectrum(count))
        if sample is not None:
            epochs.append((sample.t, sample.epoch))
    # t = 2 and 3 finish the batch under the old plan, t = 4 is the first of DECIM 2
    assert epochs == [(2, 1), (3, 1), (4, 0), (5, 0)]


def test_restart_marks_samples_to_end_of_batch():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    norm.set_pending(plan())
    flags = [norm.push(spectrum(count)).restart for count in range(6)]
    assert flags == [True, True, True, True, False, False]
    sample = norm.push(spectrum(6, resync=True))
    assert sample.restart and sample.t == 6
    assert norm.push(spectrum(7)).restart
    assert not norm.push(spectrum(8)).restart


def test_first_two_samples_carry_no_q_and_noise_is_requantized():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    norm.set_pending(plan())
    rng = np.random.default_rng(1)
    qs = []
    for count in range(600):
        powers = np.clip(np.round(rng.normal(64, 8, NCHAN)), 0, 255).astype(np.uint8)
        sample = norm.push(Spectrum(count, powers, False, False, 0, count))
        qs.append(sample.q)
    assert not qs[0].any() and not qs[1].any()
    tail = np.array(qs[200:])
    assert abs(tail.std() - 3.0) < 0.2
    assert abs(tail.mean()) < 0.1


def test_constant_channel_gives_constant_q():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    norm.set_pending(plan())
    rng = np.random.default_rng(5)
    qs = []
    for count in range(1500):
        powers = np.clip(np.round(rng.normal(64, 8, NCHAN)), 0, 255).astype(np.uint8)
        powers[3] = 90
        if count >= 300:
            powers[7] = 64
        sample = norm.push(Spectrum(count, powers, False, False, 0, count))
        qs.append(sample.q.copy())
    assert not norm.dead.any()
    assert norm.var[3] < (1 << 20) and norm.var[7] < (1 << 20)
    tail = np.array(qs[1300:])
    assert (tail[:, 3] == 0).all()
    assert len(set(tail[:, 7])) == 1
    assert tail[:, 0].std() > 2.0


def test_dead_channel_marked_once():
    counters = P.Counters()
    norm = Normalizer(NCHAN, counters)
    norm.set_pending(plan(PLAN_DEAD=8 | 16 << 16))
    rng = np.random.default_rng(2)
    for count in range(300):
        powers = np.clip(np.round(rng.normal(64, 8, NCHAN)), 0, 255).astype(np.uint8)
        if count >= 100:
            powers[7] = 64
        sample = norm.push(Spectrum(count, powers, False, False, 0, count))
    assert counters["NORM_DEAD"] == 1
    assert norm.dead[7] and norm.dead.sum() == 1
    assert sample.q[7] == 0 and sample.power[7] == 0


def test_sk_flags_apply_to_next_block():
    counters = P.Counters()
    rfi = Excision(NCHAN, counters)
    lo, hi = int(1.005 * 4096), int(1.026 * 4096)
    current = plan(PLAN_SK=4 | 1 << 8, PLAN_SK_BOUNDS=lo | hi << 16)
    rng = np.random.default_rng(3)
    from igz_model.norm import Sample

    flagged_at = []
    for t in range(64):
        power = np.round(rng.normal(64, 8, NCHAN)).astype(np.int64)
        power[5] += 40 if (t % 4) < 2 else 0
        q = np.ones(NCHAN, dtype=np.int64)
        out = rfi.push(Sample(t, t, False, t == 0, 1, q, power, current, None), current)
        if out.q[5] == 0:
            flagged_at.append(t)
    # Blocks of 16: the carrier is found at the end of each block and zeroed in the next
    assert flagged_at[0] == 16
    assert counters["RFI_SK_FLAG"] >= 3
