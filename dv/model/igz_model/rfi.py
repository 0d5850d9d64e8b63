import numpy as np

from .norm import Q_MAX, Q_MIN, Sample


def zero_dm_table():
    """R[n] = floor(2^16 / n + 1/2) for n = 1..256, R[0] = 0."""
    table = np.zeros(257, dtype=np.int64)
    for n in range(1, 257):
        table[n] = ((1 << 17) + n) // (2 * n)
    return table


RECIP = zero_dm_table()


def zero_dm_mean(total, count):
    """Zero-DM mean in units of 1/16 sample."""
    return (int(total) * int(RECIP[count]) + (1 << 11)) >> 12


class Excision:
    """Per-spectrum excision and the per-channel SK estimator."""

    def __init__(self, nchan, counters):
        self.nchan = nchan
        self.counters = counters
        self.plan = None
        self.epoch = None
        self.sk_flag = np.zeros(nchan, dtype=bool)
        self.impulse_times = []
        self._new_block()

    def _new_block(self):
        self.s1 = np.zeros(self.nchan, dtype=np.int64)
        self.s2 = np.zeros(self.nchan, dtype=np.int64)
        self.block_len = 0

    def push(self, sample: Sample, plan):
        if self.epoch is None or sample.epoch != self.epoch or plan is not self.plan:
            self.plan = plan
            self.epoch = sample.epoch
            switch = True
        else:
            switch = False
        if switch or sample.restart:
            self.sk_flag = np.zeros(self.nchan, dtype=bool)
            self._new_block()
        plan = self.plan
        if sample.fill:
            return sample

        dead = sample.dead if sample.dead is not None else np.zeros(self.nchan, dtype=bool)
        excluded = plan.mask | self.sk_flag | dead
        live = ~excluded
        q_in = sample.q.astype(np.int64)
        total = int(np.sum(q_in[live]))
        count = int(np.count_nonzero(live))
        mean = zero_dm_mean(total, count)

        if plan.impulse_en and abs(mean) > plan.impulse_thresh:
            self.counters.add("RFI_IMPULSE")
            self.impulse_times.append(sample.t)
            q = np.zeros(self.nchan, dtype=np.int64)
            blanked = True
        else:
            blanked = False
            if plan.zerodm_en:
                q = np.clip((16 * q_in - mean + 8) >> 4, Q_MIN, Q_MAX)
            else:
                q = q_in
            q = np.where(excluded, 0, q)

        if not blanked:
            self._accumulate(sample.power)
        return Sample(
            sample.t,
            sample.count,
            False,
            sample.restart,
            sample.epoch,
            q,
            sample.power,
            plan,
            sample.dead,
        )

    def _accumulate(self, power):
        plan = self.plan
        p = power.astype(np.int64)
        self.s1 += p
        self.s2 += p * p
        self.block_len += 1
        if self.block_len < (1 << plan.sk_log2m):
            return
        s1_sq = self.s1 * self.s1
        middle = self.s2 << (12 + plan.sk_log2m)
        outside = (plan.sk_lo * s1_sq > middle) | (middle > plan.sk_hi * s1_sq)
        if plan.sk_en:
            self.counters.add("RFI_SK_FLAG", int(np.count_nonzero(outside)))
            self.sk_flag = outside
        else:
            self.sk_flag = np.zeros(self.nchan, dtype=bool)
        self._new_block()
