from dataclasses import dataclass

import numpy as np

Q_MIN = -8
Q_MAX = 7
J_MAX = 4095
U_MAX = 65535


@dataclass
class Sample:
    """One decimated sample of every channel, as a unit sends it on."""

    t: int  # decimated sample time
    count: int  # counter of the first input spectrum of the group
    fill: bool
    restart: bool
    epoch: int
    q: np.ndarray  # int64 per channel, -8..7
    power: np.ndarray  # int64 decimated power per channel
    plan: object = None  # plan the sample is processed under
    dead: np.ndarray = None  # dead channels after the previous sample
    tier: int = 0  # t counts samples of this tier


def rsqrt_table():
    """RSQRT(i) for i = 128 p + f, as the constant table holds it."""
    index = np.arange(256)
    parity = index >> 7
    frac = index & 127
    m = (1.0 + (frac + 0.5) / 128.0) * (2.0**parity)
    return np.floor(65536.0 / np.sqrt(m) + 0.5).astype(np.int64)


RSQRT = rsqrt_table()


def msb(value):
    """Position of the most significant one, 0 for 0, vectorized over int64."""
    value = np.asarray(value, dtype=np.int64)
    out = np.zeros(value.shape, dtype=np.int64)
    rest = value.copy()
    for step in (32, 16, 8, 4, 2, 1):
        big = rest >> step > 0
        out += np.where(big, step, 0)
        rest = np.where(big, rest >> step, rest)
    return out


def round_s(value, shift):
    half = 0 if shift == 0 else 1 << (shift - 1)
    return (value + half) >> shift


DITHER_FLOOR = 1 << 20  # one input unit squared


def bit_reverse4(channel):
    """The four low bits of the channel in reverse order."""
    channel = np.asarray(channel, dtype=np.int64)
    return ((channel & 1) << 3) | ((channel & 2) << 1) | ((channel & 4) >> 1) | ((channel & 8) >> 3)


def dither(t, nchan, var=None):
    """Requantization dither r of every channel at sample time t, 0..15.

    With the stored variance given, a channel under one input unit squared
    gets 7, which cancels the offset and leaves it undithered.
    """
    r = (5 * t + bit_reverse4(np.arange(nchan, dtype=np.int64))) & 15
    if var is None:
        return r
    return np.where(np.asarray(var, dtype=np.int64) < DITHER_FLOOR, 7, r)


def requantize(power, mean, var, norm_gain, t):
    """Unclipped qr from P and the stored mean and variance (before update)."""
    d = (power << 16) - mean
    e = (d >> 12) + dither(t, power.shape[-1], var) - 7
    n = msb(var)
    f = ((var << 7) >> n) & 127
    index = 128 * (n & 1) + f
    gain = (norm_gain * RSQRT[index] + (1 << 13)) >> 14
    y = e * gain
    sh = 8 + (n >> 1)
    return (y + (np.int64(1) << (sh - 1))) >> sh


class PlanGate:
    """The plan waiting at norm, and the normalizers that switch to it together.

    Every beam switches at one point: the first batch boundary that any beam
    reaches after the plan was accepted. A beam caught inside a batch takes the
    plan there, drops a partial decimation sum if DECIM changes, and its batch
    carries the new epoch.
    """

    def __init__(self):
        self.pending = None
        self.members = []

    def switch(self, starter):
        plan = self.pending
        self.pending = None
        for norm in self.members:
            if norm is not starter:
                norm.catch(plan)
        return plan


class Normalizer:
    """Decimation and requantization with per-channel state."""

    def __init__(self, nchan, counters, rng=None, gate=None):
        self.nchan = nchan
        self.counters = counters
        rng = rng or np.random.default_rng(2)
        # RAM contents are arbitrary until the first sample after a restart
        self.mean = rng.integers(0, 1 << 27, size=nchan, dtype=np.int64)
        self.var = rng.integers(0, 1 << 41, size=nchan, dtype=np.int64)
        self.under = rng.integers(0, 1 << 16, size=nchan, dtype=np.int64)
        self.dead = np.zeros(nchan, dtype=bool)
        self.plan = None
        self.gate = gate or PlanGate()
        self.gate.members.append(self)
        self.t = 0
        self.j = 0
        self.restart_batch = False  # restart flag runs to the end of the batch
        self.group = None

    @property
    def pending(self):
        return self.gate.pending

    def set_pending(self, plan):
        self.gate.pending = plan

    def catch(self, plan):
        """Take a plan that another beam switched to, wherever this beam is in its batch."""
        old = self.plan
        self.plan = plan
        if old is not None and old.decim == plan.decim:
            if self.group is not None:
                self.group["plan"] = plan
            return
        self.group = None
        self.j = 0
        self.restart_batch = True

    def switch_step(self):
        """Sample times at which the pending plan may take over.

        A plan with tiers switches only where no batch of its largest tier or
        of the old plan's would be cut.
        """
        tiers = max(getattr(self.gate.pending, "tiers", 1), getattr(self.plan, "tiers", 1) if self.plan else 1)
        return 4 << (tiers - 1)

    def _start_group(self, spectrum):
        restart = bool(spectrum.resync)
        if self.gate.pending is not None and self.t % self.switch_step() == 0:
            old = self.plan
            self.plan = self.gate.switch(self)
            if old is None or old.decim != self.plan.decim:
                restart = True
        if self.plan is None:
            return False
        if restart:
            self.j = 0
            self.restart_batch = True
        self.group = {
            "len": 0,
            "acc": np.zeros(self.nchan, dtype=np.int64),
            "fill": False,
            "count": spectrum.count,
            "plan": self.plan,
        }
        return True

    def push(self, spectrum):
        """Take one input spectrum; returns a Sample when a decimation group completes."""
        if spectrum.resync:
            self.group = None
        if self.group is None and not self._start_group(spectrum):
            self.counters.add("NORM_IDLE_DROP")
            return None
        group = self.group
        group["len"] += 1
        group["fill"] |= spectrum.fill
        if not spectrum.fill:
            group["acc"] += spectrum.powers.astype(np.int64)
        if group["len"] < group["plan"].decim:
            return None
        self.group = None
        return self._sample(group)

    def _sample(self, group):
        plan = group["plan"]
        dead_before = self.dead.copy()
        restart = self.restart_batch
        if self.t % 4 == 3:
            self.restart_batch = False
        t = self.t
        self.t += 1
        self.counters.add("NORM_SPECTRA")
        zeros = np.zeros(self.nchan, dtype=np.int64)
        if group["fill"]:
            return Sample(t, group["count"], True, restart, plan.epoch, zeros, zeros.copy(), plan, dead_before)

        power = group["acc"]
        j = self.j
        qr = requantize(power, self.mean, self.var, plan.norm_gain, t)

        # Statistics update
        if j == 0:
            self.mean = power << 16
            self.var = np.zeros(self.nchan, dtype=np.int64)
            self.under = np.zeros(self.nchan, dtype=np.int64)
            self.dead[:] = False
            dead_after = np.zeros(self.nchan, dtype=bool)
        else:
            shift = min(plan.norm_shift, (j + 1).bit_length() - 1)
            d = (power << 16) - self.mean
            d4 = (d + (1 << 11)) >> 12
            x = d4 * d4
            self.mean = self.mean + round_s(d, shift)
            self.var = self.var + round_s((x << 12) - self.var, shift)
            low = self.var < plan.dead_floor * (1 << 20)
            self.under = np.where(low, np.minimum(U_MAX, self.under + 1), 0)
            dead_after = low & (self.under >= plan.dead_spectra)
            newly = dead_after & ~self.dead
            self.counters.add("NORM_DEAD", int(np.count_nonzero(newly)))
            self.dead = dead_after.copy()
        self.j = min(J_MAX, j + 1)

        if j < 2:
            q = zeros.copy()
        else:
            clipped = ~dead_after & ((qr < Q_MIN) | (qr > Q_MAX))
            self.counters.add("NORM_CLIP", int(np.count_nonzero(clipped)))
            q = np.clip(qr, Q_MIN, Q_MAX)
        q = np.where(dead_after, 0, q)
        out_power = np.where(dead_after, 0, power)
        return Sample(t, group["count"], False, restart, plan.epoch, q, out_power, plan, dead_before)
