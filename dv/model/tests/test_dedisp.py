import numpy as np
import pytest

from igz_model import params as P
from igz_model.dedisp import Dedisperser, accumulator_trace, sweep_order
from igz_model.norm import Sample


def test_delay_rounds_half_up():
    assert P.delay_of(0x8000, 1) == 1  # 0.5 samples
    assert P.delay_of(0x7FFF, 1) == 0
    assert P.delay_of(0x18000, 1) == 2  # 1.5 samples
    assert P.delay_of(0x10000, 2040) == 2040
    assert P.delay_of(0x4000, 3) == 1  # 0.75
    assert P.delay_of(0x4000, 2) == 1  # 0.5 rounds up
    assert P.delay_of(0x3FFF, 2) == 0


def test_delay_table_matches_formula():
    rng = np.random.default_rng(5)
    coef = rng.integers(0, 1 << 20, size=32)
    plan = _plan(coef, dm0=7, ndm=16)
    table = P.delay_table(plan)
    for trial in range(16):
        for channel in range(32):
            exact = (int(coef[channel]) * (7 + trial) + 32768) // 65536
            assert table[trial, channel] == exact


def test_sweeps_alternate_direction():
    assert list(sweep_order(16, 0)) == list(range(16))
    assert list(sweep_order(16, 1)) == list(range(15, -1, -1))
    assert list(sweep_order(16, 2)) == list(range(16))


@pytest.mark.parametrize("coef,dm0", [(136 << 16, 0), (0x12345, 100), (0, 5)])
def test_accumulator_holds_product_at_every_use(coef, dm0):
    trace = accumulator_trace(coef, dm0, 16, 3)
    assert len(trace) == 48
    trials = [trial for trial, _ in trace]
    assert trials[:16] == list(range(16))
    assert trials[16:32] == list(range(15, -1, -1))
    assert trials[32:] == list(range(16))
    for trial, acc in trace:
        assert acc == coef * (dm0 + trial)


def test_plan_refused_past_deepest_delay():
    counters = P.Counters()
    regs = P.Registers(32, 64)
    regs.write(P.REG_PLAN_NDM, 64, counters)
    for channel in range(32):
        regs.write(P.REG_COEF_BASE + 4 * channel, 0, counters)
    # 2040 at trial 63 is the deepest accepted delay
    regs.write(P.REG_COEF_BASE, (2040 << 16) // 63, counters)
    plan = regs.write(P.REG_CTRL, P.CTRL_APPLY, counters)
    assert plan is not None and plan.max_delay == 2040
    regs.write(P.REG_COEF_BASE, (2041 << 16) // 63 + 1, counters)
    assert regs.write(P.REG_CTRL, P.CTRL_APPLY, counters) is None
    assert regs.status_cause == P.CAUSE_DELAY
    assert counters["PLAN_REFUSED"] == 1


def test_refusal_causes_in_order():
    counters = P.Counters()
    regs = P.Registers(32, 64)
    regs.write(P.REG_PLAN_DECIM, 9, counters)
    regs.write(P.REG_PLAN_NDM, 20, counters)
    assert regs.write(P.REG_CTRL, P.CTRL_APPLY, counters) is None
    assert regs.status_cause == P.CAUSE_DECIM
    regs.write(P.REG_PLAN_DECIM, 1, counters)
    assert regs.write(P.REG_CTRL, P.CTRL_APPLY, counters) is None
    assert regs.status_cause == P.CAUSE_NDM


def _plan(coef, dm0=0, ndm=16):
    counters = P.Counters()
    regs = P.Registers(len(coef), 64)
    regs.coef = np.asarray(coef, dtype=np.int64)
    regs.write(P.REG_PLAN_NDM, ndm, counters)
    regs.write(P.REG_PLAN_DM0, dm0, counters)
    plan = regs.decode()
    plan.max_delay = P.max_delay(plan.coef, dm0, ndm)
    return plan


def test_every_channel_summed_once_at_its_delay():
    rng = np.random.default_rng(9)
    nchan = 32
    coef = rng.integers(0, 6 << 16, size=nchan)
    plan = _plan(coef, dm0=3, ndm=16)
    dd = Dedisperser(nchan, rng)
    history = []
    for t in range(400):
        q = rng.integers(-8, 8, size=nchan)
        history.append(q)
        sample = Sample(t, t, False, False, 0, q, q)
        sweep = dd.push(sample, plan, None)
        if sweep is None or t < 300:
            continue
        base = t - 3
        delays = P.delay_table(plan)
        for trial in range(16):
            for lane in range(4):
                expected = sum(history[base + lane - delays[trial, c]][c] for c in range(nchan))
                assert sweep.dd[trial, lane] == expected
