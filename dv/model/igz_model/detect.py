from dataclasses import dataclass

import numpy as np

from .params import DM_PER_GROUP, LANES, WIDTHS

HISTORY = 15  # dedispersed samples kept per trial
SNR_MAX = 65535
DEV_MAX = (1 << 22) - 1
THR_MAX = (1 << 23) - 1
MAD_TO_SIGMA = 20534  # sqrt(pi / 2), unsigned 2.14
TIME_MASK = (1 << 32) - 1
AGE_MAX = 64
CLIP_DEVS = 3
HOLD_MAX = 32  # more passing values than this mean the level moved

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


class Detector:
    """Box and snr for every trial of a sweep."""

    def __init__(self, ndm_max, counters, rng=None):
        self.counters = counters
        rng = rng or np.random.default_rng(1)
        # RAM contents after reset are arbitrary
        self.history = rng.integers(-2048, 2048, size=(ndm_max, HISTORY), dtype=np.int64)
        groups = ndm_max // DM_PER_GROUP
        self.mean = rng.integers(-(1 << 21), 1 << 21, size=(groups, WIDTHS), dtype=np.int64)
        self.dev = rng.integers(0, 1 << 22, size=(groups, WIDTHS), dtype=np.int64)
        self.thr = np.zeros((groups, WIDTHS), dtype=np.int64)
        self.recip = np.zeros((groups, WIDTHS), dtype=np.int64)
        self.shift = np.zeros((groups, WIDTHS), dtype=np.int64)
        self.age = np.zeros(groups, dtype=np.int64)
        self.epoch = None
        self.phase = STALE
        self.t0 = 0
        self.warm_left = 0
        self.plan = None

    def _restart_stats(self):
        self.age[:] = 0

    def _blanking(self, batch, plan):
        if self.epoch is None or batch.epoch != self.epoch or plan is not self.plan:
            new_epoch = True
            self.epoch = batch.epoch
            self.plan = plan
        else:
            new_epoch = False
        if new_epoch or batch.restart:
            self.t0 = batch.t
            self.phase = STALE
            self._restart_stats()
        elif self.phase == STALE and ((batch.t - self.t0) & TIME_MASK) >= plan.max_delay + 16:
            self.phase = WARM
            self.warm_left = plan.snr_warm
            self._restart_stats()
        if self.phase == WARM and self.warm_left == 0:
            self.phase = LIVE
        blanked = self.phase != LIVE
        if self.phase == WARM:
            self.warm_left -= 1
        return blanked

    def sweep(self, sweep, plan):
        """Return the hits of one sweep in clusterer order, and whether it was blanked."""
        batch = sweep.batch
        ndm = plan.ndm
        blanked = self._blanking(batch, plan)
        if blanked:
            self.counters.add("SNR_BLANKED")

        box = boxcars(self.history[:ndm], sweep.dd)
        self.history[:ndm] = np.concatenate([self.history[:ndm], sweep.dd], axis=1)[:, LANES:]

        groups = ndm // DM_PER_GROUP
        box_g = box.reshape(groups, DM_PER_GROUP, LANES, WIDTHS)
        age = self.age[:groups]
        ready = age >= 2
        ref = np.where(age[:, None] == 0, 0, self.mean[:groups])  # [groups, widths]
        dev = self.dev[:groups]
        thr = self.thr[:groups]
        diff = box_g * 64 - ref[:, None, None, :]

        passed = (
            ready[:, None, None, None] & (dev >= plan.snr_floor * 64)[:, None, None, :] & (diff > thr[:, None, None, :])
        )
        snr = snr_of(
            np.maximum(diff, 0),
            self.recip[:groups][:, None, None, :],
            self.shift[:groups][:, None, None, :],
        )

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
                        )
                    )
            self.counters.add("SNR_HITS", len(hits))

        self._update(diff, groups, plan)
        return hits, blanked

    def _update(self, diff, groups, plan):
        age = self.age[:groups].copy()
        ready = age >= 2
        mean = self.mean[:groups]
        dev = self.dev[:groups]

        # Group values
        values = diff.transpose(0, 3, 1, 2).reshape(groups, WIDTHS, DM_PER_GROUP * LANES)
        limit = np.minimum(THR_MAX, CLIP_DEVS * dev)[:, :, None]
        clipped = np.where(ready[:, None, None], np.clip(values, -limit, limit), values)
        total = clipped.sum(axis=2)
        magnitude = np.abs(clipped).sum(axis=2)
        ref = np.where(age[:, None] == 0, 0, mean)
        gmean = ref + ((total + 32) >> 6)
        gmad = (magnitude + 32) >> 6
        gdev = np.minimum(DEV_MAX, (gmad * MAD_TO_SIGMA + (1 << 13)) >> 14)

        # Weight falls with the age
        rate = sum((age >= (1 << bit)).astype(np.int64) for bit in range(1, 7))[:, None]
        half = np.left_shift(1, np.maximum(rate - 1, 0))
        new_mean = np.where(ready[:, None], mean + ((gmean - mean + half) >> rate), gmean)
        new_dev = np.where(ready[:, None], dev + ((gdev - dev + half) >> rate), gdev)

        # Hold a width whose group holds a pulse
        over = (values > self.thr[:groups][:, :, None]).sum(axis=2)
        held = ready[:, None] & (over >= 1) & (over <= HOLD_MAX)
        thr = np.minimum(THR_MAX, (plan.snr_thr * new_dev + 128) >> 8)
        recip, shift = reciprocal(new_dev)
        self.mean[:groups] = np.where(held, mean, new_mean)
        self.dev[:groups] = np.where(held, dev, new_dev)
        self.thr[:groups] = np.where(held, self.thr[:groups], thr)
        self.recip[:groups] = np.where(held, self.recip[:groups], recip)
        self.shift[:groups] = np.where(held, self.shift[:groups], shift)
        self.age[:groups] = np.minimum(AGE_MAX, age + 1)
