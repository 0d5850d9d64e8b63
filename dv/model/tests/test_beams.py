import json

import numpy as np
import pytest

from igz_model import params as P
from igz_model.dedisp import Dedisperser
from igz_model.frontend import Spectrum
from igz_model.gen import generate
from igz_model.norm import Normalizer, PlanGate, Sample
from igz_model.params import Counters, Registers

PULSES = [
    [{"at": 150, "trial": 5, "width": 2, "amplitude": 3.0}, {"at": 185, "trial": 30, "width": 1, "amplitude": 3.5}],
    [{"at": 160, "trial": 20, "width": 1, "amplitude": 3.0}],
    [{"at": 170, "trial": 31, "width": 4, "amplitude": 3.0}],
    [{"at": 180, "trial": 0, "width": 8, "amplitude": 3.0}],
]

BASE = {
    "beams": 4,
    "slots": 200,
    "period": 1600,
    "band": {"f_lo": 1200, "f_hi": 1500, "max_delay": 100},
    "plan": {"w": 4},
}


def case(**extra):
    out = json.loads(json.dumps(BASE))
    out.update(extra)
    return out


def lines(path):
    return (path).read_text().split("\n")[:-1]


def beam_records(out, beam):
    found = []
    for line in lines(out / "records.txt"):
        beat0, beat1 = (int(word, 16) for word in line.split())
        if (beat0 >> 61) & 3 == beam:
            found.append((beat0, beat1))
    return found


def beam_counters(out):
    values = {}
    for line in lines(out / "beam_counters.txt"):
        beam, index, value = line.split()[:3]
        values[(int(beam), int(index))] = int(value, 16)
    return values


def counters(out):
    values = {}
    for line in lines(out / "counters.txt"):
        index, value = line.split()[:2]
        values[int(index)] = int(value, 16)
    return values


def test_records_carry_the_beam_and_every_beam_finds_its_pulse(tmp_path):
    beams = [{"pulses": pulses} for pulses in PULSES]
    builder, meta = generate(case(beam=beams), tmp_path)
    assert not builder.warnings
    for beam, pulses in enumerate(PULSES):
        found = beam_records(tmp_path, beam)
        assert len(found) == len(pulses)
        assert [(beat0 >> 48) & 0x3FF for beat0, _ in found] == [pulse["trial"] for pulse in pulses]
    triggers = [line.split() for line in lines(tmp_path / "triggers.txt")]
    assert sorted(int(beam) for _, _, beam in triggers) == [0, 0, 1, 2, 3]
    first = [int(line.split()[2], 16) >> 48 for line in lines(tmp_path / "input.txt") if line.split()[0] != "0"]
    assert first[:4] == [0, 1, 2, 3]


@pytest.mark.parametrize(
    "others",
    [
        {"interleave": {"phase": "random"}},
        {"interleave": {"idle": [1, 2, 3]}},
        {
            "interleave": {"phase": [0, 150, 1100, 1500]},
            "beam_faults": [
                {"errors": [{"at": 60, "kind": "skip", "count": 8}], "timing": {"outages": [{"at": 100, "length": 5}]}},
                {"errors": [{"at": 80, "kind": "restart", "count": 7}], "rfi": {"impulses": {"every": 37}}},
                {"flood": {"from": 120, "length": 30, "amplitude": 8.0}, "count_step": 2},
            ],
        },
    ],
)
def test_a_beams_records_do_not_depend_on_the_other_beams(tmp_path, others):
    beams = [{"pulses": pulses} for pulses in PULSES]
    generate(case(beam=beams), tmp_path / "alone")
    faults = others.pop("beam_faults", [{}, {}, {}])
    for beam, fault in enumerate(faults, start=1):
        beams[beam].update(fault)
    builder, _ = generate(case(beam=beams, **others), tmp_path / "mixed")
    assert beam_records(tmp_path / "mixed", 0) == beam_records(tmp_path / "alone", 0)
    alone = beam_counters(tmp_path / "alone")
    mixed = beam_counters(tmp_path / "mixed")
    assert all(mixed[(0, index)] == alone[(0, index)] for index in P.BCNT.values())


def test_per_beam_counters_add_up_to_the_global_ones(tmp_path):
    beams = [
        {},
        {"errors": [{"at": 30, "kind": "short"}, {"at": 50, "kind": "long"}]},
        {"errors": [{"at": 40, "kind": "skip", "count": 3}, {"at": 90, "kind": "duplicate"}]},
        {"timing": {"outages": [{"at": 70, "length": 2}]}},
    ]
    builder, _ = generate(case(slots=120, beam=beams), tmp_path)
    per_beam = beam_counters(tmp_path)
    total = counters(tmp_path)
    assert per_beam[(1, P.BCNT["FE_SHORT"])] == 1 and per_beam[(1, P.BCNT["FE_LONG"])] == 1
    assert per_beam[(2, P.BCNT["FE_GAP_FILL"])] == 3 and per_beam[(2, P.BCNT["FE_LATE"])] == 1
    assert [per_beam[(beam, P.BCNT["FE_SHORT"])] for beam in (0, 2, 3)] == [0, 0, 0]
    assert [per_beam[(beam, P.BCNT["FE_GAP_FILL"])] for beam in (0, 1, 3)] == [0, 0, 0]
    for name in ("FE_SPECTRA", "FE_SHORT", "FE_LONG", "FE_LATE", "FE_GAP_FILL", "FE_TIMEOUT_FILL", "CL_RECORDS"):
        assert total[P.CNT[name]] == sum(per_beam[(beam, P.BCNT[name])] for beam in range(4))
    assert total[P.CNT4["FE_SLOT_DROP"]] == 0 and total[P.CNT4["PKT_BEAM"]] == 0
    assert per_beam[(3, P.BCNT["FE_TIMEOUT_FILL"])] == per_beam[(0, P.BCNT["FE_TIMEOUT_FILL"])] + 2


def test_a_payload_beam_id_past_the_beams_is_dropped_under_its_own_cause(tmp_path):
    pytest.importorskip("scapy")
    beams = [{}, {"packet": {"faults": [{"at": 20, "beam": 4}, {"at": 30, "beam": 255}]}}, {}, {}]
    builder, _ = generate(case(slots=60, beam=beams), tmp_path, "pkt")
    total = counters(tmp_path)
    per_beam = beam_counters(tmp_path)
    assert total[P.CNT4["PKT_BEAM"]] == 2
    assert total[P.CNT["PKT_FRAMES"]] == 240
    assert per_beam[(1, P.BCNT["FE_SPECTRA"])] == 58
    assert per_beam[(0, P.BCNT["FE_SPECTRA"])] == 60


def test_validation_divides_the_limits_by_the_beams():
    counters = Counters(P.CNT4)
    regs = Registers(32, 128, 4)
    regs.write(P.REG_COEF_BASE, 10 << 16, counters)
    regs.write(P.REG_PLAN_NDM, 48, counters)
    assert regs.write(P.REG_CTRL, P.CTRL_APPLY, counters) is None
    assert regs.status_cause == P.CAUSE_NDM
    regs.write(P.REG_PLAN_NDM, 32, counters)
    regs.write(P.REG_COEF_BASE, 17 << 16, counters)  # 17 x 31 = 527, over 512 - 8
    assert regs.write(P.REG_CTRL, P.CTRL_APPLY, counters) is None
    assert regs.status_cause == P.CAUSE_DELAY
    regs.write(P.REG_COEF_BASE, 16 << 16, counters)  # 496 + 8 fits
    assert regs.write(P.REG_CTRL, P.CTRL_APPLY, counters) is not None


# PLAN SWITCH
def plan_of(decim, epoch, nchan=4):
    regs = Registers(nchan, 128, 4)
    regs.shadow[P.REG_PLAN_NDM] = 16
    regs.shadow[P.REG_PLAN_DECIM] = decim
    plan = regs.decode()
    plan.epoch = epoch
    return plan


def spectrum(count, nchan=4):
    return Spectrum(count, np.full(nchan, 60 + count % 7, dtype=np.uint8), False, False, 0, count)


def norms(beams=3, nchan=4):
    gate = PlanGate()
    return gate, [Normalizer(nchan, Counters(P.CNT4), gate=gate) for _ in range(beams)]


@pytest.mark.parametrize("new_decim", [1, 2])
def test_the_first_batch_boundary_of_any_beam_switches_every_beam(new_decim):
    gate, (a, b, c) = norms()
    old = plan_of(1, 1)
    gate.pending = old
    samples = {a: [], b: [], c: []}
    for count in range(6):
        samples[a].append(a.push(spectrum(count)))
    for count in range(2):
        samples[b].append(b.push(spectrum(count)))
    for count in range(4):
        samples[c].append(c.push(spectrum(count)))
    assert [s.epoch for s in samples[a]] == [1] * 6
    new = plan_of(new_decim, 0)
    gate.pending = new

    # Beam a is at t = 6 and beam b at t = 2, inside their batches: neither switches
    samples[a].append(a.push(spectrum(6)))
    samples[b].append(b.push(spectrum(2)))
    assert gate.pending is new and a.plan is old and b.plan is old

    # Beam c starts a batch at t = 4: every beam switches here
    first = c.push(spectrum(4))
    assert gate.pending is None
    assert a.plan is new and b.plan is new and c.plan is new
    later = [b.push(spectrum(count)) for count in range(3, 3 + 2 * new_decim)]
    later = [s for s in later if s is not None]
    assert [s.t for s in later][:1] == [3]
    assert all(s.epoch == 0 for s in later)
    if new_decim == 1:
        assert first.epoch == 0 and b.j == 5
    else:
        assert first is None and later[0].restart and b.j == 2


def test_a_batch_caught_inside_carries_the_new_epoch_and_the_new_delays():
    rng = np.random.default_rng(3)
    dd = Dedisperser(4, rng, depth=512, upward=True)
    gate, (a, b) = norms(2)
    gate.pending = plan_of(1, 1)
    b.push(spectrum(0))
    lanes = []
    for count in range(2):
        sample = a.push(spectrum(count))
        lanes.append(sample)
    gate.pending = plan_of(2, 0)
    b.push(spectrum(1))
    b.push(spectrum(2))
    b.push(spectrum(3))
    b.push(spectrum(4))  # beam b starts a batch: a is caught at t = 2
    assert a.plan.epoch == 0 and a.group is None
    for count in range(2, 6):
        sample = a.push(spectrum(count))
        if sample is not None:
            lanes.append(sample)
    assert [s.t for s in lanes] == [0, 1, 2, 3]
    assert [s.epoch for s in lanes] == [1, 1, 0, 0]
    sweep = None
    for sample in lanes:
        sweep = dd.push(sample, sample.plan, None)
    assert sweep.batch.epoch == 0 and sweep.batch.restart
    assert dd.plan is lanes[-1].plan
    assert list(sweep.order) == list(range(16))


def test_every_sweep_runs_upward_at_four_beams():
    rng = np.random.default_rng(1)
    dd = Dedisperser(4, rng, depth=512, upward=True)
    plan = plan_of(1, 1)
    plan.coef = np.array([0, 1 << 16, 2 << 16, 3 << 16])
    orders = []
    zeros = np.zeros(4, dtype=np.int64)
    for t in range(12):
        made = dd.push(Sample(t, t, False, False, 1, zeros, zeros, plan), plan, None)
        if made is not None:
            orders.append(list(made.order))
    assert orders == [list(range(16))] * 3


def test_a_source_that_outruns_its_share_is_flagged_unless_unchecked(tmp_path):
    beams = [{}, {}, {"count_step": 3}, {}]
    builder, _ = generate(case(slots=120, period=800, beam=beams), tmp_path / "checked")
    assert any(warning.startswith("beam 2:") for warning in builder.warnings)
    assert not any(warning.startswith(("beam 0:", "beam 1:", "beam 3:")) for warning in builder.warnings)
    builder, _ = generate(case(slots=120, period=800, beam=beams, unchecked_beams=[2]), tmp_path / "unchecked")
    assert not builder.warnings
    meta = (tmp_path / "unchecked" / "meta.txt").read_text()
    assert "unchecked_beams 2\n" in meta
    ranged = [line.split() for line in lines(tmp_path / "unchecked" / "beam_counters.txt") if line.startswith("2 ")]
    assert all(len(row) == 4 for row in ranged)
    records = lines(tmp_path / "unchecked" / "records.txt")
    assert all((int(line.split()[0], 16) >> 61) & 3 != 2 for line in records)


def test_a_beams_records_do_not_depend_on_the_other_beams_packets(tmp_path):
    pytest.importorskip("scapy")
    beams = [{"pulses": pulses} for pulses in PULSES]
    generate(case(beam=beams, interleave={"idle": [1, 2, 3]}), tmp_path / "alone", "pkt")
    beams[1]["errors"] = [{"at": 60, "kind": "displace", "by": 3}, {"at": 90, "kind": "restart", "count": 3}]
    beams[2]["packet"] = {"faults": [{"at": 50, "bad_csum": True}, {"at": 51, "beam": 7}]}
    beams[3]["timing"] = {"outages": [{"at": 100, "length": 20}]}
    generate(case(beam=beams, interleave={"phase": "random"}), tmp_path / "mixed", "pkt")
    assert beam_records(tmp_path / "mixed", 0) == beam_records(tmp_path / "alone", 0)
    assert len(beam_records(tmp_path / "mixed", 0)) == 2
    alone = beam_counters(tmp_path / "alone")
    mixed = beam_counters(tmp_path / "mixed")
    assert all(mixed[(0, index)] == alone[(0, index)] for index in P.BCNT.values())


def test_a_stalled_sink_overflows_only_the_flooding_beams_fifo():
    from igz_model.beams import BeamSink, CounterSet
    from igz_model.clus import Clusterer, Record

    counters = CounterSet(4)
    sink = BeamSink((1000, 5000), 4)
    clus = [Clusterer(counters.beam[beam], beam=beam) for beam in range(4)]

    def offer(beam, cycle):
        record = Record(count=cycle, dm=1, width=0, snr=2000, size=1, dm_lo=1, dm_hi=1, beam=beam)
        sink.offer(beam, record, cycle, counters.beam[beam], clus[beam])

    for k in range(40):
        offer(0, 1000 + 10 * k)
    for k in range(5):
        offer(1, 2000 + 10 * k)
    offer(0, 7000)
    offer(1, 7000)
    assert counters.beam[0]["CL_FIFO_DROP"] == 40 - 33
    assert counters.beam[1]["CL_FIFO_DROP"] == 0
    assert counters["CL_FIFO_DROP"] == 7
    flagged = [record.beam for record in sink.records if record.overflow]
    assert flagged == [0]
    assert sink.records[-2].overflow and not sink.records[-1].overflow


def test_a_payload_on_full_slots_counts_in_pkt_full_and_its_beams_slot_drops():
    from types import SimpleNamespace

    from igz_model.beams import CounterSet, run_beams

    fe = run_beams(32, 128, 4, [], [], variant="pkt").front_end[2]
    counters = CounterSet(4)
    fe.counters = counters.beam[2]
    fe.slot_limit = 0
    item = SimpleNamespace(claim=0, end=10, ordinal=0)
    assert fe.receive_payload(item, 5, np.zeros(32, dtype=np.uint8)) == []
    table = counters.table()
    assert table[P.CNT4["PKT_FULL"]] == 1 and table[P.CNT4["FE_SLOT_DROP"]] == 1
    assert table[P.beam_counter_index(2, "FE_SLOT_DROP")] == 1
    assert table[P.beam_counter_index(1, "FE_SLOT_DROP")] == 0


def test_each_beams_late_packets_follow_its_own_fills():
    pytest.importorskip("scapy")
    from igz_model.beams import run_beams
    from igz_model.model import RegOp
    from igz_model.packet import Link, build_frame, frame_beats

    link = Link()
    rng = np.random.default_rng(4)
    regops = [
        RegOp(-1, "W", P.REG_FE_DST_IP, link.dst_ip),
        RegOp(-1, "W", P.REG_FE_DST_PORT, link.dst_port),
        RegOp(-1, "W", P.REG_FE_GAP, 15),
        RegOp(-1, "W", P.REG_FE_PERIOD, 800),
        RegOp(-1, "W", P.REG_FE_TIMEOUT, 200),
    ]

    # Beam 0 pauses for six periods between its numbers 10 and 11, beam 1 runs on
    sends = []
    for k in range(36):
        sends.append((1000 + 800 * k, 1, 50 + k))
    for k in range(30):
        sends.append((1400 + 800 * k + (4800 if k else 0), 0, 10 + k))
    beats = []
    cycle = -1
    for start, beam, number in sorted(sends):
        data, tuser = build_frame(np.full(32, number, dtype=np.uint8), number, 32, link, {"beam": beam})
        frame = frame_beats(data, tuser, start - cycle - 1, 0, rng)
        cycle = start + len(frame) - 1
        beats.extend(frame)

    result = run_beams(32, 128, 4, beats, regops, variant="pkt")
    paused, running = result.beam_counters[0], result.beam_counters[1]
    fills = paused["FE_TIMEOUT_FILL"]
    assert fills == 6
    assert paused["FE_LATE"] == fills and paused["FE_SPECTRA"] == 30 - fills
    assert paused["FE_STRAY"] == 0 and paused["FE_GAP_FILL"] == 0
    assert running["FE_SPECTRA"] == 36 and running["FE_LATE"] == 0 and running["FE_TIMEOUT_FILL"] == 0


def test_each_beams_late_packets_restart_by_its_own_clusterer(monkeypatch):
    pytest.importorskip("scapy")
    from igz_model.beams import run_beams
    from igz_model.model import RegOp, Search
    from igz_model.packet import Link, build_frame, frame_beats

    # Beam 1's clusterer holds a cluster that never fires, beam 0's none
    monkeypatch.setattr(Search, "has_unfired_cluster", lambda search: search.beam == 1)
    link = Link()
    rng = np.random.default_rng(5)
    regops = [
        RegOp(-1, "W", P.REG_FE_DST_IP, link.dst_ip),
        RegOp(-1, "W", P.REG_FE_DST_PORT, link.dst_port),
        RegOp(-1, "W", P.REG_FE_GAP, 8),
        RegOp(-1, "W", P.REG_FE_PERIOD, 800),
        RegOp(-1, "W", P.REG_FE_TIMEOUT, 200),
    ]

    # Both beams pause for six periods between their numbers 10 and 11
    sends = []
    for beam in (0, 1):
        for k in range(30):
            sends.append((1400 + 400 * beam + 800 * k + (4800 if k else 0), beam, 10 + k))
    beats = []
    cycle = -1
    for start, beam, number in sorted(sends):
        data, tuser = build_frame(np.full(32, number, dtype=np.uint8), number, 32, link, {"beam": beam})
        frame = frame_beats(data, tuser, start - cycle - 1, 0, rng)
        cycle = start + len(frame) - 1
        beats.extend(frame)

    result = run_beams(32, 128, 4, beats, regops, variant="pkt")
    free, waiting = result.beam_counters[0], result.beam_counters[1]

    # Beam 0 loses the six numbers filled in the pause. Beam 1 restarts on
    # none of its late numbers, so its fills stay 4,600 cycles ahead of the
    # source until the fill limit of GAP_FILL_MAX = 8 (no plan is active),
    # and the number after them is taken as E.
    assert (free["FE_TIMEOUT_FILL"], free["FE_LATE"], free["FE_SPECTRA"]) == (6, 6, 24)
    assert (waiting["FE_TIMEOUT_FILL"], waiting["FE_LATE"], waiting["FE_SPECTRA"]) == (8, 8, 22)
    assert all(not restarted for _, restarted, _ in result.front_end[1].restart_decisions)
    assert all(restarted for _, restarted, _ in result.front_end[0].restart_decisions)
