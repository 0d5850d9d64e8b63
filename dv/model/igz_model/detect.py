from dataclasses import dataclass

import numpy as np

from .params import DM_PER_GROUP, LANES, WIDTHS, tier_plans

HISTORY = 15  # dedispersed samples kept per trial
SNR_MAX = 65535
DEV_MAX = (1 << 22) - 1
THR_MAX = (1 << 23) - 1
TIME_MASK = (1 << 32) - 1

# NOISE ESTIMATE
FRACTION = 10  # bits kept below the Q.6 unit in the running mean and deviation
ROOT = np.array([16384, 23170, 32768, 46341, 65536], dtype=np.int64)  # sqrt(2^c), unsigned 2.14
MAD_TO_SIGMA = 20534  # sqrt(pi / 2), unsigned 2.14
CENSORED_TO_SIGMA = 22561  # 1 / 0.72620, mean magnitude of unit noise censored at 2 sigma
CENSOR_SUBSTITUTE = 13073  # sqrt(2 / pi), unsigned 2.14
HOLD_DEVS = 3
HOLD_MAX = 32  # more values than this above the hold level mean the level moved
HOLD_MIN_AGE = 8  # a younger estimate may be far too low to hold on
HOLD_RUN = 3  # held sweeps in a row before an update is forced

STALE = 0
WARM = 1
LIVE = 2


@dataclass
class Hit:
    t: int
    count: int
    dm: int
    width: int
    snr: int
    fill: bool
    epoch: int
    tier: int = 0  # t and dm count samples and trials of this tier
    tau: int = 0  # time and position on the common axes, set by the clusterer
    pos: int = 0


@dataclass
class Blanking:
    """Blanking state of one tier."""

    epoch: int = None
    plan: object = None
    phase: int = STALE
    t0: int = 0
    warm_left: int = 0


def _tier0_field(name):
    def read(det):
        return getattr(det.blanking.setdefault(0, Blanking()), name)

    def write(det, value):
        setattr(det.blanking.setdefault(0, Blanking()), name, value)

    return property(read, write)


def boxcars(history, dd):
    """Boxcars [ndm, LANES, WIDTHS] from the last 15 samples and four new ones.

    history holds [ndm, 15] with the oldest first, dd holds [ndm, 4].
    """
    series = np.concatenate([history, dd], axis=1)
    zero = np.zeros((series.shape[0], 1), dtype=np.int64)
    csum = np.concatenate([zero, np.cumsum(series, axis=1)], axis=1)
    out = np.empty((series.shape[0], LANES, WIDTHS), dtype=np.int64)
    for lane in range(LANES):
        end = HISTORY + lane + 1
        for code in range(WIDTHS):
            out[:, lane, code] = csum[:, end] - csum[:, end - (1 << code)]
    return out


def reciprocal(dev):
    """Mantissa and exponent of the reciprocal deviation, vectorized."""
    dev = np.asarray(dev, dtype=np.int64)
    shift = np.zeros_like(dev)
    nonzero = dev > 0
    shift[nonzero] = np.floor(np.log2(dev[nonzero])).astype(np.int64)
    # Guard the float log against values just under a power of two
    shift += (nonzero & ((dev >> np.minimum(shift + 1, 62)) > 0)).astype(np.int64)
    shift -= (nonzero & ((dev >> shift) == 0)).astype(np.int64)
    norm = np.where(nonzero, dev << (21 - shift), 1)
    recip = np.where(nonzero, np.minimum(SNR_MAX, (1 << 37) // norm), SNR_MAX)
    return recip, np.where(nonzero, shift, 0)


def snr_of(diff, recip, shift):
    """Unsigned 8.8 S/N of a positive Q.6 difference, rounded half up, saturating."""
    value = (diff * recip + (np.int64(1) << (7 + shift))) >> (8 + shift)
    return np.minimum(SNR_MAX, value)


def rounded(value):
    """Q.6 value of a statistic kept with FRACTION extra bits, rounded half up."""
    return (value + (1 << (FRACTION - 1))) >> FRACTION


def derived(mean_x, dev_x, age):
    """Reference and deviation in force per width code, [groups, WIDTHS], from the width-1 entry."""
    codes = np.arange(WIDTHS)
    ref = np.where(age[:, None] == 0, 0, rounded(mean_x)[:, None] << codes[None, :])
    dev = np.minimum(DEV_MAX, (rounded(dev_x)[:, None] * ROOT[None, :] + (1 << 13)) >> 14)
    return ref, dev


class Detector:
    """Box and snr for every trial of a sweep."""

    def __init__(self, ndm_max, counters, rng=None):
        self.counters = counters
        rng = rng or np.random.default_rng(1)
        # RAM contents after reset are arbitrary
        self.history = rng.integers(-2048, 2048, size=(ndm_max, HISTORY), dtype=np.int64)
        groups = ndm_max // DM_PER_GROUP
        self.mean_x = rng.integers(-(1 << 27), 1 << 27, size=groups, dtype=np.int64)
        self.dev_x = rng.integers(0, (DEV_MAX << FRACTION) + 1, size=groups, dtype=np.int64)
        self.age = np.zeros(groups, dtype=np.int64)
        self.held_run = np.zeros(groups, dtype=np.int64)
        self.blanking = {}  # tier to its Blanking

    # Tier 0's blanking state, the only one of a one-tier plan
    epoch = _tier0_field("epoch")
    plan = _tier0_field("plan")
    phase = _tier0_field("phase")
    t0 = _tier0_field("t0")

    def _restart_stats(self, groups):
        self.age[groups] = 0
        self.held_run[groups] = 0

    def entries(self, groups, first=0):
        """Reference and deviation in force per width code for groups first .. first + groups - 1."""
        rows = slice(first, first + groups)
        return derived(self.mean_x[rows], self.dev_x[rows], self.age[rows])

    def _blanking(self, batch, plan, tier, groups):
        state = self.blanking.setdefault(tier, Blanking())
        max_delay = tier_plans(plan)[tier].max_delay
        if state.epoch is None or batch.epoch != state.epoch or plan is not state.plan:
            new_epoch = True
            state.epoch = batch.epoch
            state.plan = plan
        else:
            new_epoch = False
        if new_epoch or batch.restart:
            state.t0 = batch.t
            state.phase = STALE
            self._restart_stats(groups)
        elif state.phase == STALE and ((batch.t - state.t0) & TIME_MASK) >= max_delay + 16:
            state.phase = WARM
            state.warm_left = plan.snr_warm
            self._restart_stats(groups)
        if state.phase == WARM and state.warm_left == 0:
            state.phase = LIVE
        blanked = state.phase != LIVE
        if state.phase == WARM:
            state.warm_left -= 1
        return blanked

    def sweep(self, sweep, plan):
        """Return the hits of one sweep in clusterer order, and whether it was blanked."""
        batch = sweep.batch
        tier = getattr(batch, "tier", 0)
        own = tier_plans(plan)[tier]
        ndm = own.ndm
        rows = slice(own.row_base, own.row_base + ndm)
        first = own.row_base // DM_PER_GROUP
        groups = ndm // DM_PER_GROUP
        group_rows = slice(first, first + groups)
        blanked = self._blanking(batch, plan, tier, group_rows)
        if blanked:
            self.counters.add("SNR_BLANKED")

        box = boxcars(self.history[rows], sweep.dd)
        self.history[rows] = np.concatenate([self.history[rows], sweep.dd], axis=1)[:, LANES:]

        # Score against the entries in force
        box_g = box.reshape(groups, DM_PER_GROUP, LANES, WIDTHS)
        ready = self.age[group_rows] >= 2
        ref, dev = self.entries(groups, first)
        thr = np.minimum(THR_MAX, (plan.snr_thr * dev + 128) >> 8)
        recip, shift = reciprocal(dev)
        diff = box_g * 64 - ref[:, None, None, :]

        passed = (
            ready[:, None, None, None] & (dev >= plan.snr_floor * 64)[:, None, None, :] & (diff > thr[:, None, None, :])
        )
        snr = snr_of(np.maximum(diff, 0), recip[:, None, None, :], shift[:, None, None, :])

        hits = []
        if not blanked:
            any_pass = passed.any(axis=3)
            for trial in sweep.order:
                group, member = divmod(int(trial), DM_PER_GROUP)
                for lane in range(LANES):
                    if not any_pass[group, member, lane]:
                        continue
                    # argmax takes the first maximum, so ties go to the narrower width
                    values = np.where(passed[group, member, lane], snr[group, member, lane], -1)
                    code = int(np.argmax(values))
                    hits.append(
                        Hit(
                            t=(batch.t + lane) & TIME_MASK,
                            count=batch.counts[lane],
                            dm=int(trial),
                            width=code,
                            snr=int(values[code]),
                            fill=batch.fills[lane],
                            epoch=batch.epoch,
                            tier=tier,
                        )
                    )
            self.counters.add("SNR_HITS", len(hits))

        self._update(diff[..., 0].reshape(groups, DM_PER_GROUP * LANES), groups, plan, first)
        return hits, blanked

    def _update(self, values, groups, plan, first=0):
        """Update the width-1 entry of every group from its 64 width-1 values [groups, 64]."""
        rows = slice(first, first + groups)
        age = self.age[rows].copy()
        run = self.held_run[rows]
        mean_x = self.mean_x[rows]
        dev_x = self.dev_x[rows]
        ref = np.where(age == 0, 0, rounded(mean_x))
        dev = rounded(dev_x)
        cap = 1 << plan.snr_rate
        restart = (age >= 2) & (dev < plan.snr_floor * 64)
        ready = (age >= 2) & ~restart

        # Censor far values once the entry has a deviation
        outlier = ready[:, None] & (np.abs(values) > (dev << 1)[:, None])
        substitute = (dev * CENSOR_SUBSTITUTE + (1 << 13)) >> 14
        total = np.where(outlier, 0, values).sum(axis=1)
        magnitude = np.where(outlier, substitute[:, None], np.abs(values)).sum(axis=1)
        scale = np.where(ready, CENSORED_TO_SIGMA, MAD_TO_SIGMA)
        gmean_x = (ref << FRACTION) + (total << (FRACTION - 6))
        gdev_x = np.minimum(DEV_MAX << FRACTION, (magnitude * scale + (1 << (FRACTION - 1))) >> FRACTION)

        # Weight falls with the age
        rate = sum((age >= (1 << bit)).astype(np.int64) for bit in range(1, plan.snr_rate + 1))
        half = np.left_shift(1, np.maximum(rate - 1, 0))
        new_mean = np.where(ready, mean_x + ((gmean_x - mean_x + half) >> rate), gmean_x)
        new_dev = np.where(ready, dev_x + ((gdev_x - dev_x + half) >> rate), gdev_x)

        # Hold a settled group that holds a pulse, at most HOLD_RUN sweeps in a row
        far = (values > np.minimum(THR_MAX, HOLD_DEVS * dev)[:, None]).sum(axis=1)
        wanted = ready & (age >= HOLD_MIN_AGE) & (far >= 1) & (far <= HOLD_MAX)
        held = wanted & (run != HOLD_RUN)

        self.mean_x[rows] = np.where(held, mean_x, new_mean)
        self.dev_x[rows] = np.where(held, dev_x, new_dev)
        self.held_run[rows] = np.where(held, run + 1, 0)
        self.age[rows] = np.where(restart, 1, np.minimum(cap, age + 1))
