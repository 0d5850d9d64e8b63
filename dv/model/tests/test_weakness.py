import numpy as np

from igz_model.stimulus import Sky
from igz_model.targets import DetectorProbe, feed, make_search
from igz_model.weakness import SETTLE, deviation_ratios, rfi_setup


def test_derived_deviation_matches_white_noise():
    nchan, ndm, plan, coef = rfi_setup(sk=False)
    sky = Sky(nchan, SETTLE + 3000, 64.0, 8.0, np.random.default_rng(5))
    search, _, _ = make_search(nchan, ndm, plan, coef, 5)
    search.det = DetectorProbe(search.det)
    feed(search, sky)
    ratios = deviation_ratios(search.det, sky.n, ndm, SETTLE)
    assert ratios.shape == (4, 5)
    assert np.all(np.abs(ratios - 1.0) < 0.1), ratios
