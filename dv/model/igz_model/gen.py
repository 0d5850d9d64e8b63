import bisect
import copy
import json
import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import params as P
from .model import RegOp, run
from .packet import HEADER_BYTES, SLOTS, insert_frames, numbering_restarts, packet_beats, split_at_reset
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
    "snr_rate": 6,
    "snr_floor": 1,
    "w": 8,
    "dmwin": 4,
    "span_max": 256,
    "storm_hits": 64,
    "storm_batches": 4,
    "mask": [],
    "tiers": 1,
}

TIER_KEYS = ("tier_ndm", "tier_dm0", "tier_region")

SWEEP_MARGIN = 4000  # cycles the bench waits beyond the last model activity
SLOT_MARGIN = 12  # highest slot use a packet case may reach unless it expects PKT_FULL
CLUSTER_MARGIN = 64  # cycles past the model's sweep end in which the DUT's clusterer may still change


def mix_seed(case_seed, run_seed):
    """Noise seed of a case: its own seed for run seed 1, else both mixed."""
    if run_seed == 1:
        return case_seed
    return int(np.random.SeedSequence([case_seed, run_seed]).generate_state(1)[0])


def fixed(value, frac, width):
    return max(0, min((1 << width) - 1, int(round(value * (1 << frac)))))


def settle_tiers(plan, given):
    """Tier 0 of the tier lists and the plain keys agree; given holds the keys the case set."""
    for key, plain in (("tier_ndm", "ndm"), ("tier_dm0", "dm0")):
        if key not in given:
            continue
        if plain in given and given[plain] != given[key][0]:
            raise ValueError(f"{key}[0] = {given[key][0]} differs from {plain} = {given[plain]}")
        plan[plain] = given[key][0]


def tier_fields(plan):
    """NDM, DM0 and region of all four tiers, zero where the case gives none."""
    ndm = [plan["ndm"]] + list(plan.get("tier_ndm", [])[1:])
    dm0 = [plan["dm0"]] + list(plan.get("tier_dm0", [])[1:])
    region = list(plan.get("tier_region", [P.DEPTH]))
    pad = [0] * P.TIERS_LIMIT
    return (ndm + pad)[: P.TIERS_LIMIT], (dm0 + pad)[: P.TIERS_LIMIT], (region + pad)[: P.TIERS_LIMIT]


def tier_registers(plan):
    """(addr, data) writes of the tier block."""
    ndm, dm0, region = tier_fields(plan)
    regs = [(P.REG_PLAN_TIERS, plan.get("tiers", 1)), (P.REG_TIER_BASE + P.TIER_REGION, region[0])]
    for k in range(1, P.TIERS_LIMIT):
        base = P.REG_TIER_BASE + P.TIER_STRIDE * k
        regs += [(base + P.TIER_NDM, ndm[k]), (base + P.TIER_DM0, dm0[k]), (base + P.TIER_REGION, region[k])]
    return regs


def plan_registers(plan, nchan, tiers=1):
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
        (P.REG_PLAN_SNR, fixed(plan["snr_thr"], 8, 16) | plan["snr_warm"] << 16 | plan["snr_rate"] << 24),
        (P.REG_PLAN_SNR_FLOOR, plan["snr_floor"]),
        (P.REG_PLAN_CLUS, plan["w"] | plan["dmwin"] << 16),
        (P.REG_PLAN_SPAN, plan["span_max"]),
        (P.REG_PLAN_STORM, plan["storm_hits"] | plan["storm_batches"] << 16),
    ]
    regs += [(P.REG_MASK_BASE + 4 * k, word) for k, word in enumerate(mask_words[: (nchan + 31) // 32])]
    if tiers > 1:
        regs += tier_registers(plan)
    elif plan.get("tiers", 1) != 1 or any(key in plan for key in TIER_KEYS):
        raise ValueError("tier keys need a tiered build")
    return regs


def example_tier_plan(build="testt", decim=1, fill=1.0, band=None):
    """The far-reaching example plan of the interface note, scaled to a tiered build.

    Regions are 256, 256, 512 and 1,024 samples as in the note, every tier has
    NDM_MAX / 4 trials, and each tier continues the one below it. Returns the
    plan keys and the band keys of a case, with the DM step set so that the
    tier nearest its limit has a largest delay of fill times its region less 8.
    """
    nchan, ndm_max = P.BUILDS[build]
    band = band or {"f_lo": 1200.0, "f_hi": 1500.0}
    ndm = [ndm_max // P.TIERS_LIMIT] * P.TIERS_LIMIT
    region = [256, 256, 512, 1024]
    dm0 = [0]
    for k in range(1, P.TIERS_LIMIT):
        dm0.append((dm0[k - 1] + ndm[k - 1]) // 2)
    unit = cold_plasma_coef(Band(band["f_lo"], band["f_hi"], nchan), 1.0, decim).max()
    coef_max = min((region[k] - P.DELAY_MARGIN - 0.5) / (dm0[k] + ndm[k] - 1) for k in range(P.TIERS_LIMIT))
    plan = {
        "decim": decim,
        "ndm": ndm[0],
        "dm0": dm0[0],
        "tiers": P.TIERS_LIMIT,
        "tier_ndm": ndm,
        "tier_dm0": dm0,
        "tier_region": region,
    }
    return plan, dict(band, dm_step=float(fill * coef_max / unit))


def tier_position(plan, tier, trial):
    """One-tier trial position of a tier's trial."""
    _, dm0, _ = tier_fields(plan)
    return (1 << tier) * (dm0[tier] + trial) - dm0[0]


@dataclass
class Schedule:
    """Input slots in sending order, with what each one carries."""

    counts: list = field(default_factory=list)
    rows: list = field(default_factory=list)  # sky row of each sent spectrum
    beats: list = field(default_factory=list)  # 0 for exact
    starts: list = field(default_factory=list)  # cycle of the first beat
    positions: list = field(default_factory=list)  # time slot of each send


class CaseBuilder:
    """Stimulus and expected results of one case.

    A tiered build ("build": "testt", "layoutt" or "fullt") takes these keys
    beside those of the one-tier cases:

    plan, and every "plan" of "plans"
        "tiers": PLAN_TIERS, 1 by default.
        "tier_ndm", "tier_dm0", "tier_region": lists of NDM_k, DM0_k and
        REGION_k from tier 0 up, written to the tier block. Entry 0 of
        "tier_ndm" and "tier_dm0" repeats "ndm" and "dm0" (either may be
        left out, and the case fails when both are given and differ).
        Missing entries are zero, and a missing "tier_region" is [2048].
        Fields of tiers at or above "tiers" are written but not used, so a
        case can plan a refused plan of any cause. A mid-stream plan that
        changes only tier 0 leaves the other lists as they were.
    band
        "coef_max": the largest COEF in samples per DM step at the plan's
        DECIM, which sets the DM step instead of "max_delay".
    pulses
        "position": one-tier trial position r = 2^k (DM0_k + d) - DM0_0 of
        the pulse's DM (fractional allowed), instead of "trial". Or "tier"
        and "trial" (trial d of that tier, fractional allowed), which give
        the same position. "time": decimated sample in which the pulse ends
        in the channel of zero delay, instead of "at"; slot
        (time + 1) x DECIM - 1 of the first plan. "width" stays in decimated
        samples, so a pulse of w tier-k samples has width w x 2^k.

    example_tier_plan() gives the example plan of the interface note scaled
    to a tiered build, and tier_position() the position of a tier's trial.
    A one-tier build refuses every tier key.
    """

    COUNTER_WORDS = 64  # counter registers a read may expect a model value of

    def __init__(self, case, variant="stream"):
        if case.get("variant", variant) != variant:
            raise ValueError(f"case {case.get('name')} is for the {case['variant']} variant only")
        self.case = case
        self.variant = variant
        self.ordinal_offset = 0
        self.reset_beat = None
        self.name = case.get("name", "case")
        self.nchan, self.ndm_max = P.BUILDS[case.get("build", "test")]
        self.tiers = P.TIERS_OF_BUILD.get(case.get("build", "test"), 1)
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.period = case.get("period", 400)
        self.slots = case["slots"]
        band = case.get("band", {})
        self.band = Band(band.get("f_lo", 1200.0), band.get("f_hi", 1500.0), self.nchan)
        base = dict(DEFAULT_PLAN)
        base["ndm"] = self.ndm_max
        base.update(case.get("plan", {}))
        settle_tiers(base, case.get("plan", {}))
        self.plans = [(-1, base)]
        for change in case.get("plans", []):
            plan = dict(self.plans[-1][1])
            plan.update(change.get("plan", {}))
            settle_tiers(plan, change.get("plan", {}))
            self.plans.append((change["after"], plan))
        last_trial = base["dm0"] + base["ndm"] - 1
        if "coef_max" in band:
            self.dm_step = band["coef_max"] / cold_plasma_coef(self.band, 1.0, base["decim"]).max()
        elif "dm_step" in band:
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

    def write_plan(self, ordinal, plan, previous, spread=None):
        """Shadow writes and APPLY at ordinal, or the shadow writes spread evenly over the ordinals given."""
        shadow = []
        words = coef_words(self.coef_float(plan))
        old_words = None if previous is None else coef_words(self.coef_float(previous))
        for channel, word in enumerate(words):
            if old_words is None or old_words[channel] != word:
                shadow.append((P.REG_COEF_BASE + 4 * channel, int(word)))
        new_regs = plan_registers(plan, self.nchan, self.tiers)
        old_regs = None if previous is None else dict(plan_registers(previous, self.nchan, self.tiers))
        for addr, data in new_regs:
            if old_regs is None or old_regs.get(addr) != data:
                shadow.append((addr, data))
        for index, (addr, data) in enumerate(shadow):
            where = spread[index * len(spread) // len(shadow)] if spread else ordinal
            self.regops.append(RegOp(where, "W", addr, data))
        self.regops.append(RegOp(ordinal, "W", P.REG_CTRL, P.CTRL_APPLY))

    # SKY
    def build_sky(self):
        noise = self.case.get("noise", {})
        sky = Sky(self.nchan, self.slots, noise.get("mean", 64.0), noise.get("sigma", 8.0), self.rng)
        self.pulses = []
        for item in self.case.get("pulses", []):
            if "time" in item:
                at = (item["time"] + 1) * self.plans[0][1]["decim"] - 1
            else:
                at = item["at"]
            plan = self.plan_at(at)
            width = item.get("width", 1)
            if "snr" in item:
                amplitude = item["snr"] / math.sqrt(self.nchan * width * plan["decim"])
            else:
                amplitude = item["amplitude"]
            if "position" in item:
                position = item["position"]
            elif "tier" in item:
                position = tier_position(plan, item["tier"], item["trial"])
            else:
                position = item["trial"]
            pulse = Pulse(at, position, width, amplitude)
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
        step = case.get("count_step", 1)
        counts = [first + step * i for i in range(self.slots)]
        sent = [True] * self.slots
        beats = [0] * self.slots
        extra = {}  # slot -> list of extra sends after it: (count, row, beats)
        order = list(range(self.slots))

        for err in case.get("errors", []):
            at = err["at"]
            kind = err["kind"]
            if self.variant == "pkt" and kind in ("short", "long"):
                raise ValueError(f"{kind} spectra exist only in the stream variant")
            if kind == "short":
                beats[at] = self.nchan // 8 - err.get("missing", 1)
            elif kind == "long":
                beats[at] = self.nchan // 8 + err.get("extra", 1)
            elif kind == "duplicate":
                extra.setdefault(at, []).append(at)
            elif kind == "swap":
                i = order.index(at)
                order[i], order[i + 1] = order[i + 1], order[i]
            elif kind == "displace":
                i = order.index(at)
                order.insert(i + err["by"], order.pop(i))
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
        if self.variant == "pkt":
            self.beats, self.ends = packet_beats(self)
            return
        nbeats = self.nchan // 8
        timing = self.case.get("timing", {})
        beat_idle = timing.get("beat_idle", 0)
        stalls = {stall["at"]: stall["idle"] for stall in timing.get("stalls", [])}
        out = []
        ends = []
        cycle = -1
        for index, (count, row, nbeat, start) in enumerate(
            zip(self.schedule.counts, self.schedule.rows, self.schedule.beats, self.schedule.starts)
        ):
            stall = stalls.get(self.schedule.positions[index], 0) if start is not None else 0
            if start is None or start <= cycle + 1:
                start = cycle + 1 + nbeats
            idle_first = start - cycle - 1
            spectrum = beats_of(self.sky.powers(row), count, nbeats, nbeat, idle_first, beat_idle, self.rng)
            if stall and len(spectrum) > 1:
                idle, last, tuser, word = spectrum[-1]
                spectrum[-1] = (idle + stall, last, tuser, word)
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
            RegOp(-1, "R", P.REG_BUILD, self.build_word()),
            RegOp(-1, "W", P.REG_FE_GAP, gap),
            RegOp(-1, "W", P.REG_FE_PERIOD, fe_period),
            RegOp(-1, "W", P.REG_FE_TIMEOUT, fe_timeout),
        ]
        if self.variant == "pkt":
            ops.append(RegOp(-1, "W", P.REG_FE_DST_IP, self.link.dst_ip))
            ops.append(RegOp(-1, "W", P.REG_FE_DST_PORT, self.link.dst_port))
        self.regops = ops
        if not self.case.get("no_plan"):
            self.write_plan(-1, self.plans[0][1], None)
        for index in range(1, len(self.plans)):
            after, plan = self.plans[index]
            # Without a first plan the registers still hold their reset values
            previous = None if index == 1 and self.case.get("no_plan") else self.plans[index - 1][1]
            slots = range(after - self.case["plans"][index - 1].get("spread", 0), after)
            spread = [self.ordinal_after_slot(slot) for slot in slots]
            self.write_plan(self.ordinal_after_slot(after), plan, previous, spread)
        for item in self.case.get("writes", []):
            addr = P.__dict__["REG_" + item["reg"]] if isinstance(item["reg"], str) else item["reg"]
            self.regops.append(RegOp(self.ordinal_after_slot(item["after"]), "W", addr, item["data"]))
        for item in self.case.get("reads", []):
            addr = P.__dict__["REG_" + item["reg"]] if isinstance(item["reg"], str) else item["reg"]
            self.regops.append(
                RegOp(self.ordinal_after_slot(item["after"]), "R", addr, item["data"], item.get("mask", 0xFFFFFFFF))
            )
        for item in self.case.get("accesses", []):
            addr = P.__dict__["REG_" + item["reg"]] if isinstance(item["reg"], str) else item["reg"]
            op = RegOp(self.ordinal_after_slot(item["after"]), item["kind"], addr, item["data"])
            op.mask = item.get("mask", 0xFFFFFFFF)
            self.regops.append(op)
        self.regops.sort(key=lambda op: op.ord)

    def build_word(self):
        return self.nchan | self.ndm_max << 16 | (self.tiers - 1) << P.BUILD_TIERS_LSB

    # READS WITH MODEL VALUES
    def resolve_reads(self):
        """Fill in reads given as "model": register contents, or counters from the input before them."""
        counter_runs = {}
        for index, op in enumerate(self.regops):
            if op.kind != "R" or op.data != "model":
                continue
            if P.REG_CNT_BASE <= op.addr < P.REG_CNT_BASE + 4 * self.COUNTER_WORDS:
                last_write = max([j for j in range(index) if self.regops[j].kind == "W"], default=-1)
                key = (op.ord, last_write)
                if key not in counter_runs:
                    counter_runs[key] = self.counters_before(index)
                value = counter_runs[key].get((op.addr - P.REG_CNT_BASE) >> 2, 0)
            elif P.REG_DEAD_BASE <= op.addr < P.REG_SKFLAG_BASE + 32:
                value = self.channel_word_before(index, op.addr)
            else:
                value = self.register_before(index, op.addr)
            op.data = value & op.mask

    def run_before(self, index, **options):
        """The model over the spectra and writes that come before regops[index]."""
        spectra = max(self.regops[index].ord, 0)
        beats = []
        for beat in self.beats:
            if spectra == 0:
                break
            beats.append(beat)
            spectra -= beat[1]
        writes = [op for op in self.regops[:index] if op.kind == "W"]
        return run(self.nchan, self.ndm_max, beats, writes, seed=self.case.get("seed", 1), tiers=self.tiers, **options)

    def counters_before(self, index):
        """Counters after the spectra and writes that come before regops[index]."""
        if self.variant != "stream":
            raise ValueError("counter reads with model values need the stream input")
        return self.run_before(index).counters

    def channel_word_before(self, index, addr):
        """A word of DEAD or SKFLAG after the spectra that come before regops[index]."""
        result = self.run_before(index, variant=self.variant)
        flags = result.dead if addr < P.REG_SKFLAG_BASE else result.sk_flag
        word = (addr & 0x1F) >> 2
        return sum(1 << bit for bit in range(32) if 32 * word + bit < self.nchan and flags[32 * word + bit])

    def register_before(self, index, addr):
        """Contents of a register written only by the case, as the writes before regops[index] left it."""
        if addr == P.REG_ID:
            return P.ID_VALUE
        if addr == P.REG_BUILD:
            return self.build_word()
        if addr == P.REG_CTRL:
            return 0
        masks = dict(P.PLAN_FIELD_MASK)
        masks.update({P.REG_FE_GAP: 0x0F0F, P.REG_FE_PERIOD: 0xFFFFFF, P.REG_FE_TIMEOUT: 0xFFFFFF})
        masks.update({P.REG_FE_DST_IP: 0xFFFFFFFF, P.REG_FE_DST_PORT: 0xFFFF, P.REG_IRQ_ENABLE: 0x7F})
        if self.tiers > 1:
            masks.update(P.TIER_FIELD_MASK)
        for word in range(8):
            masks[P.REG_MASK_BASE + 4 * word] = 0xFFFFFFFF if 32 * word < self.nchan else 0
        for channel in range(256):
            masks[P.REG_COEF_BASE + 4 * channel] = 0xFFFFFF if channel < self.nchan else 0
        if addr not in masks:
            raise ValueError(f"no model value for a read of 0x{addr:03x}")
        value = P.PLAN_RESET.get(addr, 0x108 if addr == P.REG_FE_GAP else 0)
        if self.tiers > 1:
            value = P.TIER_RESET.get(addr, value)
        written = addr < P.REG_COEF_BASE
        for op in self.regops[:index]:
            if op.kind == "W" and op.addr == addr:
                value = op.data
                written = True
        if not written:
            raise ValueError(f"COEF word 0x{addr:03x} is read before it is written")
        return value & masks[addr]

    def ordinal_after_slot(self, slot):
        """Spectra of the input sent before slot (by sky row), for a register ORD."""
        if slot < 0:
            return -1
        return sum(1 for position in self.schedule.positions if position < slot)

    # RUN AND WRITE
    def run(self):
        self.build_sky()
        self.build_schedule()
        if self.variant == "pkt":
            insert_frames(self)
        self.build_regops()
        self.build_beats()
        self.resolve_reads()
        beats, regops = self.beats, self.regops
        if self.variant == "pkt":
            beats, regops = split_at_reset(self)
        stall = None
        stall_case = self.case.get("sink_stall")
        if stall_case:
            stall = (self.slot_starts[stall_case["from_slot"]], stall_case["cycles"])
        self.stall = stall
        self.model_input = beats, regops
        probe = self.run_model(10**7, stall)
        last_fill = max([s.cycle for s in probe.spectra_out if s.source < 0] + [self.ends[-1]])
        self.drain = self.case.get("drain", 0) or (last_fill - self.ends[-1] + SWEEP_MARGIN)
        self.result = self.run_model(self.drain, stall)
        if self.variant == "pkt":
            self.check_slots()
            self.check_deadlines()
        sends = sorted(spectrum.cycle for spectrum in self.result.spectra_out if not spectrum.fill)
        self.check_restarts({0: self.uncertain_restarts(self.result.front_end, self.result.cluster_changes, sends)})
        self.check_counters()
        return self.result

    def run_model(self, drain, stall, flips=None):
        beats, regops = self.model_input
        return run(
            self.nchan,
            self.ndm_max,
            beats,
            regops,
            drain=drain,
            stall=stall,
            seed=self.case.get("seed", 1),
            variant=self.variant,
            tiers=self.tiers,
            flips=(flips or {}).get(0, ()),
        )

    def model_outcome(self, result):
        """What the bench compares of a model run: the counters and every beam's spectra into the search."""
        outputs = getattr(result, "outputs", None) or [(0, spectrum) for spectrum in result.spectra_out]
        spectra = [(beam, s.count, s.fill, s.resync, s.source) for beam, s in outputs]
        spectra.sort(key=lambda row: row[0])  # each beam's own order kept
        return sorted(result.counters.items()), spectra, len(result.records)

    def check_counters(self):
        """A warning where the model's end count differs from a value the case gives."""
        for name, value in self.case.get("expect_counters", {}).items():
            got = self.result.counters.get(P.CNT[name], 0)
            if got != value:
                self.warnings.append(f"model {name} = {got}, the case expects {value}")

    def check_slots(self):
        """Counter ranges of the case, and a warning where the model comes near PKT_FULL."""
        self.counter_ranges = {}
        for name, (low, high) in self.case.get("counter_ranges", {}).items():
            index = P.CNT[name]
            self.counter_ranges[index] = (low, high)
            value = self.result.counters.get(index, 0)
            if not low <= value <= high:
                self.warnings.append(f"model {name} = {value} lies outside the case's range {low}..{high}")
        if P.CNT["PKT_FULL"] in self.counter_ranges:
            return
        peak = self.result.front_end.slots.peak
        if peak > SLOT_MARGIN:
            self.warnings.append(f"{peak} of {SLOTS} slots in use at the peak, too near PKT_FULL")

    def check_deadlines(self):
        """A warning where a hold-timeout deadline comes nearer to a frame's last beat than the case allows.

        The DUT decides a frame a fixed few cycles after its last beat, so the
        order of the two is certain only with a margin between them. Checked
        are the deadline pending at each valid frame and the one it leaves,
        and every deadline reached against the frames on either side.
        """
        margin = self.case.get("deadline_margin")
        if not margin:
            return
        front_end = self.result.front_end
        ends = sorted(end for end, _ in front_end.arrivals)
        near = []
        for end, pending in front_end.arrivals:
            near += [(deadline, end) for deadline in pending if deadline is not None]
        for deadline in front_end.deadlines:
            at = np.searchsorted(ends, deadline)
            near += [(deadline, ends[k]) for k in (at - 1, at) if 0 <= k < len(ends)]
        for deadline, end in near:
            if abs(deadline - end) < margin:
                self.warnings.append(f"deadline at cycle {deadline} is {abs(deadline - end)} cycles from a frame end")
                return

        # The clusterer of the DUT lags the model's by up to a sweep, so the
        # model cannot tell how long an unfired cluster keeps the watchdog going
        early = [cycle for cycle in front_end.cluster_decisions if cycle < self.ends[-1]]
        if early:
            self.warnings.append(f"the watchdog reaches its fill limit at cycle {early[0]}, before the last frame")

    def uncertain_restarts(self, front_end, changes, sends):
        """Cycles of the late arrivals whose restart the DUT's clusterer may decide otherwise.

        The model's clusterer changes when a batch's last spectrum is sent and
        the DUT's up to the end of its sweep, so in between the two may differ
        on whether an unfired cluster holds off a restart. The difference is
        lost when the front end sends data (sends, in cycles) before the
        earlier of the two deadlines.
        """
        out = []
        for cycle, _, earliest in front_end.restart_decisions:
            near = any(first <= cycle <= last + CLUSTER_MARGIN for first, last in changes)
            after = bisect.bisect_right(sends, cycle)
            if near and not (after < len(sends) and sends[after] < earliest):
                out.append(cycle)
        return out

    def check_restarts(self, uncertain):
        """A warning where taking one uncertain restart decision the other way changes the outcome."""
        outcome = None
        for beam, cycles in uncertain.items():
            for cycle in cycles:
                if outcome is None:
                    outcome = self.model_outcome(self.result)
                flipped = self.run_model(self.drain, self.stall, flips={beam: [cycle]})
                if self.model_outcome(flipped) != outcome:
                    where = "" if len(uncertain) == 1 else f"beam {beam}: "
                    self.warnings.append(
                        f"{where}the restart decided by a late arrival at cycle {cycle} depends on when "
                        "the clusterer changes, and the other decision changes the outcome"
                    )
                    return

    def trigger_deadline(self, fire, done, plan):
        """Cycle by which the trigger of a fire is due: W + 8 periods of its tier after its batch ends."""
        result = self.result
        tier = fire.tier
        start_batch = (fire.first >> tier) & ~3
        completed = result.tier_batch_done.get((tier, start_batch), done)
        origin = completed.cycle
        if self.case.get("nominal_origin"):
            origin = min(origin, self.nominal_end(completed.count))
        nominal = self.case.get("nominal_period", self.fe_period or self.period)
        deadline = origin + ((plan.clus_w + 8) << tier) * plan.decim * nominal + self.case.get("trigger_slack", 0)
        return origin, deadline

    def last_end(self, cycle):
        """Ordinal of the latest input spectrum that ends no later than cycle, the first one if none does."""
        ends = self.ends
        return max(i for i, end in enumerate(ends) if end <= cycle) if ends[0] <= cycle else 0

    def trigger_lines(self):
        result = self.result
        ends = self.ends
        lines = []
        for fire, done, plan in result.triggers:
            due = done.cycle
            ordinal = self.last_end(due)
            # The bound runs in samples of the tier the cluster waited on
            _, deadline = self.trigger_deadline(fire, done, plan)
            bound = deadline - ends[ordinal]
            if bound <= 0:
                self.warnings.append(f"trigger due at cycle {due} misses the bound ({bound})")
            lines.append((ordinal + self.ordinal_offset, bound))
        return lines

    def record_bound_lines(self):
        """Per record, the tier that sets the trigger bound, the input spectrum it counts from and the
        cycles it allows after that spectrum's last beat, or None for a storm record."""
        fires = {id(fire): (fire, done, plan) for fire, done, plan in self.result.triggers}
        lines = []
        for record in self.result.records:
            if record.storm:
                lines.append(None)
                continue
            if id(record.fire) not in fires:
                raise ValueError(f"record at count {record.count:#x} has no trigger in the model")
            fire, done, plan = fires[id(record.fire)]
            origin, deadline = self.trigger_deadline(fire, done, plan)
            ordinal = self.last_end(origin)
            lines.append((fire.tier, ordinal + self.ordinal_offset, deadline - self.ends[ordinal]))
        return lines

    def nominal_end(self, count):
        """Cycle in which the spectrum numbered count was due to end, for a case without jumps."""
        row = (count - self.case.get("first_count", 1000)) & P.COUNT_MASK
        beats = -(-(HEADER_BYTES + self.nchan) // 8) if self.variant == "pkt" else self.nchan // 8
        return self.slot_starts[row] + beats - 1

    def write(self, out):
        out = Path(out)
        out.mkdir(parents=True, exist_ok=True)
        result = self.result
        meta = {
            "name": self.name,
            "nchan": self.nchan,
            "ndm_max": self.ndm_max,
            "tiers": self.tiers,
            "variant": self.variant,
            "period": self.period,
            "drain": self.drain,
            "sink_stall": int(self.stall is not None),
        }
        if self.stall is not None:
            meta["stall_from"] = self.stall[0]
            meta["stall_cycles"] = self.stall[1]
        meta["seed"] = self.case.get("seed", 1)
        meta["spectra"] = len(self.ends)
        meta["records"] = len(result.records)
        meta["triggers"] = len(result.triggers)
        if self.variant == "pkt":
            meta["frames"] = len(self.ends) + self.ordinal_offset
            meta["restart"] = int(numbering_restarts(self.schedule.counts))
            if self.reset_beat is not None:
                meta["reset_beat"] = self.reset_beat
                meta["reset_cycles"] = self.reset_cycles
        with open(out / "meta.txt", "w") as fh:
            for key, value in meta.items():
                fh.write(f"{key} {value}\n")
        with open(out / "regs.txt", "w") as fh:
            for op in self.regops:
                if op.kind == "W":
                    fh.write(f"{op.ord} W {op.addr:03x} {op.data & 0xFFFFFFFF:08x}\n")
                else:
                    fh.write(f"{op.ord} R {op.addr:03x} {op.data:08x} {op.mask:08x}\n")
        if self.variant == "pkt":
            (out / "input.txt").unlink(missing_ok=True)
            with open(out / "frames.txt", "w") as fh:
                for idle, tlast, tuser, tkeep, tdata in self.beats:
                    fh.write(f"{idle} {tlast} {tuser} {tkeep:02x} {tdata:016x}\n")
        else:
            (out / "frames.txt").unlink(missing_ok=True)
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
        with open(out / "record_bounds.txt", "w") as fh:
            for line in self.record_bound_lines():
                fh.write("-\n" if line is None else " ".join(str(word) for word in line) + "\n")
        with open(out / "counters.txt", "w") as fh:
            ranges = getattr(self, "counter_ranges", {})
            for index in sorted(result.counters):
                if index in ranges:
                    low, high = ranges[index]
                    fh.write(f"{index} {low:08x} {high:08x}\n")
                else:
                    fh.write(f"{index} {result.counters[index]:08x}\n")
        with open(out / "case.json", "w") as fh:
            json.dump(self.case, fh, indent=2)
            fh.write("\n")
        plusargs = out / "plusargs.txt"
        bench = self.case.get("bench", {})
        if bench:
            with open(plusargs, "w") as fh:
                for key, value in bench.items():
                    fh.write(f"+{key.upper()}={value}\n")
        elif plusargs.exists():
            plusargs.unlink()
        return meta


def load_case(path):
    with open(path) as fh:
        case = json.load(fh)
    case.setdefault("name", Path(path).stem)
    return case


def generate(case, out, variant="stream"):
    if case.get("beams", 1) != 1:
        from .gen4 import BeamCaseBuilder

        builder = BeamCaseBuilder(copy.deepcopy(case), variant)
    else:
        builder = CaseBuilder(copy.deepcopy(case), variant)
    builder.run()
    meta = builder.write(out)
    return builder, meta
