import copy
import json
from pathlib import Path

import numpy as np

from . import params as P
from .beams import run_beams
from .gen import SLOT_MARGIN, SWEEP_MARGIN, CaseBuilder
from .packet import SLOTS, Link, build_frame, frame_beats, insert_frames, numbering_restarts
from .stimulus import beats_of

# Keys a beam object may give, each replacing the top-level key for that beam
BEAM_KEYS = ("pulses", "rfi", "flood", "dead", "noise", "errors", "timing", "first_count", "count_step", "period", "packet")

# Top-level keys that belong to the whole input and not to one beam's sky and schedule
CASE_KEYS = (
    "beam",
    "beams",
    "interleave",
    "writes",
    "reads",
    "accesses",
    "sink_stall",
    "bench",
    "unchecked_beams",
    "counter_ranges",
    "drain",
    "nominal_period",
    "trigger_slack",
    "nominal_origin",
    "deadline_margin",
)

# Margin on the sweep time in the estimate of stream slot use, which already
# takes every batch to wait for three other sweeps
SLOT_SWEEP_FACTOR = 1.1
NORM_OVERHEAD = 4  # cycles between two spectra at norm's input


def beam_seed(seed, beam):
    return int(np.random.SeedSequence([seed, 4, beam]).generate_state(1)[0])


class BeamCaseBuilder(CaseBuilder):
    """A four-beam case: one single-beam builder per beam for its sky and schedule, merged on one input."""

    COUNTER_WORDS = 192

    def __init__(self, case, variant="stream"):
        work = copy.deepcopy(case)
        self.beams = work.get("beams", 4)
        if self.beams != 4:
            raise ValueError("a case has one beam or four")
        work.setdefault("build", "test4")
        if work["build"] not in P.BEAMS_OF_BUILD:
            raise ValueError(f"build {work['build']} is not a four-beam build")
        if work.get("packet", {}).get("reset"):
            raise ValueError("a reset inside the input has no four-beam form")
        nchan, ndm_max = P.BUILDS[work["build"]]
        work.setdefault("plan", {}).setdefault("ndm", ndm_max // self.beams)
        super().__init__(work, variant)
        self.lead_in = work.get("lead_in", 2000)
        self.unchecked = sorted(set(work.get("unchecked_beams", [])))
        interleave = work.get("interleave", {})
        self.idle = set(interleave.get("idle", []))
        self.order = interleave.get("order", "fixed")
        self.packed = interleave.get("packed", False)
        phase = interleave.get("phase")
        if phase == "random":
            phases = [int(self.rng.integers(0, self.period)) for _ in range(self.beams)]
        elif phase is None:
            phases = [beam * self.period // self.beams for beam in range(self.beams)]
        else:
            phases = list(phase)
        self.phases = phases
        per_beam = work.get("beam", [{}] * self.beams)
        if len(per_beam) != self.beams:
            raise ValueError("the beam list needs one object per beam")
        self.subs = []
        for beam in range(self.beams):
            sub = {key: copy.deepcopy(value) for key, value in work.items() if key not in CASE_KEYS}
            unknown = set(per_beam[beam]) - set(BEAM_KEYS)
            if unknown:
                raise ValueError(f"beam {beam}: unknown keys {sorted(unknown)}")
            sub.update(copy.deepcopy(per_beam[beam]))
            sub["name"] = f"{self.name}.beam{beam}"
            sub["seed"] = beam_seed(work.get("seed", 1), beam)
            sub["lead_in"] = self.lead_in + (0 if self.order == "random" else phases[beam])
            self.subs.append(CaseBuilder(sub, variant))

    def build_word(self):
        return self.nchan | self.ndm_max << 16 | (self.beams - 1) << 12

    # SKY AND SCHEDULE
    def build_sky(self):
        for sub in self.subs:
            sub.build_sky()
        self.pulses = [pulse for sub in self.subs for pulse in sub.pulses]

    def build_schedule(self):
        slots = max(sub.slots for sub in self.subs)
        self.slot_starts = [self.lead_in + k * self.period for k in range(slots + 1)]
        quarter = self.period // self.beams
        rounds = []
        if self.order == "random":
            rounds = [[int(v) for v in self.rng.permutation(self.beams)] for _ in range(slots)]
        sends = []
        for beam, sub in enumerate(self.subs):
            sub.build_schedule()
            if self.variant == "pkt":
                insert_frames(sub)
            if rounds:
                shift = [quarter * rounds[k].index(beam) for k in range(sub.slots)]
                sub.slot_starts = [start + shift[k] for k, start in enumerate(sub.slot_starts)]
            if beam in self.idle:
                continue
            sched = sub.schedule
            parent = None
            for index, start in enumerate(sched.starts):
                if start is not None:
                    if rounds:
                        start += shift[sched.positions[index]]
                        sched.starts[index] = start
                    parent = start
                if parent is None:
                    raise ValueError(f"beam {beam}: a repeated send comes before any sent slot")
                sends.append((parent, beam, index))
        sends.sort()
        self.sends = sends
        self.link = Link.from_case(self.case.get("fe", {}))

    def ordinal_after_slot(self, slot):
        """Spectra of all beams sent before the time of slot on the common grid."""
        if slot < 0:
            return -1
        edge = self.lead_in + slot * self.period
        return sum(1 for start, _, _ in self.sends if start < edge)

    def build_beats(self):
        out = []
        ends = []
        cycle = -1
        nbeats = self.nchan // 8
        for _, beam, index in self.sends:
            sub = self.subs[beam]
            sched = sub.schedule
            timing = sub.case.get("timing", {})
            beat_idle = timing.get("beat_idle", 0)
            start = sched.starts[index]
            count, row = sched.counts[index], sched.rows[index]
            if self.variant == "pkt":
                fault = dict(sched.faults[index])
                fault.setdefault("beam", beam)
                data, tuser = build_frame(sub.sky.powers(row), count, self.nchan, self.link, fault)
                if start is None:
                    start = cycle + 1 + sched.gaps[index]
                start = max(start, cycle + 1)
                noise = sub.case.get("packet", {}).get("noise", False) or fault.get("noise")
                spectrum = frame_beats(
                    data, tuser, start - cycle - 1, beat_idle, self.rng, noise, fault.get("null_last", False)
                )
            else:
                stalls = {stall["at"]: stall["idle"] for stall in timing.get("stalls", [])}
                stall = stalls.get(sched.positions[index], 0) if start is not None else 0
                if start is None:
                    start = cycle + 1 + nbeats
                elif start <= cycle + 1:
                    # A packed input sends a colliding spectrum in the cycle after the last beat before it,
                    # which is the tightest spacing the input port allows.
                    start = cycle + 1 if self.packed else cycle + 1 + nbeats
                spectrum = beats_of(
                    sub.sky.powers(row), count, nbeats, sched.beats[index], start - cycle - 1, beat_idle, self.rng
                )
                idle, last, tuser, word = spectrum[0]
                spectrum[0] = (idle, last, tuser | beam << P.BEAM_SHIFT, word)
                if stall and len(spectrum) > 1:
                    idle, last, tuser, word = spectrum[-1]
                    spectrum[-1] = (idle + stall, last, tuser, word)
            for beat in spectrum:
                cycle += 1 + beat[0]
            out.extend(spectrum)
            ends.append(cycle)
        self.beats = out
        self.ends = ends

    # REGISTER READS
    def run_before(self, index, **options):
        spectra = max(self.regops[index].ord, 0)
        beats = []
        for beat in self.beats:
            if spectra == 0:
                break
            beats.append(beat)
            spectra -= beat[1]
        writes = [op for op in self.regops[:index] if op.kind == "W"]
        return run_beams(self.nchan, self.ndm_max, self.beams, beats, writes, seed=self.case.get("seed", 1), **options)

    def channel_word_before(self, index, addr):
        result = self.run_before(index, variant=self.variant)
        beam = 0
        for op in self.regops[:index]:
            if op.kind == "W" and op.addr == P.REG_BEAM_SEL:
                beam = op.data & 3
        flags = (result.dead if addr < P.REG_SKFLAG_BASE else result.sk_flag)[beam]
        word = (addr & 0x1F) >> 2
        return sum(1 << bit for bit in range(32) if 32 * word + bit < self.nchan and flags[32 * word + bit])

    def register_before(self, index, addr):
        if addr == P.REG_BEAM_SEL:
            value = 0
            for op in self.regops[:index]:
                if op.kind == "W" and op.addr == addr:
                    value = op.data
            return value & 3
        return super().register_before(index, addr)

    # RUN
    def run_model(self, drain, stall, flips=None):
        return run_beams(
            self.nchan,
            self.ndm_max,
            self.beams,
            self.beats,
            self.regops,
            drain=drain,
            stall=stall,
            seed=self.case.get("seed", 1),
            variant=self.variant,
            flips=flips,
        )

    def run(self):
        self.build_sky()
        self.build_schedule()
        self.build_regops()
        self.build_beats()
        self.resolve_reads()
        stall = None
        stall_case = self.case.get("sink_stall")
        if stall_case:
            stall = (self.slot_starts[stall_case["from_slot"]], stall_case["cycles"])
        self.stall = stall
        probe = self.run_model(10**7, stall)
        last_fill = max([s.cycle for s in probe.spectra_out if s.source < 0] + [self.ends[-1]])
        self.drain = self.case.get("drain", 0) or (last_fill - self.ends[-1] + SWEEP_MARGIN)
        self.result = self.run_model(self.drain, stall)
        self.counter_ranges = self.ranges()
        if self.variant == "pkt":
            self.check_packet_slots()
            self.check_deadlines()
        else:
            self.check_stream_slots()
        uncertain = {}
        for beam, front_end in enumerate(self.result.front_end):
            if beam not in self.unchecked:
                sends = [spectrum.cycle for own, spectrum in self.result.outputs if own == beam and not spectrum.fill]
                changes = self.result.searches[beam].cluster_changes
                uncertain[beam] = self.uncertain_restarts(front_end, changes, sorted(sends))
        self.check_restarts(uncertain)
        return self.result

    # TIMING-DEPENDENT RESULTS
    def ranges(self):
        """Counter ranges: the case's own, and every counter an unchecked beam adds to."""
        result = self.result
        out = {}
        for beam in self.unchecked:
            counters = result.beam_counters[beam]
            for name in P.BCNT:
                out[P.beam_counter_index(beam, name)] = (0, P.CNT_MAX)
            for name, index in P.CNT4.items():
                if name in P.CNT_UNPREDICTED or index not in result.counters:
                    continue
                low = result.counters[index] - counters[name]
                if index in out:
                    low = min(low, out[index][0])
                out[index] = (low, P.CNT_MAX)
        for name, (low, high) in self.case.get("counter_ranges", {}).items():
            if name.startswith("B") and "_" in name and name[1].isdigit():
                index = P.beam_counter_index(int(name[1]), name[3:])
            else:
                index = P.CNT4[name]
            out[index] = (low, high)
        for index, (low, high) in out.items():
            value = result.counters.get(index, 0)
            if not low <= value <= high:
                self.warnings.append(f"model counter {index} = {value} lies outside the case's range {low}..{high}")
        return out

    def check_packet_slots(self):
        switch = len(self.plans) > 1
        for beam, fe in enumerate(self.result.front_end):
            ranged = P.beam_counter_index(beam, "FE_SLOT_DROP") in self.counter_ranges
            ranged |= P.CNT4["PKT_FULL"] in self.counter_ranges
            if fe.slots.peak <= SLOT_MARGIN:
                continue
            # The first batch boundary of any beam takes a plan switch, so
            # slot drops of an unchecked beam would move it for every beam.
            if beam in self.unchecked and switch:
                self.warnings.append(f"beam {beam}: slot use near a drop decides where the plan switch falls")
            elif beam not in self.unchecked and not ranged:
                self.warnings.append(f"beam {beam}: {fe.slots.peak} of {SLOTS} slots in use at the peak, too near a drop")

    def check_deadlines(self):
        margin = self.case.get("deadline_margin")
        if not margin:
            return
        for beam, fe in enumerate(self.result.front_end):
            ends = sorted(end for end, _ in fe.arrivals)
            near = []
            for end, pending in fe.arrivals:
                near += [(deadline, end) for deadline in pending if deadline is not None]
            for deadline in fe.deadlines:
                at = np.searchsorted(ends, deadline)
                near += [(deadline, ends[k]) for k in (at - 1, at) if 0 <= k < len(ends)]
            for deadline, end in near:
                if abs(deadline - end) < margin:
                    self.warnings.append(
                        f"beam {beam}: deadline at cycle {deadline} is {abs(deadline - end)} cycles from a frame end"
                    )
                    break

    def check_stream_slots(self):
        """Warn where a checked beam may find its two input slots full.

        Norm takes one spectrum at a time, NCHAN / 2 cycles each, in the
        order the front ends decided them, except that a beam without credit
        lets the others pass. A beam has credit while fewer than four of its
        batches wait for the end of their sweeps, and a complete batch waits
        at most three other sweeps before its own, each taken as
        SLOT_SWEEP_FACTOR times 16 cycles a trial plus 96. A spectrum holds
        its slot from its first beat until norm has taken it, or until its
        last beat if it is not sent on.
        """
        result = self.result
        decim = min(plan["decim"] for _, plan in self.plans)
        ndm = min(plan["ndm"] for _, plan in self.plans)
        sweep = SLOT_SWEEP_FACTOR * (16 * ndm + 96)
        length = self.nchan / 2 + NORM_OVERHEAD
        taken = {}
        intake = []  # cycles in which norm takes a spectrum, as (start, end)
        beam_free = [0.0] * self.beams
        sweep_ends = [[] for _ in range(self.beams)]
        filled = [0] * self.beams  # spectra in the beam's open batch
        for beam, spectrum in result.outputs:
            ready = max(float(spectrum.cycle) + 1, beam_free[beam])
            if filled[beam] == 0:
                pending = sorted(end for end in sweep_ends[beam] if end > ready)
                if len(pending) >= P.STAGE_SLOTS:
                    ready = pending[len(pending) - P.STAGE_SLOTS]
            intake = [span for span in intake if span[1] > spectrum.cycle]
            start = ready
            for begin, end in sorted(intake):
                if start + length <= begin:
                    break
                start = max(start, end)
            intake.append((start, start + length))
            beam_free[beam] = start + length
            filled[beam] += 1
            if filled[beam] == 4 * decim:
                filled[beam] = 0
                previous = max(sweep_ends[beam], default=0.0)
                sweep_ends[beam].append(max(previous, beam_free[beam] + self.nchan) + self.beams * sweep)
            if spectrum.source >= 0:
                taken[spectrum.source] = beam_free[beam]
        busy = [[] for _ in range(self.beams)]
        for beam, item in result.arrivals:
            if beam >= self.beams or beam in self.unchecked:
                continue
            held = [interval for interval in busy[beam] if interval[0] <= item.start < interval[1]]
            if len(held) >= P.INPUT_SLOTS:
                self.warnings.append(f"beam {beam}: spectrum {item.ordinal} may find its input slots full")
                break
            busy[beam].append((item.start, taken.get(item.ordinal, item.end)))
        for beam in range(self.beams):
            if beam in self.unchecked:
                continue
            if result.beam_counters[beam]["FE_SLOT_DROP"]:
                self.warnings.append(f"beam {beam}: the model drops spectra")

    # TRIGGERS
    def trigger_lines(self):
        result = self.result
        ends = self.ends
        lines = []
        slack = self.case.get("trigger_slack", 0)
        for fire, done, plan, beam in result.triggers:
            if beam in self.unchecked:
                continue
            due = done.cycle
            ordinal = max(i for i, end in enumerate(ends) if end <= due) if ends[0] <= due else 0
            start_batch = fire.first & ~3
            completed = result.batch_done[beam].get(start_batch, done)
            origin = completed.cycle
            sub = self.subs[beam]
            if self.case.get("nominal_origin"):
                origin = min(origin, sub.nominal_end(completed.count))
            nominal = self.case.get("nominal_period", sub.period)
            deadline = origin + (plan.clus_w + 8) * plan.decim * nominal + slack
            bound = deadline - ends[ordinal]
            if bound <= 0:
                self.warnings.append(f"beam {beam}: trigger due at cycle {due} misses the bound ({bound})")
            lines.append((ordinal, bound, beam))
        lines.sort(key=lambda line: line[0])
        return lines

    # BUNDLE
    def write(self, out):
        out = Path(out)
        out.mkdir(parents=True, exist_ok=True)
        result = self.result
        records = [record for record in result.records if record.beam not in self.unchecked]
        triggers = self.trigger_lines()
        meta = {
            "name": self.name,
            "nchan": self.nchan,
            "ndm_max": self.ndm_max,
            "beams": self.beams,
            "unchecked_beams": ",".join(str(beam) for beam in self.unchecked) or "-",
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
        meta["records"] = len(records)
        meta["triggers"] = len(triggers)
        if self.variant == "pkt":
            meta["frames"] = len(self.ends)
        restart = any(numbering_restarts(sub.schedule.counts) for sub in self.subs)
        meta["restart"] = int(restart)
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
                    fh.write(f"{idle} {tlast} {tuser:013x} {tdata:016x}\n")
        with open(out / "records.txt", "w") as fh:
            for record in records:
                beat0, beat1 = record.beats()
                fh.write(f"{beat0:016x} {beat1:016x}\n")
        with open(out / "triggers.txt", "w") as fh:
            for ordinal, bound, beam in triggers:
                fh.write(f"{ordinal} {bound} {beam}\n")
        words = P.BEAM_CNT_STRIDE // 4
        first = (P.REG_BEAM_CNT_BASE - P.REG_CNT_BASE) // 4
        with open(out / "counters.txt", "w") as fh, open(out / "beam_counters.txt", "w") as beam_fh:
            for index in sorted(result.counters):
                if index < first:
                    line = f"{index}"
                    target = fh
                else:
                    beam, offset = divmod(index - first, words)
                    line = f"{beam} {offset}"
                    target = beam_fh
                if index in self.counter_ranges:
                    low, high = self.counter_ranges[index]
                    target.write(f"{line} {low:08x} {high:08x}\n")
                else:
                    target.write(f"{line} {result.counters[index]:08x}\n")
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
