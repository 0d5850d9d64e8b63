from types import SimpleNamespace

import numpy as np
import pytest

from igz_model import params as P
from igz_model.gen import CaseBuilder
from igz_model.packet import (
    FAULT_KEYS,
    Link,
    PacketFrontEnd,
    build_frame,
    check_frame,
    frame_beats,
    insert_frames,
    split_frames,
)
from igz_model.randcase import (
    ARRIVAL_SPREAD,
    DEADLINE_MARGIN,
    DROP_CAUSES,
    NCHAN,
    Draw,
    bad_frame,
    blank_slots,
    frame_fault,
    injected_number,
    random_packet_case,
    second_delay,
    valid_variation,
)

LINK = Link()
CONFIG = P.FrontEndConfig(dst_ip=LINK.dst_ip, dst_port=LINK.dst_port)

EXPECTED_CAUSE = {
    "mac_err": {"PKT_MAC_ERR"},
    "runt": {"PKT_LENGTH"},
    "long": {"PKT_LENGTH"},
    "ethertype": {"PKT_ETHERTYPE"},
    "ip_header": {"PKT_IP_HDR"},
    "fragment": {"PKT_FRAGMENT"},
    "checksum": {"PKT_IP_CSUM"},
    "protocol": {"PKT_PROTO"},
    "destination": {"PKT_DST"},
    "lengths": {"PKT_LENGTH"},
    "payload": {"PKT_PAYLOAD"},
}
# Rule of the interface's check order that each frame field breaks
RULE = {
    "mac_err": (1, "PKT_MAC_ERR"),
    "runt": (2, "PKT_LENGTH"),
    "length": (2, "PKT_LENGTH"),
    "ethertype": (3, "PKT_ETHERTYPE"),
    "ip_version": (4, "PKT_IP_HDR"),
    "ip_options": (4, "PKT_IP_HDR"),
    "mf": (5, "PKT_FRAGMENT"),
    "frag_offset": (5, "PKT_FRAGMENT"),
    "bad_csum": (6, "PKT_IP_CSUM"),
    "proto": (7, "PKT_PROTO"),
    "dst_ip": (8, "PKT_DST"),
    "dst_port": (8, "PKT_DST"),
    "ip_len_delta": (9, "PKT_LENGTH"),
    "udp_len_delta": (9, "PKT_LENGTH"),
    "cut": (9, "PKT_LENGTH"),
    "magic": (10, "PKT_PAYLOAD"),
    "version": (10, "PKT_PAYLOAD"),
    "nchan": (10, "PKT_PAYLOAD"),
}


def checked(fault, seq=77):
    powers = (np.arange(NCHAN) * 5 + seq).astype(np.uint8)
    data, tuser = build_frame(powers, seq, NCHAN, LINK, fault)
    (item,) = split_frames(frame_beats(data, tuser, 0, 0, np.random.default_rng(1)))
    return check_frame(item, NCHAN, CONFIG)


# FRAME FAULTS
@pytest.mark.parametrize("cause", DROP_CAUSES)
def test_every_drawn_fault_drops_under_its_cause(cause):
    draw = Draw(1)
    for _ in range(40):
        fault = frame_fault(draw, cause)
        assert set(fault) <= FAULT_KEYS
        assert checked(fault)[0] in EXPECTED_CAUSE[cause], fault


def test_two_causes_drop_under_the_first_in_check_order():
    draw = Draw(2)
    pairs = 0
    for _ in range(300):
        fault = bad_frame(draw)
        pairs += len(fault) > 1
        assert checked(fault)[0] == min(RULE[key] for key in fault)[1], fault
    assert pairs > 50


def test_ignored_fields_leave_the_frame_valid():
    draw = Draw(3)
    for _ in range(100):
        fault = valid_variation(draw)
        cause, seq, powers = checked({key: value for key, value in fault.items() if key != "noise"})
        assert cause is None and seq == 77, fault


def test_injected_numbers_reach_every_rule():
    draw = Draw(4)
    offsets = [injected_number(draw, 5) for _ in range(500)]
    assert any(offset < -8 for offset in offsets)
    assert any(-8 <= offset <= 0 for offset in offsets)
    assert any(2 <= offset <= 7 for offset in offsets)
    assert any(8 <= offset <= 12 for offset in offsets)
    assert any(offset > 12 for offset in offsets)
    assert all(offset != 1 for offset in offsets)


# DRAWN CASES
@pytest.mark.parametrize("seed", range(1, 41))
def test_packet_case_keeps_its_constraints(seed):
    case = random_packet_case(seed)
    plan = case["plan"]
    change = case["plans"][0]
    second = dict(plan)
    second.update(change["plan"])
    fe = case["fe"]
    period = case["period"]
    assert case["variant"] == "pkt"
    assert all(error["kind"] not in ("short", "long") for error in case["errors"])

    # Deadline phase between the arrivals of the slot grid
    if fe["period"]:
        phase = fe["timeout"] % period
        assert ARRIVAL_SPREAD + DEADLINE_MARGIN <= phase <= period - DEADLINE_MARGIN
        assert case["deadline_margin"] == DEADLINE_MARGIN
        # A gap ends before the deadline, or is a pause that ends between two fill deadlines
        for gap in case["timing"]["gaps"]:
            if gap["idle"] > fe["timeout"] - DEADLINE_MARGIN:
                past = (gap["idle"] - fe["timeout"]) % period
                assert gap["idle"] > fe["timeout"]
                assert DEADLINE_MARGIN <= past <= period - DEADLINE_MARGIN

    # Early packets stay within the window or one slide of it
    for error in case["errors"]:
        if error["kind"] == "displace" and error["by"] < 0:
            assert 2 <= -error["by"] <= 7 + fe["gap_fill_max"]

    # One renumbering at most, after the blanking of the change
    renumbers = [e for e in case["errors"] if e["kind"] == "restart" or (e["kind"] == "skip" and e["count"] > 7 + fe["gap_fill_max"])]
    assert len(renumbers) <= 1
    delay = second_delay(plan, second, case["band"]["max_delay"])
    change_end = change["after"] + blank_slots(second, delay)
    for error in renumbers:
        assert error["at"] > change_end

    # Nothing disturbs the slots of the spread plan writes
    quiet = range(change["after"] - change["spread"], change["after"] + 1)
    packet = case["packet"]
    touched = [e["at"] for e in case["errors"]] + [o["at"] for o in case["timing"]["outages"]]
    touched += [g["at"] for g in case["timing"]["gaps"]] + [i["after"] for i in packet["inject"]]
    assert not set(touched) & set(quiet)
    if "reset" in packet:
        assert packet["reset"]["at"] < min(touched, default=packet["reset"]["at"] + 1)
        assert packet["reset"]["byte"] % 8 == 0
    for item in packet["faults"] + packet["inject"]:
        assert set(item) - {"at", "after", "seq_offset", "gap"} <= FAULT_KEYS

    # Registers read under traffic are never the plan's change slot
    assert all(access["after"] not in quiet or access["kind"] == "W" for access in case["accesses"])
    assert "gap_pct" not in case["bench"]


def test_packet_draws_differ_by_attempt():
    assert random_packet_case(5, 0) != random_packet_case(5, 1)
    assert random_packet_case(5, 1) == random_packet_case(5, 1)


# SPREAD PLAN WRITES
def test_spread_plan_writes_leave_apply_alone_in_the_change_slot():
    case = {
        "name": "spread",
        "variant": "pkt",
        "slots": 60,
        "period": 400,
        "plan": {"ndm": 32, "w": 4},
        "plans": [{"after": 40, "plan": {"decim": 2, "w": 6}, "spread": 10}],
    }
    builder = CaseBuilder(case, "pkt")
    builder.build_sky()
    builder.build_schedule()
    insert_frames(builder)
    builder.build_regops()
    later = [op for op in builder.regops if op.ord >= 30]
    apply = [op for op in later if op.addr == P.REG_CTRL]
    assert [op.ord for op in apply] == [40]
    shadow = [op for op in later if op.addr != P.REG_CTRL]
    assert all(30 <= op.ord < 40 for op in shadow)
    per_slot = np.bincount([op.ord - 30 for op in shadow], minlength=10)
    assert per_slot.max() - per_slot.min() <= 1
    assert sum(1 for op in shadow if op.addr >= P.REG_COEF_BASE) == NCHAN - 1  # the lowest channel's COEF is 0


# DEADLINE MARGIN
def test_front_end_records_arrivals_and_deadlines():
    config = P.FrontEndConfig(period=400, timeout=150, dst_ip=LINK.dst_ip, dst_port=LINK.dst_port)
    fe = PacketFrontEnd(NCHAN, config, P.Counters())

    def receive(ordinal, seq, end):
        powers = np.zeros(NCHAN, dtype=np.uint8)
        data, tuser = build_frame(powers, seq, NCHAN, LINK)
        (item,) = split_frames(frame_beats(data, tuser, end - 11, 0, np.random.default_rng(0)))
        fe.receive(item)

    receive(0, 10, 1000)
    fe.watchdog_fill(None)
    receive(1, 12, 1900)
    assert fe.deadlines == [1550]
    assert fe.arrivals == [(1000, (None, 1550)), (1900, (1950, 2450))]


def margin_warnings(arrivals, deadlines, cluster_decisions=()):
    front_end = SimpleNamespace(arrivals=arrivals, deadlines=deadlines, cluster_decisions=list(cluster_decisions))
    result = SimpleNamespace(front_end=front_end)
    ends = [end for end, _ in arrivals]
    builder = SimpleNamespace(case={"deadline_margin": 100}, warnings=[], result=result, ends=ends)
    CaseBuilder.check_deadlines(builder)
    return builder.warnings


def test_deadline_margin_counts_only_deadlines_a_frame_can_meet():
    # 1550 is replaced by the arrival at 1400 before it is reached
    assert margin_warnings([(1000, (None, 1550)), (1400, (1550, 1950)), (1560, (1950, 1950))], []) == []
    assert margin_warnings([(1000, (None, 1550)), (1500, (1550, 1950))], []) != []
    assert margin_warnings([(1000, (None, 1550)), (1600, (1950, 2000))], [1550]) != []
    assert margin_warnings([(1000, (None, 1550)), (1700, (1950, 2000))], [1550]) == []
    assert margin_warnings([(1000, (None, 1050))], []) != []


def test_fill_limit_reached_before_the_last_frame_is_refused():
    arrivals = [(1000, (None, 1550)), (9000, (9550, 9550))]
    assert margin_warnings(arrivals, [1550], [4000]) != []
    assert margin_warnings(arrivals, [1550], [9900]) == []
