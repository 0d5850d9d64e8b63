import copy
import json
import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import params as P
from .model import RegOp, run
from .stimulus import Band, Pulse, Sky, beats_of, coef_words, cold_plasma_coef, dm_step_for

DEFAULT_PLAN = {
    "ndm": None,  # NDM_MAX of the build
    "dm0": 0,
    "decim": 1,
    "norm_shift": 6,
    "norm_gain": 3.0,
    "dead_floor": 0,
    "dead_spectra": 256,
    "sk_en": False,
    "sk_log2m": 8,
    "sk_lo": 0.0,
    "sk_hi": 15.9997,
    "zerodm": False,
    "impulse": False,
    "impulse_thresh": 2.0,
    "snr_thr": 8.0,
    "snr_warm": 4,
    "snr_floor": 1,
    "w": 8,
    "dmwin": 4,
    "span_max": 256,
    "storm_hits": 64,
    "storm_batches": 4,
    "mask": [],
}

SWEEP_MARGIN = 4000  # cycles the bench waits beyond the last model activity


def fixed(value, frac, width):
    return max(0, min((1 << width) - 1, int(round(value * (1 << frac)))))


def plan_registers(plan, nchan):
    """(addr, data) writes of the shadow plan, COEF excluded."""
    mask_words = [0] * 8
    for channel in plan["mask"]:
        mask_words[channel >> 5] |= 1 << (channel & 31)
    regs = [
        (P.REG_PLAN_NDM, plan["ndm"]),
        (P.REG_PLAN_DM0, plan["dm0"]),
        (P.REG_PLAN_DECIM, plan["decim"]),
        (P.REG_PLAN_NORM, plan["norm_shift"] | fixed(plan["norm_gain"], 12, 16) << 16),
        (P.REG_PLAN_DEAD, plan["dead_floor"] | plan["dead_spectra"] << 16),
        (P.REG_PLAN_SK, plan["sk_log2m"] | int(plan["sk_en"]) << 8),
        (P.REG_PLAN_SK_BOUNDS, fixed(plan["sk_lo"], 12, 16) | fixed(plan["sk_hi"], 12, 16) << 16),
        (
            P.REG_PLAN_RFI,
            int(plan["zerodm"]) | int(plan["impulse"]) << 1 | fixed(plan["impulse_thresh"], 4, 8) << 8,
        ),
        (P.REG_PLAN_SNR, fixed(plan["snr_thr"], 8, 16) | plan["snr_warm"] << 16),
        (P.REG_PLAN_SNR_FLOOR, plan["snr_floor"]),
        (P.REG_PLAN_CLUS, plan["w"] | plan["dmwin"] << 16),
        (P.REG_PLAN_SPAN, plan["span_max"]),
        (P.REG_PLAN_STORM, plan["storm_hits"] | plan["storm_batches"] << 16),
    ]
    regs += [(P.REG_MASK_BASE + 4 * k, word) for k, word in enumerate(mask_words[: (nchan + 31) // 32])]
    return regs


@dataclass
class Schedule:
    """Input slots in sending order, with what each one carries."""

    counts: list = field(default_factory=list)
    rows: list = field(default_factory=list)  # sky row of each sent spectrum
    beats: list = field(default_factory=list)  # 0 for exact
    starts: list = field(default_factory=list)  # cycle of the first beat
    positions: list = field(default_factory=list)  # time slot of each send


class CaseBuilder:
    def __init__(self, case):
        self.case = case
        self.name = case.get("name", "case")
        self.nchan, self.ndm_max = P.BUILDS[case.get("build", "test")]
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.period = case.get("period", 400)
        self.slots = case["slots"]
        band = case.get("band", {})
        self.band = Band(band.get("f_lo", 1200.0), band.get("f_hi", 1500.0), self.nchan)
        base = dict(DEFAULT_PLAN)
        base["ndm"] = self.ndm_max
        base.update(case.get("plan", {}))
        self.plans = [(-1, base)]
        for change in case.get("plans", []):
            plan = dict(self.plans[-1][1])
            plan.update(change.get("plan", {}))
            self.plans.append((change["after"], plan))
        last_trial = base["dm0"] + base["ndm"] - 1
        if "dm_step" in band:
            self.dm_step = band["dm_step"]
        else:
            self.dm_step = dm_step_for(self.band, base["decim"], band.get("max_delay", 256), last_trial)
        self.coef_override = band.get("coef")
        self.regops = []
        self.warnings = []

    # PLANS AND COEF
    def coef_float(self, plan):
        if self.coef_override is not None:
            return np.asarray(self.coef_override, dtype=float)
        return cold_plasma_coef(self.band, self.dm_step, plan["decim"])

    def plan_at(self, slot):
        current = self.plans[0][1]
        for after, plan in self.plans:
            if after <= slot:
                current = plan
        return current

    def write_plan(self, ordinal, plan, previous):
        words = coef_words(self.coef_float(plan))
        old_words = None if previous is None else coef_words(self.coef_float(previous))
        for channel, word in enumerate(words):
            if old_words is None or old_words[channel] != word:
                self.regops.append(RegOp(ordinal, "W", P.REG_COEF_BASE + 4 * channel, int(word)))
        new_regs = plan_registers(plan, self.nchan)
        old_regs = None if previous is None else dict(plan_registers(previous, self.nchan))
        for addr, data in new_regs:
            if old_regs is None or old_regs.get(addr) != data:
                self.regops.append(RegOp(ordinal, "W", addr, data))
        self.regops.append(RegOp(ordinal, "W", P.REG_CTRL, P.CTRL_APPLY))

    # SKY
    def build_sky(self):
        noise = self.case.get("noise", {})
        sky = Sky(self.nchan, self.slots, noise.get("mean", 64.0), noise.get("sigma", 8.0), self.rng)
        self.pulses = []
        for item in self.case.get("pulses", []):
            plan = self.plan_at(item["at"])
            width = item.get("width", 1)
            if "snr" in item:
                amplitude = item["snr"] / math.sqrt(self.nchan * width * plan["decim"])
            else:
                amplitude = item["amplitude"]
            pulse = Pulse(item["at"], item["trial"], width, amplitude)
            trial = plan["dm0"] + pulse.trial
            delays_in = np.round(self.coef_float(plan) * trial * plan["decim"]).astype(np.int64)
            sky.add_pulse(pulse, delays_in, plan["decim"])
            self.pulses.append((pulse, plan))
        rfi = self.case.get("rfi", {})
        if "cw" in rfi:
            cw = rfi["cw"]
            sky.add_cw(cw["channels"], cw.get("amplitude", 3.0), cw.get("period", 16), cw.get("duty", 0.5))
        if "impulses" in rfi:
            imp = rfi["impulses"]
            sky.add_impulses(imp.get("every", 1000), imp.get("amplitude", 4.0), imp.get("offset", 0))
        for item in self.case.get("dead", []):
            sky.kill_channel(item["channel"], item["from"])
        if self.case.get("flood"):
            flood = self.case["flood"]
            rows = slice(flood["from"], flood["from"] + flood["length"])
            sky.data[rows, :] += flood.get("amplitude", 6.0) * sky.sigma
        self.sky = sky

    # SCHEDULE
    def build_schedule(self):
        case = self.case
        first = case.get("first_count", 1000)
        timing = case.get("timing", {})
        counts = [first + i for i in range(self.slots)]
        sent = [True] * self.slots
        beats = [0] * self.slots
        extra = {}  # slot -> list of extra sends after it: (count, row, beats)
        order = list(range(self.slots))

        for err in case.get("errors", []):
            at = err["at"]
            kind = err["kind"]
            if kind == "short":
                beats[at] = self.nchan // 8 - err.get("missing", 1)
            elif kind == "long":
                beats[at] = self.nchan // 8 + err.get("extra", 1)
            elif kind == "duplicate":
                extra.setdefault(at, []).append(at)
            elif kind == "swap":
                i = order.index(at)
                order[i], order[i + 1] = order[i + 1], order[i]
            elif kind == "skip":
                for k in range(at, self.slots):
                    counts[k] += err["count"]
            elif kind == "restart":
                base = err.get("count", 0)
                for k in range(at, self.slots):
                    counts[k] = base + (k - at)
            elif kind == "stray":
                counts[at] = (counts[at] + err["offset"]) & P.COUNT_MASK
            else:
                raise ValueError(f"unknown error kind {kind}")
        for outage in timing.get("outages", []):
            for k in range(outage["at"], outage["at"] + outage["length"]):
                sent[k] = False

        # Start cycle of every slot, sent or not
        starts = []
        cycle = case.get("lead_in", 2000)
        gaps = {g["at"]: g["idle"] for g in timing.get("gaps", [])}
        burst_period = {}
        for burst in timing.get("bursts", []):
            for k in range(burst["from"], burst["from"] + burst["count"]):
                burst_period[k] = burst["period"]
        jitter = timing.get("jitter", 0)
        for k in range(self.slots):
            cycle += gaps.get(k, 0)
            starts.append(cycle)
            step = burst_period.get(k, self.period)
            if jitter:
                step += int(self.rng.integers(-jitter, jitter + 1))
            cycle += step
        self.slot_starts = starts

        schedule = Schedule()
        for position, k in enumerate(order):
            if not sent[position]:
                continue
            sends = [(counts[k], k, beats[k], starts[position])]
            sends += [(counts[d], d, beats[d], None) for d in extra.get(k, [])]
            for count, row, nbeat, start in sends:
                schedule.counts.append(count)
                schedule.rows.append(row)
                schedule.beats.append(nbeat)
                schedule.starts.append(start)
                schedule.positions.append(position)
        self.schedule = schedule

    def build_beats(self):
        nbeats = self.nchan // 8
        timing = self.case.get("timing", {})
        beat_idle = timing.get("beat_idle", 0)
        out = []
        ends = []
        cycle = -1
        for index, (count, row, nbeat, start) in enumerate(
            zip(self.schedule.counts, self.schedule.rows, self.schedule.beats, self.schedule.starts)
        ):
            if start is None or start <= cycle + 1:
                start = cycle + 1 + nbeats
            idle_first = start - cycle - 1
            spectrum = beats_of(self.sky.powers(row), count, nbeats, nbeat, idle_first, beat_idle, self.rng)
            for beat in spectrum:
                cycle += 1 + beat[0]
            out.extend(spectrum)
            ends.append(cycle)
        self.beats = out
        self.ends = ends

    def build_regops(self):
        fe = self.case.get("fe", {})
        fe_period = fe.get("period", self.period)
        fe_timeout = fe.get("timeout", self.period // 4)
        self.fe_period = fe_period
        gap = fe.get("gap_fill_max", 8) | fe.get("resync_run", 1) << 8
        ops = [
            RegOp(-1, "R", P.REG_ID, P.ID_VALUE),
            RegOp(-1, "R", P.REG_BUILD, self.nchan | self.ndm_max << 16),
            RegOp(-1, "W", P.REG_FE_GAP, gap),
            RegOp(-1, "W", P.REG_FE_PERIOD, fe_period),
            RegOp(-1, "W", P.REG_FE_TIMEOUT, fe_timeout),
        ]
        self.regops = ops
        if not self.case.get("no_plan"):
            self.write_plan(-1, self.plans[0][1], None)
        for index in range(1, len(self.plans)):
            after, plan = self.plans[index]
            self.write_plan(self.ordinal_after_slot(after), plan, self.plans[index - 1][1])
        for item in self.case.get("writes", []):
            addr = P.__dict__["REG_" + item["reg"]] if isinstance(item["reg"], str) else item["reg"]
            self.regops.append(RegOp(self.ordinal_after_slot(item["after"]), "W", addr, item["data"]))
        for item in self.case.get("reads", []):
            addr = P.__dict__["REG_" + item["reg"]] if isinstance(item["reg"], str) else item["reg"]
            self.regops.append(
                RegOp(self.ordinal_after_slot(item["after"]), "R", addr, item["data"], item.get("mask", 0xFFFFFFFF))
            )

    def ordinal_after_slot(self, slot):
        """Spectra of the input sent before slot (by sky row), for a register ORD."""
        if slot < 0:
            return -1
        return sum(1 for position in self.schedule.positions if position < slot)

    # RUN AND WRITE
    def run(self):
        self.build_sky()
        self.build_schedule()
        self.build_regops()
        self.build_beats()
        stall = None
        stall_case = self.case.get("sink_stall")
        if stall_case:
            stall = (self.slot_starts[stall_case["from_slot"]], stall_case["cycles"])
        self.stall = stall
        probe = run(
            self.nchan, self.ndm_max, self.beats, self.regops, drain=10**7, stall=stall, seed=self.case.get("seed", 1)
        )
        last_fill = max([s.cycle for s in probe.spectra_out if s.source < 0] + [self.ends[-1]])
        self.drain = self.case.get("drain", 0) or (last_fill - self.ends[-1] + SWEEP_MARGIN)
        self.result = run(
            self.nchan,
            self.ndm_max,
            self.beats,
            self.regops,
            drain=self.drain,
            stall=stall,
            seed=self.case.get("seed", 1),
        )
        return self.result

    def trigger_lines(self):
        result = self.result
        ends = self.ends
        lines = []
        slack = self.case.get("trigger_slack", 0)
        for fire, done, plan in result.triggers:
            due = done.cycle
            ordinal = max(i for i, end in enumerate(ends) if end <= due) if ends[0] <= due else 0
            start_batch = fire.first & ~3
            origin = result.batch_done.get(start_batch, done).cycle
            nominal = self.case.get("nominal_period", self.fe_period or self.period)
            deadline = origin + (plan.clus_w + 8) * plan.decim * nominal + slack
            bound = deadline - ends[ordinal]
            if bound <= 0:
                self.warnings.append(f"trigger due at cycle {due} misses the bound ({bound})")
            lines.append((ordinal, bound))
        return lines

    def write(self, out):
        out = Path(out)
        out.mkdir(parents=True, exist_ok=True)
        result = self.result
        meta = {
            "name": self.name,
            "nchan": self.nchan,
            "ndm_max": self.ndm_max,
            "variant": "stream",
            "period": self.period,
            "drain": self.drain,
            "sink_stall": int(self.stall is not None),
        }
        if self.stall is not None:
            meta["stall_from"] = self.stall[0]
            meta["stall_cycles"] = self.stall[1]
        meta["spectra"] = len(self.ends)
        meta["records"] = len(result.records)
        meta["triggers"] = len(result.triggers)
        with open(out / "meta.txt", "w") as fh:
            for key, value in meta.items():
                fh.write(f"{key} {value}\n")
        with open(out / "regs.txt", "w") as fh:
            for op in self.regops:
                if op.kind == "W":
                    fh.write(f"{op.ord} W {op.addr:03x} {op.data & 0xFFFFFFFF:08x}\n")
                else:
                    fh.write(f"{op.ord} R {op.addr:03x} {op.data:08x} {op.mask:08x}\n")
        with open(out / "input.txt", "w") as fh:
            for idle, tlast, tuser, tdata in self.beats:
                fh.write(f"{idle} {tlast} {tuser:012x} {tdata:016x}\n")
        with open(out / "records.txt", "w") as fh:
            for record in result.records:
                beat0, beat1 = record.beats()
                fh.write(f"{beat0:016x} {beat1:016x}\n")
        with open(out / "triggers.txt", "w") as fh:
            for ordinal, bound in self.trigger_lines():
                fh.write(f"{ordinal} {bound}\n")
        with open(out / "counters.txt", "w") as fh:
            for index in sorted(result.counters):
                fh.write(f"{index} {result.counters[index]:08x}\n")
        return meta


def load_case(path):
    with open(path) as fh:
        case = json.load(fh)
    case.setdefault("name", Path(path).stem)
    return case


def generate(case, out):
    builder = CaseBuilder(copy.deepcopy(case))
    builder.run()
    meta = builder.write(out)
    return builder, meta
