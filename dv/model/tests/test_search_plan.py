import re
from pathlib import Path

from igz_model.targets import SEARCH_PLAN, SK_SPREAD, search_plan

INTERFACE = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"
FIELDS = {
    "NORM_SHIFT": "norm_shift",
    "NORM_GAIN": "norm_gain",
    "SNR_THR": "snr_thr",
    "SNR_RATE": "snr_rate",
    "SNR_WARM": "snr_warm",
    "SK_EN": "sk_en",
    "SK_LOG2M": "sk_log2m",
    "ZERODM_EN": "zerodm",
    "IMPULSE_EN": "impulse",
    "IMPULSE_THRESH": "impulse_thresh",
    "W": "w",
    "STORM_HITS": "storm_hits",
    "STORM_BATCHES": "storm_batches",
}


def documented_plan():
    """Values of the table in the section Search plan. A single value stands for every field of its row."""
    text = INTERFACE.read_text()
    section = text[text.index("\nSearch plan\n") :]
    section = section[: section.index("\nLatency\n")]
    rows = re.findall(r"^   \* - (.+)\n     - (.+)$", section, re.MULTILINE)
    values = {}
    for names, cell in rows:
        numbers = re.findall(r"-?\d+(?:\.\d+)?", re.sub(r"\(.*?\)", "", cell))
        names = re.findall(r"``(\w+)``", names)
        numbers += numbers[-1:] * (len(names) - len(numbers))
        for name, number in zip(names, numbers):
            values[name] = float(number)
    return values


def test_script_plan_is_the_documented_plan():
    documented = documented_plan()
    assert documented["SK_LO"] == documented["SK_HI"] == SK_SPREAD
    for name, key in FIELDS.items():
        assert documented[name] == float(SEARCH_PLAN[key]), name
    assert set(FIELDS.values()) == set(SEARCH_PLAN)


def test_search_plan_keeps_reset_values_elsewhere():
    plan = search_plan(1024, 8, 8, 0.5, 1.5)
    assert plan["dmwin"] == 4 and plan["span_max"] == 256
    assert plan["snr_warm"] == 8 and plan["storm_hits"] == SEARCH_PLAN["storm_hits"]
