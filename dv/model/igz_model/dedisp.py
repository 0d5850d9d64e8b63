from dataclasses import dataclass, field

import numpy as np

from .params import DEPTH, LANES, delay_table, tier_plans


@dataclass
class Batch:
    """Four decimated samples and their tags, as staged for one sweep."""

    t: int  # time of lane 0, a multiple of 4
    counts: list
    fills: list
    epoch: int
    restart: bool
    sources: list = field(default_factory=list)  # front-end spectra of each lane
    tier: int = 0  # t and the lanes count samples of this tier


@dataclass
class Sweep:
    batch: Batch
    order: np.ndarray  # trial indices in sweep order
    dd: np.ndarray  # int64 [ndm, LANES], indexed by trial


def sweep_order(ndm, sweep_index):
    """Trials of one sweep: even sweeps run upward, odd sweeps downward."""
    order = np.arange(ndm)
    return order if sweep_index % 2 == 0 else order[::-1]


def accumulator_trace(coef, dm0, ndm, sweeps):
    """Accumulator value at every use, stepped as the delay generator does.

    Returns a list of (trial, acc) over the given number of sweeps. The
    accumulator is loaded with coef * dm0 once and then only adds or subtracts
    coef, so a mismatch with coef * (dm0 + trial) means the stepping is wrong.
    """
    acc = coef * dm0
    trial = 0
    trace = []
    for sweep in range(sweeps):
        up = sweep % 2 == 0
        for step in range(ndm):
            trace.append((trial, acc))
            if step == ndm - 1:
                break
            if up:
                acc += coef
                trial += 1
            else:
                acc -= coef
                trial -= 1
    return trace


class Dedisperser:
    """Circular per-channel delay lines and the sum over channels.

    Each tier has its own region of the lines, its own staging and its own
    write pointer, which counts the tier's batches since reset.
    """

    def __init__(self, nchan, rng=None, depth=DEPTH, upward=False):
        self.nchan = nchan
        self.depth = depth  # samples per channel of this beam's region
        self.upward = upward  # every sweep upward, as at four beams
        # Contents before the first write are arbitrary; the blanking covers them
        rng = rng or np.random.default_rng(0)
        self.line = rng.integers(-8, 8, size=(nchan, depth), dtype=np.int64).astype(np.int8)
        self.lanes = {}  # tier to its staged (sample, source) pairs
        self.plan = None
        self.delays = None
        self.sweep_index = 0
        self.batches = {}  # tier to the batches it has written since reset

    def _reads(self, plan, tier):
        """Minus the delays of a tier modulo its region, [ndm, nchan]."""
        own = tier_plans(plan)[tier]
        region = own.region if getattr(plan, "tier", None) else self.depth
        if region & (region - 1):
            raise ValueError(f"region of {region} samples is not a power of two")
        return ((-delay_table(plan, tier)) % region).astype(np.int32)

    def push(self, sample, plan, source):
        """Take one sample; returns a Sweep when a batch of four is complete."""
        tier = sample.tier
        lanes = self.lanes.setdefault(tier, [])
        lanes.append((sample, source))
        if len(lanes) < LANES:
            return None
        self.lanes[tier] = []
        first = lanes[0][0]
        batch = Batch(
            t=first.t,
            counts=[s.count for s, _ in lanes],
            fills=[s.fill for s, _ in lanes],
            epoch=lanes[-1][0].epoch,
            restart=any(s.restart for s, _ in lanes),
            sources=[src for _, src in lanes],
            tier=tier,
        )
        if plan is not self.plan:
            self.plan = plan
            self.delays = [self._reads(plan, k) for k in range(len(tier_plans(plan)))]
            self.sweep_index = 0

        own = tier_plans(plan)[tier]
        region = own.region if getattr(plan, "tier", None) else self.depth
        offset = LANES * own.word_base
        written = self.batches.get(tier, 0)
        self.batches[tier] = written + 1
        base = LANES * written
        for lane, (sample, _) in enumerate(lanes):
            self.line[:, offset + (base + lane) % region] = sample.q

        # Flat read addresses: channel row, region offset, and the sample back from the write pointer
        back = self.delays[tier]
        rows = (np.arange(self.nchan, dtype=np.int32) * self.depth + offset)[None, :]
        lanes = []
        for lane in range(LANES):
            times = (back + np.int32((base + lane) % region)) & np.int32(region - 1)
            lanes.append(np.take(self.line, rows + times).sum(axis=1, dtype=np.int64))
        dd = np.stack(lanes, axis=1)
        upward = self.upward or getattr(plan, "tiers", 1) > 1
        order = sweep_order(own.ndm, 0 if upward else self.sweep_index)
        self.sweep_index += 1
        return Sweep(batch=batch, order=order, dd=dd)
