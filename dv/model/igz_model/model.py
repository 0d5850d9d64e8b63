from dataclasses import dataclass, field

import numpy as np

from .clus import Clusterer
from .dedisp import Dedisperser
from .detect import Detector
from .frontend import StreamFrontEnd, split_beats
from .norm import Normalizer
from .packet import FILL_WAIT, PacketFrontEnd, split_frames
from . import params as P
from .params import CAND_FIFO_DEPTH, CNT, CNT_UNPREDICTED, DEPTH, Counters, Registers
from .rfi import Excision
from .scr import Scrunch

# Cycles from the spectrum that completes a batch to the end of its sweep,
# used only to place record releases against a sink stall.
FRONT_LATENCY = 2
DM_ROW_CYCLES = 16  # engine cycles per trial of a sweep


@dataclass
class RegOp:
    ord: int
    kind: str  # "W" or "R"
    addr: int
    data: int
    mask: int = 0xFFFFFFFF


@dataclass
class Result:
    records: list = field(default_factory=list)
    triggers: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    hits: list = field(default_factory=list)
    sweeps: int = 0
    reads: list = field(default_factory=list)
    spectra_out: list = field(default_factory=list)  # front-end output, in order
    inputs: list = field(default_factory=list)
    refused_writes: int = 0


class Search:
    """Normalization through clustering, fed with front-end spectra."""

    def __init__(self, nchan, ndm_max, counters, seed=0, keep_hits=False, sink=None, beam=0, beams=1, shared=None, gate=None):
        rng = np.random.default_rng(seed if beams == 1 else [seed, beam])
        self.nchan = nchan
        self.beam = beam
        self.counters = counters
        self.norm = Normalizer(nchan, counters, gate=gate)
        self.rfi = Excision(nchan, counters)
        self.scr = Scrunch(nchan)
        self.dd = Dedisperser(nchan, rng, depth=DEPTH // beams, upward=beams > 1)
        self.det = Detector(ndm_max // beams, counters, rng)
        self.clus = Clusterer(counters, shared=shared, beam=beam)
        self.state = self.clus.shared
        self.sink = sink or Sink(None)
        self.keep_hits = keep_hits
        self.hits = []
        self.triggers = []
        self.sweep_cycles = 0
        self.batch_done = {}  # batch time to the front-end spectrum that completed it
        self.tier_batch_done = {}  # (tier, batch time) to the same, for every tier
        self.cluster_changes = []  # (first, last) cycles in which the DUT may see an unfired cluster come or go

    def tier_sweep_cycles(self, plan, tier):
        """Cycles of one sweep: the whole row count with one tier, the tier's own trials with several."""
        if getattr(plan, "tiers", 1) == 1:
            return self.sweep_cycles
        return self.sweep_cycles - DM_ROW_CYCLES * self.det.history.shape[0] + DM_ROW_CYCLES * plan.tier[tier].ndm

    def active_plan(self):
        return self.state.active

    def has_unfired_cluster(self):
        return self.clus.has_unfired()

    def busy(self):
        return self.state.busy_epoch is not None

    def apply(self, plan):
        self.state.busy_epoch = plan.epoch
        self.norm.set_pending(plan)

    def push(self, spectrum):
        sample = self.norm.push(spectrum)
        if sample is None:
            return
        sample = self.rfi.push(sample, sample.plan)
        for tier_sample in self.scr.push(sample):
            sweep = self.dd.push(tier_sample, tier_sample.plan, spectrum)
            if sweep is not None:
                self.detect(sweep, tier_sample.plan)

    def detect(self, sweep, plan):
        """Detection and clustering of one sweep."""
        self.counters.add("DD_SWEEPS")
        hits, blanked = self.det.sweep(sweep, plan)
        if self.keep_hits:
            self.hits.extend((sweep.batch.t, h) for h in hits)

        clus = self.clus
        switches = clus.plan_switches
        fires = len(clus.fires)
        waiting = clus.has_unfired()
        clus.batch_start(sweep.batch, plan)
        for hit in hits:
            clus.hit(hit)
        released = clus.batch_end(sweep.batch, plan)
        if clus.plan_switches != switches:
            self.state.active = plan
            self.counters.add("PLAN_APPLIED", clus.plan_switches - switches)
            if self.state.busy_epoch == plan.epoch:
                self.state.busy_epoch = None

        done = sweep.batch.sources[-1]
        if sweep.batch.tier == 0:
            self.batch_done[sweep.batch.t] = done
        self.tier_batch_done[(sweep.batch.tier, sweep.batch.t)] = done
        start = max(done.cycle + FRONT_LATENCY, self.state.sweep_end)
        self.state.sweep_end = start + self.tier_sweep_cycles(plan, sweep.batch.tier)
        for record in released:
            self.sink.offer(record, self.state.sweep_end, self.counters, clus)
        for fire in clus.fires[fires:]:
            self.triggers.append((fire, done, plan))

        # The model's clusterer changes when the batch's last spectrum is
        # sent, and the DUT's by the end of the sweep
        if clus.has_unfired() != waiting or len(clus.fires) != fires:
            self.cluster_changes.append((done.cycle, self.state.sweep_end))


class Sink:
    """Candidate FIFO in front of a sink that is either free or stalled for a window.

    While the sink is stalled the FIFO and the output stage hold
    CAND_FIFO_DEPTH + 1 records. Outside the window the sink drains at once,
    which holds as long as no record leaves near either end of the window.
    """

    def __init__(self, stall):
        self.stall = stall  # (from, cycles) or None
        self.records = []
        self.held = 0

    def offer(self, record, cycle, counters, clus):
        if self.stall is not None:
            begin, length = self.stall
            if begin <= cycle < begin + length:
                if self.held >= CAND_FIFO_DEPTH + 1:
                    counters.add("CL_FIFO_DROP")
                    clus.overflow = True
                    return
                self.held += 1
            else:
                self.held = 0
        if clus.overflow:
            record.overflow = True
            clus.overflow = False
        counters.add("CL_RECORDS")
        self.records.append(record)


def run(
    nchan, ndm_max, beats, regops, drain=0, stall=None, seed=0, keep_hits=False, variant="stream", tiers=1, flips=()
):
    """Run a whole case; regops are RegOp and beats are (idle, tlast, tuser, tdata)
    spectrum beats, or (idle, tlast, tuser, tkeep, tdata) frame beats for the packet variant.
    """
    counters = Counters()
    regs = Registers(nchan, ndm_max, tiers=tiers)
    sink = Sink(stall)
    search = Search(nchan, ndm_max, counters, seed=seed, keep_hits=keep_hits, sink=sink)
    search.sweep_cycles = 32 + 3 + 16 * ndm_max
    if variant == "pkt":
        fe = PacketFrontEnd(nchan, regs.fe, counters)
        inputs = split_frames(beats)
    else:
        fe = StreamFrontEnd(nchan, regs.fe, counters)
        inputs = split_beats(beats, nchan)
    fe.flips = set(flips)
    result = Result(inputs=inputs)

    ops_by_ord = {}
    for op in regops:
        ops_by_ord.setdefault(max(op.ord, 0), []).append(op)

    def do_ops(ordinal):
        for op in ops_by_ord.get(ordinal, []):
            if op.kind == "R":
                result.reads.append(op)
                continue
            if search.busy() and regs.is_plan_address(op.addr, op.data):
                counters.add("REG_REFUSED")
                result.refused_writes += 1
                continue
            # A write is taken to take effect right after the input before it,
            # as the testbench makes it then.
            settings = op.addr in (P.REG_FE_PERIOD, P.REG_FE_TIMEOUT)
            was_on = regs.fe.period != 0
            if settings:
                fe.settle(last_cycle)
            plan = regs.write(op.addr, op.data, counters)
            if plan is not None:
                search.apply(plan)
            if settings and not was_on and regs.fe.period != 0 and fe.expected is not None:
                fe.switched_on(last_cycle)

    def forward(spectra):
        for spectrum in spectra:
            result.spectra_out.append(spectrum)
            search.push(spectrum)

    def watchdog_until(limit):
        while True:
            deadline = fe.next_deadline()
            if deadline is None or deadline >= limit:
                return
            made = fe.watchdog_fill(search)
            if made is not None:
                forward(made if isinstance(made, list) else [made])

    last_cycle = 0
    for item in inputs:
        do_ops(item.ordinal)
        watchdog_until(item.end - FILL_WAIT if variant == "pkt" else item.end)
        forward(fe.receive(item, search))
        last_cycle = item.end
    do_ops(len(inputs))
    watchdog_until(last_cycle + drain)

    result.records = [r for r in sink.records]
    result.counters = {CNT[name]: value for name, value in counters.value.items() if name not in CNT_UNPREDICTED}
    result.sweeps = counters["DD_SWEEPS"]
    result.hits = search.hits
    result.triggers = search.triggers
    result.batch_done = search.batch_done
    result.tier_batch_done = search.tier_batch_done
    result.front_end = fe
    result.cluster_changes = search.cluster_changes
    result.dead = search.norm.dead.copy()
    result.sk_flag = search.rfi.sk_flag.copy()
    return result
