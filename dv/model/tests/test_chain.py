import json
from pathlib import Path

import pytest

from igz_model.gen import generate
from igz_model.params import CNT

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"

BASE = {
    "build": "test",
    "slots": 300,
    "period": 400,
    "band": {"f_lo": 1200, "f_hi": 1500, "max_delay": 120},
    "plan": {"w": 4},
}


def case(**extra):
    out = json.loads(json.dumps(BASE))
    out.update(extra)
    return out


def records(out):
    rows = []
    for line in (out / "records.txt").read_text().split():
        rows.append(int(line, 16))
    pairs = list(zip(rows[0::2], rows[1::2]))
    return [
        {
            "count": b0 & ((1 << 48) - 1),
            "dm": (b0 >> 48) & 0x3FF,
            "width": (b0 >> 58) & 7,
            "snr": (b1 & 0xFFFF) / 256,
            "size": (b1 >> 16) & 0xFFFF,
            "flags": (b1 >> 32) & 0x1F,
            "dm_lo": (b1 >> 40) & 0x3FF,
            "dm_hi": (b1 >> 50) & 0x3FF,
        }
        for b0, b1 in pairs
    ]


def counters(out):
    values = {}
    for line in (out / "counters.txt").read_text().splitlines():
        index, value = line.split()
        values[int(index)] = int(value, 16)
    return values


@pytest.mark.parametrize("trial,width", [(30, 2), (50, 8), (12, 1)])
def test_clean_pulse_found_at_its_trial(tmp_path, trial, width):
    builder, meta = generate(
        case(seed=trial, pulses=[{"at": 220, "trial": trial, "width": width, "amplitude": 3.0}]), tmp_path
    )
    found = records(tmp_path)
    assert len(found) == 1
    record = found[0]
    assert abs(record["dm"] - trial) <= 1
    assert record["dm_lo"] <= trial <= record["dm_hi"]
    assert 1220 - 2 <= record["count"] <= 1220 + 2
    assert record["snr"] > 8
    assert meta["triggers"] == 1
    assert not builder.warnings


def test_noise_alone_gives_no_record(tmp_path):
    generate(case(seed=4), tmp_path)
    assert records(tmp_path) == []
    values = counters(tmp_path)
    assert values[CNT["FE_SPECTRA"]] == 300
    assert values[CNT["CL_TRIGGERS"]] == 0


def test_bundle_files_and_format(tmp_path):
    builder, meta = generate(case(seed=5, pulses=[{"at": 220, "trial": 20, "width": 2, "amplitude": 3.0}]), tmp_path)
    for name in ("meta.txt", "regs.txt", "input.txt", "records.txt", "triggers.txt", "counters.txt"):
        assert (tmp_path / name).exists()
    keys = dict(line.split() for line in (tmp_path / "meta.txt").read_text().splitlines())
    assert keys["nchan"] == "32" and keys["variant"] == "stream" and keys["sink_stall"] == "0"
    beats = (tmp_path / "input.txt").read_text().splitlines()
    assert len(beats) == 300 * 4
    idle, tlast, tuser, tdata = beats[3].split()
    assert tlast == "1" and len(tuser) == 12 and len(tdata) == 16
    assert int(beats[0].split()[2], 16) == 1000
    # Channel 8k + i of beat k sits in bits 8i + 7 .. 8i
    powers = builder.sky.powers(0)
    for k in range(4):
        word = int(beats[k].split()[3], 16)
        for i in range(8):
            assert (word >> (8 * i)) & 0xFF == powers[8 * k + i]
    ops = (tmp_path / "regs.txt").read_text().splitlines()
    assert ops[-1].split()[:4] == ["-1", "W", "008", "00000001"]
    for line in (tmp_path / "triggers.txt").read_text().splitlines():
        ordinal, bound = line.split()
        assert 0 <= int(ordinal) < 300 and int(bound) > 0


def test_cw_channels_flagged_by_sk(tmp_path):
    cw = {"channels": [1, 5, 9, 13, 17, 21, 25, 29], "amplitude": 3.0, "period": 16, "duty": 0.5}
    plan = {"w": 4, "sk_en": True, "sk_log2m": 6, "sk_lo": 1.005, "sk_hi": 1.026}
    generate(case(seed=6, plan=plan, rfi={"cw": cw}), tmp_path)
    values = counters(tmp_path)
    blocks = 300 // 64
    assert values[CNT["RFI_SK_FLAG"]] == 8 * blocks


def test_impulses_blanked_without_sk_flags(tmp_path):
    plan = {"w": 4, "sk_en": True, "sk_log2m": 6, "sk_lo": 1.005, "sk_hi": 1.026, "impulse": True, "zerodm": True}
    generate(case(seed=7, plan=plan, rfi={"impulses": {"every": 100, "amplitude": 5.0, "offset": 50}}), tmp_path)
    values = counters(tmp_path)
    assert values[CNT["RFI_IMPULSE"]] == 3
    assert values[CNT["RFI_SK_FLAG"]] == 0


def test_zero_dm_removes_a_dm0_pulse(tmp_path):
    pulse = [{"at": 220, "trial": 0, "width": 2, "amplitude": 3.0}]
    generate(case(seed=8, pulses=pulse, plan={"w": 4, "zerodm": False}), tmp_path / "off")
    generate(case(seed=8, pulses=pulse, plan={"w": 4, "zerodm": True}), tmp_path / "on")
    assert [r["dm"] for r in records(tmp_path / "off")] == [0]
    assert records(tmp_path / "on") == []


def test_outage_fills_and_trigger_bound(tmp_path):
    builder, meta = generate(
        case(
            seed=9,
            pulses=[{"at": 200, "trial": 30, "width": 2, "amplitude": 3.0}],
            timing={"outages": [{"at": 201, "length": 8}]},
        ),
        tmp_path,
    )
    values = counters(tmp_path)
    assert values[CNT["FE_TIMEOUT_FILL"]] >= 8
    assert values[CNT["FE_LATE"]] == 0
    assert meta["triggers"] == 1 and not builder.warnings


def test_every_case_file_parses():
    names = sorted(p.stem for p in CASES.glob("*.json"))
    assert len(names) >= 20
    for path in CASES.glob("*.json"):
        data = json.loads(path.read_text())
        assert data["name"] == path.stem
        assert data["slots"] > 0


def test_results_do_not_depend_on_start_state():
    from igz_model.gen import CaseBuilder
    from igz_model.model import run

    builder = CaseBuilder(case(seed=10, pulses=[{"at": 220, "trial": 40, "width": 4, "amplitude": 3.0}]))
    builder.build_sky()
    builder.build_schedule()
    builder.build_regops()
    builder.build_beats()
    outs = []
    for seed in (0, 99):
        result = run(builder.nchan, builder.ndm_max, builder.beats, builder.regops, drain=20000, seed=seed)
        outs.append(([r.beats() for r in result.records], result.counters))
    assert outs[0] == outs[1]
    assert outs[0][0]


def test_a_restart_decided_while_the_clusterer_changes_is_flagged(tmp_path):
    from types import SimpleNamespace

    from igz_model.gen import CLUSTER_MARGIN, CaseBuilder

    builder, meta = generate(case(seed=3, pulses=[{"at": 220, "trial": 30, "width": 2, "amplitude": 3.0}]), tmp_path)
    assert meta["triggers"] == 1
    changes = builder.result.cluster_changes  # the cluster comes, and goes when it fires
    assert len(changes) == 2 and all(first < last for first, last in changes)
    first, last = changes[-1]

    front_end = SimpleNamespace(restart_decisions=[(first - 1, True, first + 500), (last + CLUSTER_MARGIN + 1, False, last + 900)])
    assert CaseBuilder.uncertain_restarts(None, front_end, [(first, last)], []) == []

    # Data sent before the earlier deadline makes the outcome moot
    front_end.restart_decisions.append((last + CLUSTER_MARGIN, False, last + 900))
    assert CaseBuilder.uncertain_restarts(None, front_end, [(first, last)], [last + 899]) == []
    assert CaseBuilder.uncertain_restarts(None, front_end, [(first, last)], [last + 900]) == [last + CLUSTER_MARGIN]


def test_an_uncertain_restart_is_flagged_only_when_the_other_decision_changes_the_outcome(tmp_path):
    # In both cases late spectra come while the pulse's cluster is made. In
    # deadline_miss each one is filled whichever way the restart goes, and
    # in deadline_straddle with its pulse in slot 250, among the late
    # spectra, the other decision changes what is accepted.
    miss, _ = generate(json.loads((CASES / "deadline_miss.json").read_text()), tmp_path / "miss")
    uncertain = miss.uncertain_restarts(
        miss.result.front_end,
        miss.result.cluster_changes,
        sorted(s.cycle for s in miss.result.spectra_out if not s.fill),
    )
    assert uncertain and miss.warnings == []
    flipped = miss.run_model(miss.drain, miss.stall, flips={0: uncertain})
    assert miss.model_outcome(flipped) == miss.model_outcome(miss.result)

    case = json.loads((CASES / "deadline_straddle.json").read_text())
    case["pulses"][0]["at"] = 250
    straddle, _ = generate(case, tmp_path / "straddle")
    assert any("depends on when the clusterer changes" in warning for warning in straddle.warnings)
