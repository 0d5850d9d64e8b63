from dataclasses import dataclass, field

import numpy as np

from .params import DEPTH, LANES, delay_table


@dataclass
class Batch:
    """Four decimated samples and their tags, as staged for one sweep."""

    t: int  # time of lane 0, a multiple of 4
    counts: list
    fills: list
    epoch: int
    restart: bool
    sources: list = field(default_factory=list)  # front-end spectra of each lane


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
    """Circular per-channel delay lines and the sum over channels."""

    def __init__(self, nchan, rng=None, depth=DEPTH, upward=False):
        self.nchan = nchan
        self.depth = depth  # samples per channel of this beam's region
        self.upward = upward  # every sweep upward, as at four beams
        # Contents before the first write are arbitrary; the blanking covers them
        rng = rng or np.random.default_rng(0)
        self.line = rng.integers(-8, 8, size=(nchan, depth), dtype=np.int64)
        self.lanes = []
        self.plan = None
        self.delays = None
        self.sweep_index = 0
        self.batches = 0  # batches written since reset

    def push(self, sample, plan, source):
        """Take one sample; returns a Sweep when a batch of four is complete."""
        self.lanes.append((sample, source))
        if len(self.lanes) < LANES:
            return None
        lanes = self.lanes
        self.lanes = []
        first = lanes[0][0]
        batch = Batch(
            t=first.t,
            counts=[s.count for s, _ in lanes],
            fills=[s.fill for s, _ in lanes],
            epoch=lanes[-1][0].epoch,
            restart=any(s.restart for s, _ in lanes),
            sources=[src for _, src in lanes],
        )
        if plan is not self.plan:
            self.plan = plan
            self.delays = delay_table(plan)
            self.sweep_index = 0

        # The write pointer counts batches since reset, whatever the sample time
        base = LANES * self.batches
        self.batches += 1
        for lane, (sample, _) in enumerate(lanes):
            self.line[:, (base + lane) % self.depth] = sample.q

        channels = np.arange(self.nchan)[None, :, None]
        times = base + np.arange(LANES)[None, None, :] - self.delays[:, :, None]
        dd = self.line[channels, times % self.depth].sum(axis=1)
        order = sweep_order(plan.ndm, 0 if self.upward else self.sweep_index)
        self.sweep_index += 1
        return Sweep(batch=batch, order=order, dd=dd)
