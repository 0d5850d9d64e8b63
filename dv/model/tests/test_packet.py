from types import SimpleNamespace

import numpy as np
import pytest

from igz_model import params as P
from igz_model.packet import (
    FILL_WAIT,
    InputFrame,
    Link,
    PacketFrontEnd,
    build_frame,
    check_frame,
    frame_beats,
    ones_complement_sum,
    split_frames,
)

NCHAN = 32
LINK = Link()


def config(gap_fill_max=8, resync_run=1, period=0, timeout=0):
    return P.FrontEndConfig(
        gap_fill_max=gap_fill_max,
        resync_run=resync_run,
        period=period,
        timeout=timeout,
        dst_ip=LINK.dst_ip,
        dst_port=LINK.dst_port,
    )


def powers_of(seq):
    return (np.arange(NCHAN) * 7 + seq).astype(np.uint8)


def frame(ordinal, seq, end, fault=None):
    data, tuser = build_frame(powers_of(seq), seq, NCHAN, LINK, fault)
    return InputFrame(ordinal, data, tuser, end - 11, end, end - 4)


def front_end(**settings):
    counters = P.Counters()
    return PacketFrontEnd(NCHAN, config(**settings), counters), counters


def sent(out):
    return [(s.count, s.fill, s.resync) for s in out]


def feed(fe, numbers, spacing=100):
    return [sent(fe.receive(frame(k, n, 1000 + spacing * k))) for k, n in enumerate(numbers)]


# FRAMES
@pytest.mark.parametrize("nchan", [32, 64, 256])
def test_frame_round_trip(nchan):
    rng = np.random.default_rng(1)
    powers = rng.integers(0, 256, nchan).astype(np.uint8)
    data, tuser = build_frame(powers, 0x123456789ABC, nchan, LINK, {"seq_high": 0xBEEF})
    assert len(data) == 58 + nchan
    beats = frame_beats(data, tuser, 5, 0, rng)
    assert beats[-1][3] == (1 << (len(data) % 8 or 8)) - 1
    assert beats[0][4] & 0xFFFF == int.from_bytes(data[:2], "little")
    (item,) = split_frames(beats)
    assert item.data == data and item.end == 5 + len(beats) - 1
    cause, seq, got = check_frame(item, nchan, config())
    assert cause is None and seq == 0x123456789ABC
    assert np.array_equal(got, powers)


def test_other_beats_keep_and_user_are_ignored():
    rng = np.random.default_rng(2)
    data, tuser = build_frame(powers_of(3), 3, NCHAN, LINK)
    (item,) = split_frames(frame_beats(data, tuser, 0, 2, rng, noise=True))
    assert item.data == data
    assert check_frame(item, NCHAN, config())[0] is None


def test_header_checksum_sums_to_all_ones():
    data, _ = build_frame(powers_of(9), 9, NCHAN, LINK, {"tos": 0x2E, "ttl": 3, "df": True})
    assert ones_complement_sum(data[14:34]) == 0xFFFF


CAUSES = [
    ({}, None),
    ({"df": True}, None),
    ({"pad": 4}, None),
    ({"length": 1518}, None),
    ({"udp_csum": 0x1234, "beam": 9, "src_port": 7, "ident": 1}, None),
    ({"mac_err": True}, "PKT_MAC_ERR"),
    ({"runt": 57}, "PKT_LENGTH"),
    ({"length": 1519}, "PKT_LENGTH"),
    ({"ethertype": 0x86DD}, "PKT_ETHERTYPE"),
    ({"ip_version": 6}, "PKT_IP_HDR"),
    ({"ip_options": 1}, "PKT_IP_HDR"),
    ({"mf": True}, "PKT_FRAGMENT"),
    ({"frag_offset": 1}, "PKT_FRAGMENT"),
    ({"bad_csum": True}, "PKT_IP_CSUM"),
    ({"proto": 6}, "PKT_PROTO"),
    ({"dst_ip": "10.0.0.3"}, "PKT_DST"),
    ({"dst_port": 5001}, "PKT_DST"),
    ({"ip_len_delta": 2}, "PKT_LENGTH"),
    ({"udp_len_delta": -2}, "PKT_LENGTH"),
    ({"cut": 1}, "PKT_LENGTH"),
    ({"length": 58}, "PKT_LENGTH"),
    ({"magic": 0}, "PKT_PAYLOAD"),
    ({"version": 2}, "PKT_PAYLOAD"),
    ({"nchan": 16}, "PKT_PAYLOAD"),
    # the first cause in check order wins
    ({"mac_err": True, "runt": 20}, "PKT_MAC_ERR"),
    ({"runt": 40, "ethertype": 0x86DD}, "PKT_LENGTH"),
    ({"ethertype": 0x86DD, "ip_options": 1}, "PKT_ETHERTYPE"),
    ({"ip_version": 6, "mf": True}, "PKT_IP_HDR"),
    ({"mf": True, "bad_csum": True}, "PKT_FRAGMENT"),
    ({"bad_csum": True, "proto": 6}, "PKT_IP_CSUM"),
    ({"proto": 6, "dst_ip": "10.0.0.3"}, "PKT_PROTO"),
    ({"dst_port": 1, "udp_len_delta": 2}, "PKT_DST"),
    ({"cut": 2, "magic": 0}, "PKT_LENGTH"),
]


@pytest.mark.parametrize("fault,cause", CAUSES)
def test_drop_cause(fault, cause):
    assert check_frame(frame(0, 5, 100, fault), NCHAN, config())[0] == cause


def test_every_frame_counts_and_a_drop_changes_nothing_else():
    fe, counters = front_end()
    fe.receive(frame(0, 10, 100))
    assert fe.receive(frame(1, 11, 200, {"bad_csum": True})) == []
    assert fe.expected == 11
    assert counters["PKT_FRAMES"] == 2 and counters["PKT_IP_CSUM"] == 1


def test_reset_in_mid_frame_leaves_the_tail_as_a_frame():
    rng = np.random.default_rng(3)
    data, tuser = build_frame(powers_of(1), 1, NCHAN, LINK)
    beats = frame_beats(data, tuser, 0, 0, rng)
    (tail,) = split_frames(beats[3:])
    assert tail.data == data[24:]
    assert check_frame(tail, NCHAN, config())[0] == "PKT_ETHERTYPE"


# REORDER WINDOW
def test_first_valid_packet_sets_expected_without_fills():
    fe, counters = front_end()
    out = feed(fe, [500, 501, 497, 480])
    assert out[:2] == [[(500, False, False)], [(501, False, False)]]
    assert out[2] == [] and out[3] == []
    assert counters["FE_LATE"] == 1 and counters["FE_STRAY"] == 1
    assert counters["FE_GAP_FILL"] == 0


def test_reordering_inside_the_window():
    fe, counters = front_end()
    out = feed(fe, [10, 12, 13, 14, 15, 16, 17, 18, 11])
    assert all(step == [] for step in out[1:8])
    assert out[8] == [(n, False, False) for n in range(11, 19)]
    assert counters["FE_SPECTRA"] == 9


def test_late_span_and_duplicates():
    fe, counters = front_end()
    feed(fe, [100, 102])
    assert fe.receive(frame(2, 102, 1300)) == []  # already held
    assert fe.receive(frame(3, 93, 1400)) == []  # E - 8
    assert counters["FE_LATE"] == 2
    assert fe.receive(frame(4, 92, 1500)) == []  # E - 9
    assert counters["FE_STRAY"] == 1


def test_slide_sends_held_numbers_and_fills_the_rest():
    fe, counters = front_end(gap_fill_max=8)
    feed(fe, [20])
    feed(fe, [22, 24])
    out = fe.receive(frame(3, 31, 2000))  # E = 21, the window becomes 24 .. 31
    assert sent(out) == [(21, True, False), (22, False, False), (23, True, False), (24, False, False)]
    assert fe.expected == 25 and 31 in fe.held
    assert counters["FE_GAP_FILL"] == 2


def test_slide_limit_follows_gap_fill_max():
    fe, counters = front_end(gap_fill_max=2)
    feed(fe, [20])
    assert fe.receive(frame(1, 31, 2000)) == []  # E + 10 > E + 7 + 2
    assert counters["FE_STRAY"] == 1
    out = fe.receive(frame(2, 30, 2100))
    assert sent(out) == [(21, True, False), (22, True, False)]


def test_numbers_wrap_modulo_2_48():
    fe, counters = front_end()
    top = P.COUNT_MASK
    out = feed(fe, [top - 1, top, 1, 0])
    assert out[2] == [] and out[3] == [(0, False, False), (1, False, False)]


def test_full_slots_drop_the_packet_and_nothing_else():
    fe, counters = front_end()
    fe.slot_limit = 3
    fe.receive(frame(0, 10, 100))  # sent, its slot in use until read
    feed_out = [fe.receive(frame(k, 10 + k, 100 + k)) for k in (2, 3, 4)]
    assert feed_out[2] == [] and counters["PKT_FULL"] == 1
    assert 14 not in fe.held and fe.expected == 11


# HOLD TIMEOUT
def arrive(fe, ordinal, seq, end):
    """Make the fills that fall due before end, as the model run does, then take the frame."""
    out = []
    while fe.next_deadline() is not None and fe.next_deadline() < end:
        out += fe.watchdog_fill(None) or []
    return sent(out), sent(fe.receive(frame(ordinal, seq, end)))


def test_deadlines_advance_one_period_per_number():
    fe, counters = front_end(period=400, timeout=150)
    fe.receive(frame(0, 10, 1000))
    assert fe.next_deadline() == 1000 + 400 + 150
    fill = fe.watchdog_fill(None)
    assert sent(fill) == [(11, True, False)] and fill[0].timeout_fill
    assert fe.next_deadline() == 1000 + 800 + 150  # two adjacent losses cost one timeout
    assert counters["FE_TIMEOUT_FILL"] == 1


def test_timeout_fill_sends_the_held_numbers_behind_it():
    fe, counters = front_end(period=400, timeout=150)
    fe.receive(frame(0, 10, 1000))
    fe.receive(frame(1, 12, 1500))
    out = fe.watchdog_fill(None)
    assert sent(out) == [(11, True, False), (12, False, False)]
    assert fe.next_deadline() == 1000 + 1200 + 150


def test_a_packet_arriving_as_expected_is_due_at_arrival():
    fe, counters = front_end(period=400, timeout=150)
    fe.receive(frame(0, 10, 1000))
    fe.receive(frame(1, 11, 1100))  # early
    assert fe.next_deadline() == 1100 + 400 + 150
    fe.receive(frame(2, 12, 1640))  # past its due time, inside the timeout
    assert fe.next_deadline() == 1640 + 400 + 150


def test_a_held_packet_never_moves_a_due_time():
    fe, counters = front_end(period=400, timeout=150)
    fe.receive(frame(0, 10, 1000))
    fe.receive(frame(1, 12, 1100))
    assert fe.next_deadline() == 1000 + 400 + 150
    assert sent(fe.receive(frame(2, 11, 1200))) == [(11, False, False), (12, False, False)]
    assert fe.next_deadline() == 1200 + 800 + 150


def test_swapped_pair_costs_one_fill_and_no_more():
    fe, counters = front_end(period=400, timeout=100)
    assert arrive(fe, 0, 10, 1000) == ([], [(10, False, False)])
    assert arrive(fe, 1, 12, 1400) == ([], [])
    assert arrive(fe, 2, 11, 1800) == ([(11, True, False), (12, False, False)], [])
    for k in range(3, 60):
        assert arrive(fe, k, 10 + k, 1000 + 400 * k) == ([], [(10 + k, False, False)])
    assert counters["FE_TIMEOUT_FILL"] == 1 and counters["FE_LATE"] == 1


@pytest.mark.parametrize("spacing", [396, 404])
def test_source_one_percent_off_the_period_makes_no_fill(spacing):
    fe, counters = front_end(period=400, timeout=100)
    for k in range(400):
        assert arrive(fe, k, 10 + k, 1000 + spacing * k)[0] == []
    assert counters["FE_TIMEOUT_FILL"] == 0 and counters["FE_SPECTRA"] == 400


def test_numbers_leaving_by_a_slide_are_due_when_sent():
    fe, counters = front_end(period=400, timeout=150)
    feed(fe, [20, 22, 24])
    fe.receive(frame(3, 31, 1350))  # 21 .. 23 leave, 24 is sent along with them
    assert fe.expected == 25
    assert fe.next_deadline() == 1350 + 400 + 150


def test_hold_timeout_stops_at_gap_fill_max_without_plan():
    fe, counters = front_end(gap_fill_max=3, period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    made = 0
    while fe.next_deadline() is not None and made < 20:
        if fe.watchdog_fill(None) is not None:
            made += 1
    assert made == 3 and counters["FE_TIMEOUT_FILL"] == 3


def test_after_a_stop_the_next_arrival_as_expected_restarts_the_deadlines():
    fe, counters = front_end(gap_fill_max=3, period=400, timeout=100)
    arrive(fe, 0, 10, 1000)
    assert arrive(fe, 1, 15, 4000) == ([(11, True, False), (12, True, False), (13, True, False)], [])
    assert fe.next_deadline() is None and fe.expected == 14
    assert arrive(fe, 2, 14, 4400) == ([], [(14, False, False), (15, False, False)])
    assert fe.next_deadline() == 4400 + 800 + 100
    assert counters["FE_TIMEOUT_FILL"] == 3


def test_no_hold_timeout_with_period_zero():
    fe, counters = front_end(period=0, timeout=100)
    fe.receive(frame(0, 10, 1000))
    assert fe.next_deadline() is None


# RESYNCHRONIZATION
def test_run_completes_once_expected_is_overdue():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 1000, 1000))
    assert arrive(fe, 1, 5, 1200) == ([], [])
    assert arrive(fe, 2, 6, 1300) == ([], [])  # count reached, 1001 not yet overdue
    assert counters["FE_STRAY"] == 2
    assert arrive(fe, 3, 7, 1600) == ([(1001, True, False)], [(7, False, True)])
    assert fe.expected == 8 and counters["FE_RESYNC"] == 1
    assert fe.next_deadline() == 1600 + 400 + 100


def test_run_completes_after_the_watchdog_stopped_at_its_limit():
    fe, counters = front_end(gap_fill_max=3, period=400, timeout=100)
    fe.receive(frame(0, 1000, 1000))
    fills, _ = arrive(fe, 1, 90000, 20000)
    assert len(fills) == 3 and fe.next_deadline() is None
    assert arrive(fe, 2, 90001, 20400) == ([], [(90001, False, True)])
    assert counters["FE_STRAY"] == 1 and counters["FE_RESYNC"] == 1
    assert fe.next_deadline() == 20400 + 400 + 100


def test_run_started_before_the_stop_completes_after_it():
    fe, counters = front_end(gap_fill_max=1, period=400, timeout=100)
    fe.receive(frame(0, 1000, 1000))
    assert arrive(fe, 1, 70000, 1450) == ([], [])
    assert arrive(fe, 2, 70001, 1480) == ([], [])  # 1001 due at 1400, overdue from 1500
    assert arrive(fe, 3, 70002, 2200)[0] == [(1001, True, False)]  # the fill at 1500, stopped at 1900
    assert counters["FE_RESYNC"] == 1 and fe.expected == 70003


def test_stale_pair_during_live_traffic_is_dropped():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 1000, 1000))
    assert fe.receive(frame(1, 500, 1100)) == []
    assert fe.receive(frame(2, 501, 1150)) == []
    assert sent(fe.receive(frame(3, 1001, 1390))) == [(1001, False, False)]
    assert fe.receive(frame(4, 502, 1450)) == []  # the live packet cleared the run
    assert counters["FE_STRAY"] == 3 and counters["FE_RESYNC"] == 0


def test_count_alone_decides_with_period_zero():
    fe, counters = front_end(resync_run=2)
    out = feed(fe, [50, 51, 9000, 9001, 9002])
    assert out[2:4] == [[], []]
    assert out[4] == [(9002, False, True)]


def test_resync_sends_held_numbers_before_the_marked_packet():
    fe, counters = front_end()
    out = feed(fe, [50, 53, 9000, 9001])
    assert out[3] == [(51, True, False), (52, True, False), (53, False, False), (9001, False, True)]
    assert counters["FE_GAP_FILL"] == 2 and counters["FE_SPECTRA"] == 3
    assert fe.expected == 9002


def test_completing_packet_without_a_slot_leaves_the_run():
    fe, counters = front_end()
    fe.slot_limit = 1
    feed(fe, [50])  # its slot stays in use while the search reads it
    assert fe.receive(frame(1, 9000, 1001)) == []
    assert fe.receive(frame(2, 9001, 1002)) == []
    assert counters["PKT_FULL"] == 1 and counters["FE_STRAY"] == 1 and counters["FE_RESYNC"] == 0
    assert fe.run_next == 9001


def write(fe, cycle, **settings):
    """A write of FE_PERIOD or FE_TIMEOUT that takes effect in cycle, as the model run makes it."""
    was_on = fe.cfg.period != 0
    fe.settle(cycle)
    for name, value in settings.items():
        setattr(fe.cfg, name, value)
    if not was_on and fe.cfg.period != 0:
        fe.switched_on(cycle)


def test_each_period_owed_takes_the_period_in_force_as_it_starts():
    fe, counters = front_end(period=400, timeout=150)
    fe.receive(frame(0, 10, 1000))
    fe.receive(frame(1, 12, 1100))
    fe.receive(frame(2, 11, 1200))  # 11 and 12 sent, 13 due one period after 12
    assert fe.next_deadline() == 1200 + 800 + 150
    write(fe, 1500, period=200, timeout=20)  # seen before 12's period starts at 1750
    assert fe.next_deadline() == 1750 + 200
    write(fe, 1800, period=1000)  # 12's period has started
    assert fe.next_deadline() == 1950
    fill = fe.watchdog_fill(None)
    assert sent(fill) == [(13, True, False)]
    assert fe.next_deadline() == 1950 + 1000  # the fill keeps the old timeout
    fe.receive(frame(3, 14, 2500))
    assert fe.next_deadline() == 2500 + 1000 + 20


def test_a_shorter_timeout_never_fills_at_once():
    fe, counters = front_end(period=400, timeout=1000)
    fe.receive(frame(0, 10, 1000))
    write(fe, 1600, timeout=10)
    assert arrive(fe, 1, 11, 2300) == ([], [(11, False, False)])
    assert counters["FE_TIMEOUT_FILL"] == 0
    assert fe.next_deadline() == 2300 + 410


def test_switching_the_hold_timeout_on_starts_a_full_interval():
    fe, counters = front_end(period=0, timeout=100)
    fe.receive(frame(0, 10, 1000))
    write(fe, 3000, period=400)
    assert fe.next_deadline() == 3000 + 6 + 400 + 100


# LATE ARRIVALS BEHIND THE DEADLINES
def paused_source(fe, first, resume, period, count):
    """Numbers first, first + 1, ... one period apart, with a pause before first + 1 that ends at resume."""
    steps = [arrive(fe, 0, first, 1000)]
    for k in range(1, count):
        steps.append(arrive(fe, k, first + k, resume + period * (k - 1)))
    return steps


def test_after_a_pause_the_filled_numbers_are_late_and_no_more_is_lost():
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    steps = paused_source(fe, 10, 3400, 400, 40)  # 11 .. 15 fall due at 1500 .. 3100
    assert steps[1] == ([(n, True, False) for n in range(11, 16)], [])
    assert all(step == ([], []) for step in steps[2:6])  # 12 .. 15, late
    assert all(step == ([], [(10 + k, False, False)]) for k, step in enumerate(steps[6:], 6))
    assert counters["FE_TIMEOUT_FILL"] == 5 and counters["FE_LATE"] == 5
    assert counters["FE_SPECTRA"] == 35 and counters["FE_STRAY"] == 0


def test_the_late_span_reaches_back_over_every_fill_of_the_run():
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    steps = paused_source(fe, 10, 6400, 400, 40)  # 11 .. 23 filled at 1500 .. 6300
    assert len(steps[1][0]) == 13 and fe.watchdog_fills == 0
    assert steps[1][1] == [] and all(step == ([], []) for step in steps[2:14])  # 11 is E - 13
    assert steps[14] == ([], [(24, False, False)])
    assert counters["FE_TIMEOUT_FILL"] == 13 and counters["FE_LATE"] == 13
    assert counters["FE_STRAY"] == 0


def test_the_late_span_is_eight_once_data_is_sent():
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    paused_source(fe, 10, 6400, 400, 16)
    assert fe.expected == 26 and fe.watchdog_fills == 0
    assert fe.receive(frame(20, 13, 12500)) == []  # E - 13
    assert counters["FE_STRAY"] == 1


def test_a_late_packet_of_the_fill_run_restarts_the_deadline_of_expected():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    fe.watchdog_fill(None)  # 11 filled at 1500, R = M = 1
    assert fe.next_deadline() == 1900
    assert fe.receive(frame(1, 11, 1600)) == []  # E - 1 with M = 1
    assert fe.next_deadline() == 1600 + 500 and fe.restart_reach == 0
    assert fe.receive(frame(2, 11, 1700)) == []  # a second copy, above M
    assert fe.next_deadline() == 1600 + 500
    assert counters["FE_LATE"] == 2


def test_a_late_packet_outside_the_fill_run_moves_no_deadline():
    fe, counters = front_end(period=400, timeout=150)
    fe.receive(frame(0, 10, 1000))
    fe.receive(frame(1, 12, 1100))
    fe.receive(frame(2, 11, 1200))  # 13 due through 1750, then one period, R = 0
    for ordinal, (number, end) in enumerate([(9, 1300), (8, 1750), (7, 1751), (12, 2100)], 3):
        assert fe.receive(frame(ordinal, number, end)) == []
        assert fe.next_deadline() == 1200 + 550 + 400
    assert counters["FE_LATE"] == 4


def test_a_duplicate_of_a_held_number_and_a_stray_move_no_deadline():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    fe.receive(frame(1, 13, 1100))
    assert fe.receive(frame(2, 13, 1200)) == []
    assert fe.receive(frame(3, 500, 1300)) == []
    assert fe.next_deadline() == 1000 + 500
    assert counters["FE_LATE"] == 1 and counters["FE_STRAY"] == 1


# A slide fills 12 and up and sets M to their count, so the source's numbers
# restart the deadline as they come late, each at E - s = M, and the first
# number left in the window arrives on time.
@pytest.mark.parametrize("early", [8, 10])
def test_a_slide_from_one_early_packet_loses_only_the_numbers_it_fills(early):
    fe, counters = front_end(gap_fill_max=8, period=400, timeout=100)
    assert arrive(fe, 0, 10, 1000)[1] == [(10, False, False)]
    assert arrive(fe, 1, 11, 1400)[1] == [(11, False, False)]
    slid = arrive(fe, 2, 12 + early, 1450)[1]
    assert slid == [(12 + k, True, False) for k in range(early - 7)]
    assert fe.next_deadline() == 1450 + 500 and fe.restart_reach == early - 7
    ordinal = 3
    for number in range(12, 40):
        if number == 12 + early:
            continue
        end = 1000 + 400 * (number - 10)
        fills, out = arrive(fe, ordinal, number, end)
        ordinal += 1
        assert fills == []
        if number < 12 + early - 7:
            assert out == []
            assert fe.next_deadline() == end + 500 and fe.restart_reach == 12 + early - 8 - number
        else:
            assert [count for count, _, _ in out if count != 12 + early] == [number]
    assert counters["FE_TIMEOUT_FILL"] == 0 and counters["FE_GAP_FILL"] == early - 7
    assert counters["FE_LATE"] == early - 7 and counters["FE_SPECTRA"] == 30 - (early - 7)


def test_a_slide_that_sends_fill_data_fill_leaves_one_number_to_restart():
    # 13 is held, so the slide by 22 sends 12 as a fill, 13 as data and 14
    # as a fill. Only 14 is above the data, so 12 is late but restarts
    # nothing, 14 restarts once and the copy of 13 moves no deadline.
    fe, counters = front_end(gap_fill_max=8, period=400, timeout=100)
    arrive(fe, 0, 10, 1000)
    arrive(fe, 1, 11, 1400)
    assert arrive(fe, 2, 13, 1420) == ([], [])
    assert arrive(fe, 3, 22, 1450) == ([], [(12, True, False), (13, False, False), (14, True, False)])
    assert fe.next_deadline() == 1950 and fe.restart_reach == 1 and fe.watchdog_fills == 0
    assert arrive(fe, 4, 12, 1800) == ([], [])
    assert fe.next_deadline() == 1950 and fe.restart_reach == 1
    assert arrive(fe, 5, 14, 1850) == ([], [])
    assert fe.next_deadline() == 1850 + 500 and fe.restart_reach == 0
    assert arrive(fe, 6, 13, 1900) == ([], [])
    assert fe.next_deadline() == 1850 + 500
    assert counters["FE_LATE"] == 3 and counters["FE_GAP_FILL"] == 2 and counters["FE_TIMEOUT_FILL"] == 0


def test_the_fills_of_a_slide_add_to_a_run_of_timeout_fills():
    # 11 is filled at 1500 (R = M = 1). The slide by 20 fills 12, so M is 2
    # while R stays 1, and 11 and 12 then restart in turn.
    fe, counters = front_end(gap_fill_max=8, period=400, timeout=100)
    arrive(fe, 0, 10, 1000)
    assert arrive(fe, 1, 20, 1600) == ([(11, True, False)], [(12, True, False)])
    assert fe.next_deadline() == 1600 + 500
    assert fe.restart_reach == 2 and fe.watchdog_fills == 1
    assert arrive(fe, 2, 11, 1700) == ([], [])
    assert fe.next_deadline() == 1700 + 500 and fe.restart_reach == 1
    assert arrive(fe, 3, 12, 1800) == ([], [])
    assert fe.next_deadline() == 1800 + 500 and fe.restart_reach == 0
    assert arrive(fe, 4, 13, 1900) == ([], [(13, False, False)])
    assert fe.restart_reach == 0 and fe.watchdog_fills == 0
    assert counters["FE_LATE"] == 2 and counters["FE_GAP_FILL"] == 1 and counters["FE_TIMEOUT_FILL"] == 1


def test_late_packets_after_the_stop_restart_no_fill():
    fe, counters = front_end(gap_fill_max=3, period=400, timeout=100)
    arrive(fe, 0, 10, 1000)
    assert arrive(fe, 1, 11, 4000) == ([(11, True, False), (12, True, False), (13, True, False)], [])
    assert fe.next_deadline() is None and counters["FE_LATE"] == 1
    assert arrive(fe, 2, 12, 4400) == ([], [])
    assert arrive(fe, 3, 14, 4800) == ([], [(14, False, False)])
    assert fe.next_deadline() == 4800 + 500


@pytest.mark.parametrize("after", [0, 1, 2])
def test_a_fill_waits_for_a_packet_up_to_two_cycles_after_its_deadline(after):
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    assert sent(fe.receive(frame(1, 12, 1500 + after))) == []  # held, E = 11 due at 1500
    assert fe.next_deadline() == 1500 + after + 1
    fill = fe.watchdog_fill(None)
    assert sent(fill) == [(11, True, False), (12, False, False)] and fill[0].cycle == 1501 + after
    assert fe.next_deadline() == 1501 + after + 800


def test_a_late_packet_of_the_run_in_the_wait_saves_the_fill():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    fe.watchdog_fill(None)  # 11 filled at 1500, 12 due through 1900
    assert fe.receive(frame(1, 11, 1902)) == []
    assert fe.next_deadline() == 1902 + 500 and counters["FE_TIMEOUT_FILL"] == 1


def test_a_late_packet_below_the_run_in_the_wait_lets_the_fill_go():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    fe.watchdog_fill(None)
    assert fe.receive(frame(1, 10, 1902)) == []  # E - 2 with M = 1
    assert fe.next_deadline() == 1903
    assert sent(fe.watchdog_fill(None)) == [(12, True, False)]


def test_the_late_span_in_the_wait_is_that_of_before_the_fill():
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    for _ in range(9):
        fe.watchdog_fill(None)  # 11 .. 19 filled, 20 due at 5100
    assert fe.receive(frame(1, 10, 5101)) == []  # E - 10 with R = 9: a stray
    assert counters["FE_STRAY"] == 1 and fe.next_deadline() == 5102
    fe.watchdog_fill(None)
    assert fe.receive(frame(2, 11, 5200)) == []  # E - 10 with R = 10: late
    assert counters["FE_LATE"] == 1 and fe.next_deadline() == 5200 + 500


def test_a_bad_frame_never_delays_a_fill():
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    out = fe.receive(frame(1, 11, 1502, {"bad_csum": True}))
    assert sent(out) == [(11, True, False)] and out[0].cycle == 1500


def test_the_late_reach_saturates():
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    fe.receive(frame(0, 20000, 1000))
    fe.expected, fe.watchdog_fills = 30000, 9000  # as after 9,000 fills in a row
    assert fe.receive(frame(1, 30000 - 8191, 1100)) == []
    assert counters["FE_LATE"] == 1
    assert fe.receive(frame(2, 30000 - 8192, 1200)) == []
    assert counters["FE_STRAY"] == 1


def test_after_the_stop_a_late_packet_puts_off_a_resynchronization():
    fe, counters = front_end(gap_fill_max=3, period=400, timeout=100)
    arrive(fe, 0, 10, 1000)
    assert len(arrive(fe, 1, 12, 4000)[0]) == 3  # stopped at 14, 12 late
    assert arrive(fe, 2, 90000, 4100) == ([], [])
    assert arrive(fe, 3, 90001, 4200) == ([], [])  # E is due again at 4500
    assert arrive(fe, 4, 90002, 4600) == ([], [(90002, False, True)])
    assert counters["FE_STRAY"] == 2 and counters["FE_RESYNC"] == 1


# RESTARTS ONCE PER FILLED NUMBER
class ClusterState:
    """Stands in for the search: only whether a cluster waits to fire."""

    norm = SimpleNamespace(plan=None, pending=None)

    def __init__(self, waiting=False):
        self.waiting = waiting

    def has_unfired_cluster(self):
        return self.waiting

    def active_plan(self):
        return None


def arrive_with(fe, search, ordinal, seq, end):
    """As arrive, with the fill wait of the model run and the search whose clusterer decides the restarts."""
    fills = []
    while fe.next_deadline() is not None and fe.next_deadline() < end - FILL_WAIT:
        fills += [(s.count, s.cycle) for s in fe.watchdog_fill(search) or []]
    return fills, sent(fe.receive(frame(ordinal, seq, end), search))


def test_stale_copies_of_a_filled_number_restart_once_and_the_fills_and_resync_still_come():
    # 11 is filled at 1500. Its first copy at 1600 restarts (M = 1) and
    # leaves M = 0, so 12 is filled at 2100. Every fill adds one to M while
    # the copy falls one further behind E, so no later copy restarts and
    # the fills keep one period apart.
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    arrive(fe, 0, 10, 1000)
    fills = []
    for k, end in enumerate(range(1600, 4000, 400), 1):
        made, out = arrive_with(fe, None, k, 11, end)
        fills += made
        assert out == []
    assert fills == [(11, 1500), (12, 2100), (13, 2500), (14, 2900), (15, 3300)]
    assert counters["FE_LATE"] == 6 and fe.expected == 16 and fe.next_deadline() == 3700

    # A new numbering resynchronizes once E has fallen overdue at 4100
    assert arrive_with(fe, None, 7, 90000, 4000) == ([(16, 3700)], [])
    assert arrive_with(fe, None, 8, 90001, 4400) == ([(17, 4100)], [(90001, False, True)])
    assert counters["FE_TIMEOUT_FILL"] == 7 and counters["FE_STRAY"] == 1 and counters["FE_RESYNC"] == 1


@pytest.mark.parametrize("end,fill_cycle", [(1880, 1900), (1900, 1901), (1901, 1902)])
def test_a_duplicate_of_a_sent_number_before_the_deadline_of_a_lost_expected_never_delays_its_fill(end, fill_cycle):
    # 12 is lost and due through 1900. The copy of 11 is late but not in the
    # fill run (R = 0), so the fill comes at 1900, or in the cycle after the
    # copy when the copy ends in the fill's wait.
    fe, counters = front_end(period=400, timeout=100)
    fe.receive(frame(0, 10, 1000))
    fe.receive(frame(1, 11, 1400))
    made, out = arrive_with(fe, None, 2, 11, end)
    assert out == [] and counters["FE_LATE"] == 1
    made += [(s.count, s.cycle) for s in fe.watchdog_fill(None) or []] if not made else []
    assert made == [(12, fill_cycle)]
    assert fe.next_deadline() == fill_cycle + 400


def test_no_late_packet_restarts_while_a_cluster_waits_and_the_first_after_the_fire_does():
    # 11 .. 15 are filled at 1500 .. 3100 during a pause (R = M = 5). The
    # source's 11 and 12 come while a cluster waits, so 16 and 17 are filled
    # on time at 3500 and 3900 (M = 7). After the fire 13 restarts (E - s =
    # 5), and each number up to 17 restarts in turn, until 18 is accepted.
    fe, counters = front_end(gap_fill_max=40, period=400, timeout=100)
    clusterer = ClusterState(waiting=True)
    arrive_with(fe, clusterer, 0, 10, 1000)
    fills, out = arrive_with(fe, clusterer, 1, 11, 3400)
    assert fills == [(n, 1500 + 400 * (n - 11)) for n in range(11, 16)] and out == []
    assert arrive_with(fe, clusterer, 2, 12, 3800) == ([(16, 3500)], [])
    assert fe.next_deadline() == 3900 and fe.restart_reach == 6
    clusterer.waiting = False
    assert arrive_with(fe, clusterer, 3, 13, 4200) == ([(17, 3900)], [])
    assert fe.next_deadline() == 4200 + 500 and fe.restart_reach == 4
    for k, number in enumerate(range(14, 18), 4):
        assert arrive_with(fe, clusterer, k, number, 4200 + 400 * (number - 13)) == ([], [])
        assert fe.next_deadline() == 4200 + 400 * (number - 13) + 500
    assert arrive_with(fe, clusterer, 8, 18, 6200) == ([], [(18, False, False)])
    assert counters["FE_TIMEOUT_FILL"] == 7 and counters["FE_LATE"] == 7
    decided = [(cycle, restarted) for cycle, restarted, _ in fe.restart_decisions]
    assert decided == [(3400, False), (3800, False), (4200, True), (4600, True), (5000, True), (5400, True), (5800, True)]
    assert fe.restart_decisions[0][2] == 3500 and fe.restart_decisions[2][2] == 3900 + 400


def test_restart_reach_follows_the_late_reach_and_saturates():
    fe, counters = front_end(gap_fill_max=10000, period=400, timeout=100)
    fe.receive(frame(0, 20000, 1000))
    fe.watchdog_fills = fe.restart_reach = 8191  # as after 8,191 fills in a row
    fe.watchdog_fill(None)
    assert fe.restart_reach == 8191 and fe.expected == 20002
    fe.receive(frame(1, 20002 - 8191, 1600))
    assert fe.restart_reach == 8190 and fe.next_deadline() == 1600 + 500
    fe.receive(frame(2, 20002 - 8191, 1700))  # E - s is now above M
    assert fe.restart_reach == 8190 and fe.next_deadline() == 1600 + 500
    assert counters["FE_LATE"] == 2
    fe.receive(frame(3, 20002, 1800))
    assert fe.restart_reach == 0 and fe.watchdog_fills == 0
