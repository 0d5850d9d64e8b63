from dataclasses import dataclass, field

from .params import CLUS_ENTRIES, RELEASE_ENTRIES, TIERS_LIMIT, tier_plans

TIME_MASK = (1 << 32) - 1
SIZE_MAX = 0xFFFF
HIT_COUNT_MAX = 65536
RUN_MAX = 255
POS_MAX = (1 << 13) - 1  # positions of a record are clipped to 13 bits
UNBOUNDED = None  # searched time of a tier the plan no longer has


def before(a, b):
    return ((a - b) & TIME_MASK) >= (1 << 31)


def notafter(a, b):
    return not before(b, a)


def earlier(a, b):
    return a if notafter(a, b) else b


def rel(a, base):
    """Position of time a relative to base, for sorting wrapped times."""
    d = (a - base) & TIME_MASK
    return d - (1 << 32) if d >> 31 else d


@dataclass
class Record:
    count: int
    dm: int
    width: int
    snr: int
    size: int
    dm_lo: int
    dm_hi: int
    storm: bool = False
    truncated: bool = False
    overflow: bool = False
    fill: bool = False
    epoch: int = 0
    t: int = 0  # best time, or storm start time
    beam: int = 0
    tier: int = 0
    pos: int = 0  # position of the best member
    fire: object = field(default=None, compare=False, repr=False)  # Fire of the cluster, None for a storm

    def beats(self):
        beat0 = (self.count & ((1 << 48) - 1)) | (self.dm & 0x3FF) << 48 | (self.width & 7) << 58
        beat0 |= ((self.beam | self.tier) & 3) << 61
        low = min(POS_MAX, max(0, self.dm_lo))
        high = min(POS_MAX, max(0, self.dm_hi))
        flags = (
            int(self.storm)
            | int(self.truncated) << 1
            | int(self.overflow) << 2
            | int(self.fill) << 3
            | int(self.epoch & 1) << 4
        )
        beat1 = (
            (self.snr & 0xFFFF)
            | (self.size & 0xFFFF) << 16
            | flags << 32
            | (low & 0x3FF) << 40
            | (low >> 10) << 37
            | (high & 0x3FF) << 50
            | (high >> 10) << 60
        )
        return beat0, beat1


@dataclass
class Cluster:
    age: int  # serial number, a merged cluster keeps the smallest
    first: int
    last: int
    dm_lo: int
    dm_hi: int
    size: int
    best: object  # Hit
    fired: bool = False
    tier: int = 0  # highest tier among the members
    fire: object = None  # Fire, once fired


@dataclass
class Fire:
    batch_t: int  # batch whose event made it fire
    first: int  # first time of the cluster when it fired
    tier: int = 0  # tier whose searched time it waited on


def better(a, b):
    """Member a is better than member b."""
    if a.snr != b.snr:
        return a.snr > b.snr
    if a.tau != b.tau:
        return before(a.tau, b.tau)
    if a.pos != b.pos:
        return a.pos < b.pos
    return a.tier < b.tier


@dataclass
class Limits:
    w: int = 0
    dmwin: int = 0
    span_max: int = 0
    storm_hits: int = 0
    storm_batches: int = 0
    tiers: int = 1
    lowest: tuple = (0,)  # lowest position of every planned tier
    dm0: tuple = (0,)  # DM0 of every planned tier


class PlanState:
    """Plan of the clusterer, which the beams share: it switches at the first new-epoch batch of any beam."""

    def __init__(self):
        self.limits = Limits()
        self.epoch = None
        self.plan_switches = 0
        self.active = None  # plan in force at the clusterer
        self.busy_epoch = None  # epoch of an applied plan that has not reached the clusterer
        self.sweep_end = 0  # the engines are shared too


class Clusterer:
    """The clusterer, fed event by event in arrival order."""

    def __init__(self, counters, shared=None, beam=0):
        self.counters = counters
        self.beam = beam
        self.shared = shared or PlanState()
        self.clusters = []
        self.queue = []
        self.serial = 0
        self.batch_t = 0
        self.batch_count = 0
        self.batch_epoch = 0
        self.n = 0
        self.run = 0
        self.storm = False
        self.quiet = 0
        self.length = 0
        self.storm_t = 0
        self.storm_count = 0
        self.storm_epoch = 0
        self.storm_tier = 0
        self.fires = []  # Fire of every firing, in order
        self.searched = [UNBOUNDED] * TIERS_LIMIT  # S_k of every tier
        self.batch_tier = 0

    @property
    def limits(self):
        return self.shared.limits

    @limits.setter
    def limits(self, value):
        self.shared.limits = value

    @property
    def epoch(self):
        return self.shared.epoch

    @epoch.setter
    def epoch(self, value):
        self.shared.epoch = value

    @property
    def plan_switches(self):
        return self.shared.plan_switches

    @plan_switches.setter
    def plan_switches(self, value):
        self.shared.plan_switches = value

    def has_unfired(self):
        return any(not c.fired for c in self.clusters)

    # EVENTS
    def _plan_switch(self, batch, plan):
        if self.epoch is not None and batch.epoch == self.epoch:
            return
        first_plan = self.epoch is None
        old_tiers = self.limits.tiers
        self.epoch = batch.epoch
        tiers = getattr(plan, "tiers", 1)
        dm0 = tuple(own.dm0 for own in tier_plans(plan))
        self.limits = Limits(
            w=plan.clus_w,
            dmwin=plan.clus_dmwin,
            span_max=plan.span_max,
            storm_hits=plan.storm_hits,
            storm_batches=plan.storm_batches,
            tiers=tiers,
            lowest=tuple((dm0[k] << k) - dm0[0] for k in range(tiers)),
            dm0=dm0,
        )
        self.plan_switches += 1

        # Searched times: a dropped tier is searched without bound, an added one up to the switch
        switch = (batch.t << getattr(batch, "tier", 0)) & TIME_MASK
        for k in range(TIERS_LIMIT):
            if k >= tiers:
                self.searched[k] = UNBOUNDED
            elif first_plan or k >= old_tiers:
                self.searched[k] = (switch - 1) & TIME_MASK

    def batch_start(self, batch, plan):
        self._plan_switch(batch, plan)
        tier = getattr(batch, "tier", 0)
        self.batch_tier = tier
        self.batch_t = ((batch.t << tier) + (1 << tier) - 1) & TIME_MASK
        self.batch_count = batch.counts[0]
        self.batch_epoch = batch.epoch
        self.n = 0

    def place(self, hit):
        """Time and position of a hit on the common axes."""
        lim = self.limits
        tier = hit.tier
        hit.tau = ((hit.t << tier) + (1 << tier) - 1) & TIME_MASK
        hit.pos = ((lim.dm0[tier] + hit.dm) << tier) - lim.dm0[0]

    def hit(self, hit):
        self.place(hit)
        self.n = min(HIT_COUNT_MAX, self.n + 1)
        lim = self.limits
        if self.storm:
            self.counters.add("CL_STORM_HITS")
            return
        if self.n > lim.storm_hits and self.run >= lim.storm_batches - 1:
            self.counters.add("CL_STORM_HITS")
            self.counters.add("CL_STORMS")
            self.storm = True
            self.quiet = 0
            self.length = 0
            self.storm_t = self.batch_t
            self.storm_count = self.batch_count
            self.storm_epoch = self.batch_epoch
            self.storm_tier = self.batch_tier
            return
        self._cluster(hit)

    def waits_on(self, cluster):
        """Tier whose searched time decides when the cluster fires and closes."""
        lim = self.limits
        tier = cluster.tier
        above = tier + 1
        if above < lim.tiers and cluster.dm_hi + (lim.dmwin << above) >= lim.lowest[above]:
            return above
        return tier

    def _reached(self, time, tier):
        """Time plus the tier's window is not after the tier's searched time."""
        searched = self.searched[tier]
        if searched is UNBOUNDED:
            return True
        return notafter((time + (self.limits.w << tier)) & TIME_MASK, searched)

    def batch_end(self, batch, plan):
        """Returns the records that leave the release queue."""
        self._plan_switch(batch, plan)
        lim = self.limits
        tier = getattr(batch, "tier", 0)
        self.searched[tier] = (((batch.t + 4) << tier) - 1) & TIME_MASK

        # Fire
        for cluster in self._by_age():
            if not cluster.fired and self._reached(cluster.first, self.waits_on(cluster)):
                self._fire(cluster)

        # Close
        closing = []
        for cluster in self._by_age():
            if self._reached(cluster.last, self.waits_on(cluster)):
                closing.append((cluster, False))
            elif ((cluster.last - cluster.first) & TIME_MASK) + 1 >= lim.span_max:
                closing.append((cluster, True))
        for cluster, truncated in closing:
            self._close(cluster, truncated)

        # Storm update
        stormy = self.n > lim.storm_hits
        if self.storm:
            self.length = min(SIZE_MAX, self.length + 1)
            self.quiet = 0 if stormy else self.quiet + 1
            if self.quiet >= lim.storm_batches:
                self.storm = False
                self.run = 0
                self._push(
                    Record(
                        count=self.storm_count,
                        dm=0,
                        width=0,
                        snr=0,
                        size=self.length,
                        dm_lo=0,
                        dm_hi=0,
                        storm=True,
                        epoch=self.storm_epoch,
                        t=self.storm_t,
                        tier=self.storm_tier,
                    )
                )
        else:
            self.run = min(RUN_MAX, self.run + 1) if stormy else 0

        # Release
        horizon = None
        for k in range(lim.tiers):
            if self.searched[k] is not UNBOUNDED:
                searched = (self.searched[k] + 1) & TIME_MASK
                horizon = searched if horizon is None else earlier(horizon, searched)
        for cluster in self.clusters:
            horizon = earlier(horizon, cluster.first)
        if self.storm:
            horizon = earlier(horizon, self.storm_t)
        out = []
        while self.queue:
            head = min(self.queue, key=lambda r: self._key(r, horizon))
            if not before(head.t, horizon):
                break
            self.queue.remove(head)
            out.append(head)
        return out

    # TABLE
    def _by_age(self):
        return sorted(self.clusters, key=lambda c: c.age)

    def _key(self, record, horizon):
        return (rel(record.t, horizon), record.pos, record.tier, int(record.storm))

    def _friends(self, hit):
        lim = self.limits
        w = lim.w << hit.tier
        dmwin = lim.dmwin << hit.tier
        out = []
        for cluster in self._by_age():
            if not notafter((cluster.first - w) & TIME_MASK, hit.tau):
                continue
            if not notafter(hit.tau, (cluster.last + w) & TIME_MASK):
                continue
            if hit.pos + dmwin < cluster.dm_lo or hit.pos > cluster.dm_hi + dmwin:
                continue
            out.append(cluster)
        return out

    def _cluster(self, hit):
        friends = self._friends(hit)
        if not friends:
            if len(self.clusters) >= CLUS_ENTRIES:
                victim = min(self.clusters, key=lambda c: (rel(c.first, self.batch_t), c.age))
                self._close(victim, True)
            self.clusters.append(
                Cluster(
                    age=self.serial,
                    first=hit.tau,
                    last=hit.tau,
                    dm_lo=hit.pos,
                    dm_hi=hit.pos,
                    size=1,
                    best=hit,
                    tier=hit.tier,
                )
            )
            self.serial += 1
            self.counters.add("CL_CLUSTERS")
            return

        fired = [c for c in friends if c.fired]
        if fired:
            target = fired[0]
            merge = [target] + [c for c in friends if not c.fired]
        else:
            merge = friends
        into = min(merge, key=lambda c: c.age)
        for other in merge:
            if other is into:
                continue
            into.first = earlier(into.first, other.first)
            into.last = other.last if before(into.last, other.last) else into.last
            into.dm_lo = min(into.dm_lo, other.dm_lo)
            into.dm_hi = max(into.dm_hi, other.dm_hi)
            into.size = min(SIZE_MAX, into.size + other.size)
            if better(other.best, into.best):
                into.best = other.best
            into.fired = into.fired or other.fired
            into.fire = into.fire or other.fire
            into.tier = max(into.tier, other.tier)
            self.clusters.remove(other)
        into.first = earlier(into.first, hit.tau)
        into.last = hit.tau if before(into.last, hit.tau) else into.last
        into.dm_lo = min(into.dm_lo, hit.pos)
        into.dm_hi = max(into.dm_hi, hit.pos)
        into.size = min(SIZE_MAX, into.size + 1)
        into.tier = max(into.tier, hit.tier)
        if better(hit, into.best):
            into.best = hit

    def _fire(self, cluster):
        cluster.fired = True
        self.counters.add("CL_TRIGGERS")
        cluster.fire = Fire(batch_t=self.batch_t, first=cluster.first, tier=self.waits_on(cluster))
        self.fires.append(cluster.fire)

    def _close(self, cluster, truncated):
        if not cluster.fired:
            self._fire(cluster)
        if truncated:
            self.counters.add("CL_TRUNCATED")
        self.clusters.remove(cluster)
        best = cluster.best
        self._push(
            Record(
                count=best.count,
                dm=best.dm,
                width=best.width,
                snr=best.snr,
                size=cluster.size,
                dm_lo=cluster.dm_lo,
                dm_hi=cluster.dm_hi,
                truncated=truncated,
                fill=bool(best.fill),
                epoch=best.epoch,
                t=best.tau,
                tier=best.tier,
                pos=best.pos,
                fire=cluster.fire,
            )
        )

    def _push(self, record):
        record.beam = self.beam
        if len(self.queue) >= RELEASE_ENTRIES:
            self.counters.add("CL_QUEUE_DROP")
            self.overflow = True
            return
        self.queue.append(record)

    overflow = False
