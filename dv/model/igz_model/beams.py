from dataclasses import dataclass, field

from . import params as P
from .clus import PlanState
from .frontend import StreamFrontEnd, split_beats
from .model import Result, Search
from .norm import PlanGate
from .packet import FILL_WAIT, PacketFrontEnd, SlotUse, check_frame, split_frames
from .params import BCNT, CAND_FIFO_DEPTH, CNT4, CNT_UNPREDICTED, STAGE_SLOTS, Counters, Registers

PAYLOAD_BEAM_BYTE = 47  # payload byte 5
NORM_GAP = 4  # cycles between two spectra at norm's input


class CounterSet:
    """Counters of the shared units, with those of every beam behind them.

    A clear of the counters clears every beam's too, and a global counter reads
    the shared part plus the part of each beam.
    """

    def __init__(self, beams):
        self.shared = Counters(CNT4)
        self.beam = [Counters(CNT4) for _ in range(beams)]

    def add(self, name, amount=1):
        self.shared.add(name, amount)

    def clear(self):
        self.shared.clear()
        for counters in self.beam:
            counters.clear()

    def total(self, name):
        return min(P.CNT_MAX, self.shared[name] + sum(counters[name] for counters in self.beam))

    def __getitem__(self, name):
        return self.total(name)

    def table(self):
        """Counter index to value, global counters and those of each beam."""
        out = {index: self.total(name) for name, index in CNT4.items() if name not in CNT_UNPREDICTED}
        for beam, counters in enumerate(self.beam):
            for name in BCNT:
                out[P.beam_counter_index(beam, name)] = counters[name]
        return out


class BeamSink:
    """Per-beam candidate FIFOs and the output stage they share, in front of the sink.

    While the sink is stalled every beam's FIFO holds CAND_FIFO_DEPTH records
    and the output stage one more, the first record that leaves in the stall.
    Outside the stall window the sink drains at once.
    """

    def __init__(self, stall, beams):
        self.stall = stall
        self.records = []
        self.held = [0] * beams
        self.stage = False

    def port(self, beam):
        return BeamSinkPort(self, beam)

    def offer(self, beam, record, cycle, counters, clus):
        if self.stall is not None:
            begin, length = self.stall
            if begin <= cycle < begin + length:
                if not self.stage:
                    self.stage = True
                elif self.held[beam] >= CAND_FIFO_DEPTH:
                    counters.add("CL_FIFO_DROP")
                    clus.overflow = True
                    return
                else:
                    self.held[beam] += 1
            else:
                self.held = [0] * len(self.held)
                self.stage = False
        if clus.overflow:
            record.overflow = True
            clus.overflow = False
        counters.add("CL_RECORDS")
        self.records.append(record)


@dataclass
class BeamSinkPort:
    sink: BeamSink
    beam: int

    @property
    def records(self):
        return [record for record in self.sink.records if record.beam == self.beam]

    def offer(self, record, cycle, counters, clus):
        self.sink.offer(self.beam, record, cycle, counters, clus)


class SearchTime:
    """Norm intake and engine time that the beams' payload slots share."""

    def __init__(self):
        self.intake = []  # (start, end) of the spectra norm takes
        self.engine_free = 0


class BeamSlotUse(SlotUse):
    """Slot use of one beam of the packet input, with norm and the sweeps in between.

    A sent payload holds its slot until norm has taken it, NCHAN / 2 cycles
    a spectrum and one spectrum at a time. Norm takes the first spectrum of
    a batch only while fewer than STAGE_SLOTS of the beam's batches wait for
    the end of their sweeps, and the sweeps of all beams take the engine in
    the order their batches complete. Fills pass through norm as data do.
    """

    def __init__(self, nchan, front_end, shared):
        super().__init__(nchan)
        self.front_end = front_end
        self.shared = shared
        self.free = 0  # cycle from which norm may take this beam's next spectrum
        self.filled = 0  # spectra of the beam's open batch
        self.sweep_ends = []

    def sent(self, cycle, data, service):
        search = self.front_end.search
        plan = None if search is None else search.norm.plan or search.norm.pending
        ready = max(cycle + 1, self.free)
        if plan is not None and self.filled == 0:
            waiting = sorted(end for end in self.sweep_ends if end > ready)
            if len(waiting) >= STAGE_SLOTS:
                ready = waiting[len(waiting) - STAGE_SLOTS]
        length = self.nchan // 2 + NORM_GAP
        shared = self.shared
        shared.intake = [span for span in shared.intake if span[1] > cycle]
        start = ready
        for begin, end in sorted(shared.intake):
            if start + length <= begin:
                break
            start = max(start, end)
        shared.intake.append((start, start + length))
        self.free = start + length
        if data:
            self.releases.append(self.free)
        if plan is None:
            return
        self.filled += 1
        if self.filled >= 4 * plan.decim:
            self.filled = 0
            sweep_start = max(shared.engine_free, self.free + self.nchan)
            shared.engine_free = sweep_start + search.sweep_cycles
            self.sweep_ends = [end for end in self.sweep_ends if end > cycle] + [shared.engine_free]


@dataclass
class BeamResult(Result):
    beams: int = 4
    beam_counters: list = field(default_factory=list)
    searches: list = field(default_factory=list)
    front_ends: list = field(default_factory=list)
    arrivals: list = field(default_factory=list)  # (beam, InputSpectrum or frame) of every input
    outputs: list = field(default_factory=list)  # (beam, Spectrum) in the order norm takes them


def stream_beam_of(beats, nchan):
    """Input spectra of a four-beam stream, each with the beam of its first beat's tuser."""
    spectra = split_beats(beats, nchan)
    beams = []
    first = True
    for _, tlast, tuser, _ in beats:
        if first:
            beams.append((tuser >> P.BEAM_SHIFT) & 3)
        first = bool(tlast)
    for spectrum, beam in zip(spectra, beams):
        spectrum.beam = beam
    return spectra


def run_beams(
    nchan, ndm_max, beams, beats, regops, drain=0, stall=None, seed=0, keep_hits=False, variant="stream", flips=None
):
    """Run a whole four-beam case, as run() does for one beam.

    Every front-end output is taken to reach norm in the order of the cycles
    at which the front ends decided it, which is the order at norm whenever
    no two beams contend for norm's input.
    """
    counters = CounterSet(beams)
    regs = Registers(nchan, ndm_max, beams)
    sink = BeamSink(stall, beams)
    shared = PlanState()
    gate = PlanGate()
    searches = []
    for beam in range(beams):
        search = Search(
            nchan,
            ndm_max,
            counters.beam[beam],
            seed=seed,
            keep_hits=keep_hits,
            sink=sink.port(beam),
            beam=beam,
            beams=beams,
            shared=shared,
            gate=gate,
        )
        search.sweep_cycles = 32 + 3 + 16 * (ndm_max // beams)
        searches.append(search)
    if variant == "pkt":
        fes = []
        search_time = SearchTime()
        for beam in range(beams):
            fe = PacketFrontEnd(nchan, regs.fe, counters.beam[beam])
            fe.full_counters = ("PKT_FULL", "FE_SLOT_DROP")
            fe.slots = BeamSlotUse(nchan, fe, search_time)
            fes.append(fe)
        inputs = split_frames(beats)
    else:
        fes = [StreamFrontEnd(nchan, regs.fe, counters.beam[beam]) for beam in range(beams)]
        inputs = stream_beam_of(beats, nchan)
    for beam, cycles in (flips or {}).items():
        fes[beam].flips = set(cycles)
    result = BeamResult(inputs=inputs, beams=beams, searches=searches, front_ends=fes)

    ops_by_ord = {}
    for op in regops:
        ops_by_ord.setdefault(max(op.ord, 0), []).append(op)

    def do_ops(ordinal):
        for op in ops_by_ord.get(ordinal, []):
            if op.kind == "R":
                result.reads.append(op)
                continue
            if searches[0].busy() and regs.is_plan_address(op.addr, op.data):
                counters.add("REG_REFUSED")
                result.refused_writes += 1
                continue
            settings = op.addr in (P.REG_FE_PERIOD, P.REG_FE_TIMEOUT)
            was_on = regs.fe.period != 0
            if settings:
                for fe in fes:
                    fe.settle(last_cycle)
            plan = regs.write(op.addr, op.data, counters)
            if plan is not None:
                searches[0].apply(plan)
            if settings and not was_on and regs.fe.period != 0:
                for fe in fes:
                    if fe.expected is not None:
                        fe.switched_on(last_cycle)

    def forward(beam, spectra):
        for spectrum in spectra:
            result.spectra_out.append(spectrum)
            result.outputs.append((beam, spectrum))
            searches[beam].push(spectrum)

    def watchdog_until(limit, skip=None):
        while True:
            due = [(fe.next_deadline(), beam) for beam, fe in enumerate(fes) if fe.next_deadline() is not None]
            due = [item for item in due if item[0] < limit and item[1] != skip]
            if not due:
                return
            _, beam = min(due)
            made = fes[beam].watchdog_fill(searches[beam])
            if made is not None:
                forward(beam, made if isinstance(made, list) else [made])

    last_cycle = 0
    for item in inputs:
        do_ops(item.ordinal)
        if variant == "pkt":
            # A fill of the payload's own beam waits for it (see PacketFrontEnd.receive_payload)
            watchdog_until(item.end - FILL_WAIT)
            watchdog_until(item.end, skip=payload_beam(item, nchan, regs.fe, beams))
            beam, made = receive_frame(item, fes, searches, counters, nchan, regs.fe, beams)
            if beam is not None:
                result.arrivals.append((beam, item))
                forward(beam, made)
        else:
            watchdog_until(item.end)
            beam = item.beam
            result.arrivals.append((beam, item))
            if beam < beams:
                forward(beam, fes[beam].receive(item, searches[beam]))
        last_cycle = item.end
    do_ops(len(inputs))
    watchdog_until(last_cycle + drain)

    result.records = list(sink.records)
    result.counters = counters.table()
    result.beam_counters = counters.beam
    result.sweeps = counters["DD_SWEEPS"]
    result.hits = [hit for search in searches for hit in search.hits]
    result.triggers = [(fire, done, plan, search.beam) for search in searches for fire, done, plan in search.triggers]
    result.batch_done = [search.batch_done for search in searches]
    result.front_end = fes
    result.dead = [search.norm.dead.copy() for search in searches]
    result.sk_flag = [search.rfi.sk_flag.copy() for search in searches]
    return result


def payload_beam(item, nchan, cfg, beams):
    """Beam of a valid payload, or None."""
    cause, _, _ = check_frame(item, nchan, cfg)
    if cause is not None or item.data[PAYLOAD_BEAM_BYTE] >= beams:
        return None
    return item.data[PAYLOAD_BEAM_BYTE]


def receive_frame(item, fes, searches, counters, nchan, cfg, beams):
    """Frame checks of the shared parser, then the window of the payload's beam.

    Returns the beam and the spectra sent on, or None for a dropped frame.
    """
    counters.add("PKT_FRAMES")
    cause, seq, powers = check_frame(item, nchan, cfg)
    if cause is not None:
        counters.add(cause)
        return None, []
    beam = item.data[PAYLOAD_BEAM_BYTE]
    if beam >= beams:
        counters.add("PKT_BEAM")
        return None, []
    return beam, fes[beam].receive_payload(item, seq, powers, searches[beam])
