import numpy as np

from .norm import Q_MAX, Q_MIN, Sample

TIME_MASK = (1 << 32) - 1

# Requantization of a tier-k sum, q = (S x M_k + 2^(F_k - 1)) >> F_k
SCALE = {1: (181, 8), 2: (1, 1), 3: (181, 9)}


def requantize(total, tier):
    multiplier, shift = SCALE[tier]
    value = (np.asarray(total, dtype=np.int64) * multiplier + (1 << (shift - 1))) >> shift
    return np.clip(value, Q_MIN, Q_MAX)


class Scrunch:
    """Time-scrunched samples of tiers 1 to 3 from the cleaned tier-0 samples."""

    def __init__(self, nchan):
        self.nchan = nchan
        self.sums = {}  # tier to its open sum, fill and restart

    def push(self, sample):
        """Tier-0 sample in, the samples it completes out, tier 0 first and then ascending."""
        out = [sample]
        tiers = getattr(sample.plan, "tiers", 1)
        for tier in range(1, tiers):
            span = 1 << tier
            if sample.t % span == 0:
                self.sums[tier] = [np.zeros(self.nchan, dtype=np.int64), False, False]
            total = self.sums.get(tier)
            if total is None:
                # A tier the plan added starts at a multiple of its batch, so this never happens
                raise RuntimeError(f"tier {tier} sum opened at sample {sample.t}")
            total[0] = total[0] + sample.q
            total[1] |= bool(sample.fill)
            total[2] |= bool(sample.restart)
            if (sample.t + 1) % span:
                continue
            del self.sums[tier]
            zeros = np.zeros(self.nchan, dtype=np.int64)
            out.append(
                Sample(
                    t=(sample.t >> tier) & TIME_MASK,
                    count=sample.count,
                    fill=total[1],
                    restart=total[2],
                    epoch=sample.epoch,
                    q=requantize(total[0], tier),
                    power=zeros,
                    plan=sample.plan,
                    tier=tier,
                )
            )
        return out
