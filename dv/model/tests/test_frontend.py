import numpy as np

from igz_model import params as P
from igz_model.frontend import InputSpectrum, StreamFrontEnd

NCHAN = 32


def spectrum(ordinal, count, end, beats=4):
    return InputSpectrum(ordinal, count & P.COUNT_MASK, beats, np.zeros(NCHAN, np.uint8), end - beats + 1, end)


def front_end(gap_fill_max=8, resync_run=1, period=0, timeout=0):
    counters = P.Counters()
    cfg = P.FrontEndConfig(gap_fill_max=gap_fill_max, resync_run=resync_run, period=period, timeout=timeout)
    return StreamFrontEnd(NCHAN, cfg, counters), counters


def feed(fe, counts):
    out = []
    for index, count in enumerate(counts):
        out.append([(s.count, s.fill, s.resync) for s in fe.receive(spectrum(index, count, 100 * index + 3))])
    return out


def test_in_sequence_and_late():
    fe, counters = front_end()
    out = feed(fe, [50, 51, 52, 51, 44, 43, 53])
    assert out[:3] == [[(50, False, False)], [(51, False, False)], [(52, False, False)]]
    assert out[3] == [] and out[4] == []  # 51 is late, 44 is N - 9
    assert counters["FE_LATE"] == 1
    assert counters["FE_STRAY"] == 2  # 44 and 43 are more than 8 behind
    assert out[6] == [(53, False, False)]
    assert counters["FE_SPECTRA"] == 4


def test_late_window_is_eight():
    fe, counters = front_end()
    feed(fe, [100])
    for count in range(93, 101):
        assert fe.receive(spectrum(1, count, 1000)) == []
    assert counters["FE_LATE"] == 8
    assert counters["FE_STRAY"] == 0


def test_gap_fills_up_to_limit():
    fe, counters = front_end(gap_fill_max=8)
    out = feed(fe, [10, 12, 21])
    assert out[1] == [(11, True, False), (12, False, False)]
    assert out[2] == [(c, True, False) for c in range(13, 21)] + [(21, False, False)]
    assert counters["FE_GAP_FILL"] == 9
    out = feed(fe, [31])  # one past GAP_FILL_MAX
    assert out == [[]]
    assert counters["FE_STRAY"] == 1


def test_gap_fill_max_register_limits_fills():
    fe, counters = front_end(gap_fill_max=2)
    out = feed(fe, [10, 13, 17])
    assert out[1] == [(11, True, False), (12, True, False), (13, False, False)]
    assert out[2] == []


def test_restart_resynchronizes_after_one_spectrum():
    fe, counters = front_end()
    out = feed(fe, [5000, 5001, 0, 1, 2])
    assert out[2] == []
    assert out[3] == [(1, False, True)]
    assert out[4] == [(2, False, False)]
    assert counters["FE_RESYNC"] == 1
    assert counters["FE_STRAY"] == 1
    assert counters["FE_SPECTRA"] == 4


def test_lone_stray_never_moves_expected():
    fe, counters = front_end()
    out = feed(fe, [7, 8, 8 + (1 << 40), 10, 11, 100, 12])
    assert out[2] == []
    assert out[3] == [(9, True, False), (10, False, False)]
    assert out[5] == []
    assert out[6] == [(12, False, False)]
    assert counters["FE_RESYNC"] == 0
    assert counters["FE_STRAY"] == 2


def test_resync_run_of_two():
    fe, counters = front_end(resync_run=2)
    out = feed(fe, [1, 2, 900, 901, 902, 903])
    assert out[2:4] == [[], []]
    assert out[4] == [(902, False, True)]
    assert counters["FE_STRAY"] == 2


def test_counter_wraps_modulo_2_48():
    fe, counters = front_end()
    top = (1 << 48) - 1
    out = feed(fe, [top - 1, top, 0, 2])
    assert out[2] == [(0, False, False)]
    assert out[3] == [(1, True, False), (2, False, False)]


def test_short_and_long_are_dropped():
    fe, counters = front_end()
    assert fe.receive(spectrum(0, 5, 10, beats=3)) == []
    assert fe.receive(spectrum(1, 5, 20, beats=5)) == []
    assert counters["FE_SHORT"] == 1 and counters["FE_LONG"] == 1
    assert fe.expected is None


def test_watchdog_deadline_and_rate():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    # Due at 1004 + 400, fill when not accepted by due + timeout
    assert fe.next_deadline() == 1504
    fill = fe.watchdog_fill(None)
    assert (fill.count, fill.fill, fill.cycle) == (11, True, 1504)
    assert fe.next_deadline() == 1904
    assert counters["FE_TIMEOUT_FILL"] == 1
    # The original of 11 is now late, and it restarts the interval
    assert fe.receive(spectrum(1, 11, 1600)) == []
    assert counters["FE_LATE"] == 1
    assert fe.next_deadline() == 1601 + 500


def test_spectrum_ending_at_deadline_is_accepted():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    deadline = fe.next_deadline()
    assert fe.receive(spectrum(1, 11, deadline)) != []
    assert fe.next_deadline() == deadline + 1 + 500


def test_watchdog_stops_at_gap_fill_max_without_plan():
    fe, counters = front_end(gap_fill_max=3, period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    made = 0
    while fe.next_deadline() is not None and made < 20:
        if fe.watchdog_fill(None) is not None:
            made += 1
    assert made == 3
    assert counters["FE_TIMEOUT_FILL"] == 3


def test_every_complete_spectrum_restarts_the_interval():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    fe.receive(spectrum(1, 10, 1200))  # duplicate
    assert fe.next_deadline() == 1201 + 500
    fe.receive(spectrum(2, 5000, 1300))  # stray
    assert fe.next_deadline() == 1301 + 500
    fe.receive(spectrum(3, 11, 1350, beats=3))  # short spectra do not count
    fe.receive(spectrum(4, 11, 1360, beats=5))
    assert fe.next_deadline() == 1301 + 500
    assert counters["FE_TIMEOUT_FILL"] == 0



def test_late_spectrum_in_the_cycle_of_a_fill():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    out = fe.receive(spectrum(1, 10, 1504))
    assert [(s.count, s.fill, s.timeout_fill) for s in out] == [(11, True, True)]
    assert counters["FE_LATE"] == 1 and counters["FE_TIMEOUT_FILL"] == 1
    assert fe.expected == 12
    assert fe.next_deadline() == 1505 + 500


def test_stray_in_the_cycle_of_a_fill_uses_the_old_expected():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    out = fe.receive(spectrum(1, 20, 1504))  # nine ahead of 11, eight ahead of 12
    assert [(s.count, s.fill) for s in out] == [(11, True)]
    assert counters["FE_STRAY"] == 1 and counters["FE_GAP_FILL"] == 0
    assert fe.next_deadline() == 1505 + 500


def test_short_spectrum_in_the_cycle_of_a_fill_keeps_the_rate():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    out = fe.receive(spectrum(1, 11, 1504, beats=3))
    assert [(s.count, s.fill) for s in out] == [(11, True)]
    assert fe.next_deadline() == 1904


def test_out_of_order_pair_costs_one_fill():
    fe, counters = front_end(gap_fill_max=1, period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    assert fe.receive(spectrum(1, 13, 1404)) == []  # stray, two ahead of 11
    assert fe.next_deadline() == 1405 + 500
    fill = fe.watchdog_fill(None)
    assert (fill.count, fill.cycle) == (11, 1905)
    assert fe.receive(spectrum(2, 12, 1950)) != []
    assert counters["FE_TIMEOUT_FILL"] == 1


def write(fe, cycle, **settings):
    """A write of FE_PERIOD or FE_TIMEOUT that takes effect in cycle, as the model run makes it."""
    was_on = fe.cfg.period != 0
    fe.settle(cycle)
    for name, value in settings.items():
        setattr(fe.cfg, name, value)
    if not was_on and fe.cfg.period != 0:
        fe.switched_on(cycle)


def test_a_write_moves_no_running_deadline():
    fe, counters = front_end(period=400, timeout=1000)
    fe.receive(spectrum(0, 10, 1003))
    assert fe.next_deadline() == 1004 + 1400
    write(fe, 1800, timeout=50)  # already 396 cycles past the due time
    assert fe.next_deadline() == 2404
    write(fe, 1900, period=300)
    fill = fe.watchdog_fill(None)
    assert fill.cycle == 2404
    # The fill starts an interval of the new period, and the timeout waits for an arrival
    assert fe.next_deadline() == 2404 + 300
    assert fe.receive(spectrum(1, 12, 2600)) != []
    assert fe.next_deadline() == 2601 + 300 + 50
    write(fe, 2700, timeout=2000)
    assert fe.next_deadline() == 2951
    assert counters["FE_TIMEOUT_FILL"] == 1


def test_switching_the_watchdog_on_starts_a_full_interval():
    fe, counters = front_end(period=0, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    assert fe.next_deadline() is None
    write(fe, 5000, period=400)
    assert fe.next_deadline() == 5000 + 3 + 400 + 100
    write(fe, 5100, period=0)
    assert fe.next_deadline() is None


# CLUSTER WAITING TO FIRE
class ClusterState:
    """Stands in for the search: only whether a cluster waits to fire."""

    def __init__(self, waiting=False):
        self.waiting = waiting

    def has_unfired_cluster(self):
        return self.waiting

    def active_plan(self):
        return None


def test_late_spectra_while_a_cluster_waits_leave_the_fills_one_period_apart():
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    clusterer = ClusterState(waiting=True)
    fe.receive(spectrum(0, 10, 1003), clusterer)
    assert fe.watchdog_fill(clusterer).cycle == 1504
    assert fe.receive(spectrum(1, 11, 1600), clusterer) == []  # late
    assert fe.next_deadline() == 1904
    assert fe.watchdog_fill(clusterer).cycle == 1904
    assert fe.receive(spectrum(2, 5000, 2000), clusterer) == []  # stray
    assert fe.receive(spectrum(3, 12, 2100), clusterer) == []  # duplicate of a fill
    assert fe.next_deadline() == 2304
    assert fe.watchdog_fill(clusterer).cycle == 2304

    # An accepted spectrum sets the deadline all the same
    assert fe.receive(spectrum(4, 14, 2500), clusterer) != []
    assert fe.next_deadline() == 2501 + 500
    assert fe.receive(spectrum(5, 13, 2700), clusterer) == []
    assert fe.watchdog_fill(clusterer).cycle == 3001
    assert fe.next_deadline() == 3401

    # Once the cluster has fired, the next late spectrum restarts the interval
    clusterer.waiting = False
    assert fe.receive(spectrum(6, 14, 3100), clusterer) == []
    assert fe.next_deadline() == 3101 + 500
    assert counters["FE_TIMEOUT_FILL"] == 4 and counters["FE_LATE"] == 4 and counters["FE_STRAY"] == 1
    decided = [(cycle, restarted) for cycle, restarted, _ in fe.restart_decisions]
    assert decided == [(1600, False), (2000, False), (2100, False), (2700, False), (3100, True)]
    assert [earliest for _, _, earliest in fe.restart_decisions] == [1904, 2304, 2304, 3001, 3401]


def test_late_spectrum_in_the_cycle_of_a_fill_while_a_cluster_waits_keeps_the_fill_reload():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(spectrum(0, 10, 1003))
    out = fe.receive(spectrum(1, 10, 1504), ClusterState(waiting=True))
    assert [(s.count, s.fill, s.timeout_fill) for s in out] == [(11, True, True)]
    assert fe.next_deadline() == 1504 + 400
