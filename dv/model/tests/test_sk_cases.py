import json
from pathlib import Path

import numpy as np
import pytest

from igz_model import params as P
from igz_model import rfi
from igz_model.gen4 import BeamCaseBuilder
from igz_model.sk_cases import BUILDERS, block_end

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"


def excision_order(builder, monkeypatch):
    """Every spectrum at excision in the model's order, as (beam, t, fill, restart, epoch, block end, M)."""
    log = []
    push = rfi.Excision.push

    def logged(self, sample, plan):
        before = self.block_len
        out = push(self, sample, plan)
        ended = not sample.fill and self.block_len == 0 and before + 1 == 1 << self.plan.sk_log2m
        log.append((self, sample.t, sample.fill, sample.restart, sample.epoch, ended, self.plan.sk_log2m))
        return out

    monkeypatch.setattr(rfi.Excision, "push", logged)
    result = builder.run_model(builder.drain, builder.stall)
    beam_of = {id(search.rfi): beam for beam, search in enumerate(result.searches)}
    return [(beam_of[id(row[0])],) + row[1:] for row in log]


def input_spectra(builder):
    """(beam, counter, idle cycles before the first beat) of every input spectrum."""
    out = []
    first = True
    for idle, tlast, tuser, _ in builder.beats:
        if first:
            out.append(((tuser >> P.BEAM_SHIFT) & 3, tuser & P.COUNT_MASK, idle))
        first = bool(tlast)
    return out


def built(name):
    builder = BeamCaseBuilder(next(make() for make in BUILDERS if make()["name"] == name))
    builder.run()
    assert not builder.warnings
    return builder


def after_block_end(order, beam, t):
    index = next(i for i, row in enumerate(order) if row[:2] == (beam, t))
    assert order[index][5], f"beam {beam} t {t} ends no block"
    return order[index], order[index + 1]


@pytest.mark.parametrize("make", BUILDERS)
def test_the_committed_cases_are_the_builders_output(make):
    case = make()
    assert json.loads((CASES / f"{case['name']}.json").read_text()) == case


def test_the_switching_spectrum_follows_the_block_end_at_once(monkeypatch):
    builder = built("fb_sk_plan_switch")
    order = excision_order(builder, monkeypatch)
    for t in (block_end(15) + 1, block_end(17) + 1):  # beam 0's t is its slot plus one fill
        ending, following = after_block_end(order, 0, t)
        assert following[:2] == (1, t + 1) and following[4] != ending[4]
        assert ending[6] == 4
        spectra = input_spectra(builder)
        index = next(i for i, spectrum in enumerate(spectra) if spectrum[0] == 0 and spectrum[1] == 1000 + t)
        assert spectra[index + 1][0] == 1 and spectra[index + 1][2] == 0
    assert not any(row[3] for row in order if row[1] > 150)


def test_a_beams_next_spectrum_follows_its_own_block_end(monkeypatch):
    order = excision_order(built("fb_sk_bunched"), monkeypatch)
    for beam in (0, 1):
        _, following = after_block_end(order, beam, block_end(12))
        assert following[:2] == (beam, block_end(12) + 1)
    _, following = after_block_end(order, 2, block_end(13))
    assert following[0] == 2 and following[2]
    _, following = after_block_end(order, 3, block_end(15))
    assert following[:2] == (3, block_end(15) + 1)


def test_a_resynchronized_spectrum_follows_another_beams_block_end(monkeypatch):
    order = excision_order(built("fb_sk_resync_pending"), monkeypatch)
    for ending_beam, restarting, t in ((0, 3, block_end(12)), (1, 2, block_end(13))):
        _, following = after_block_end(order, ending_beam, t)
        assert following[0] == restarting and following[3]


def test_a_packed_input_sends_colliding_spectra_with_no_idle_cycle():
    case = BUILDERS[1]()
    spaced = json.loads(json.dumps(case))
    spaced["interleave"]["packed"] = False
    idles = {}
    for name, item in (("packed", case), ("spaced", spaced)):
        builder = BeamCaseBuilder(item)
        builder.build_sky()
        builder.build_schedule()
        builder.build_beats()
        idles[name] = np.array([idle for _, _, idle in input_spectra(builder)])
    assert np.count_nonzero(idles["packed"] == 0) > 3 * 250
    assert not np.any(idles["spaced"] == 0)
