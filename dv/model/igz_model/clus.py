from dataclasses import dataclass

from .params import CLUS_ENTRIES, RELEASE_ENTRIES

TIME_MASK = (1 << 32) - 1
SIZE_MAX = 0xFFFF
HIT_COUNT_MAX = 65536
RUN_MAX = 255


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

    def beats(self):
        beat0 = (self.count & ((1 << 48) - 1)) | (self.dm & 0x3FF) << 48 | (self.width & 7) << 58
        beat0 |= (self.beam & 3) << 61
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
            | (self.dm_lo & 0x3FF) << 40
            | (self.dm_hi & 0x3FF) << 50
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


@dataclass
class Fire:
    batch_t: int  # batch whose event made it fire
    first: int  # first time of the cluster when it fired


def better(a, b):
    """Member a is better than member b."""
    if a.snr != b.snr:
        return a.snr > b.snr
    if a.t != b.t:
        return before(a.t, b.t)
    return a.dm < b.dm


@dataclass
class Limits:
    w: int = 0
    dmwin: int = 0
    span_max: int = 0
    storm_hits: int = 0
    storm_batches: int = 0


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
        self.fires = []  # Fire of every firing, in order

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
        self.epoch = batch.epoch
        self.limits = Limits(
            w=plan.clus_w,
            dmwin=plan.clus_dmwin,
            span_max=plan.span_max,
            storm_hits=plan.storm_hits,
            storm_batches=plan.storm_batches,
        )
        self.plan_switches += 1

    def batch_start(self, batch, plan):
        self._plan_switch(batch, plan)
        self.batch_t = batch.t
        self.batch_count = batch.counts[0]
        self.batch_epoch = batch.epoch
        self.n = 0

    def hit(self, hit):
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
            return
        self._cluster(hit)

    def batch_end(self, batch, plan):
        """Returns the records that leave the release queue."""
        self._plan_switch(batch, plan)
        lim = self.limits
        end = (self.batch_t + 3) & TIME_MASK

        # Fire
        for cluster in self._by_age():
            if not cluster.fired and notafter((cluster.first + lim.w) & TIME_MASK, end):
                self._fire(cluster)

        # Close
        closing = []
        for cluster in self._by_age():
            if notafter((cluster.last + lim.w) & TIME_MASK, end):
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
                    )
                )
        else:
            self.run = min(RUN_MAX, self.run + 1) if stormy else 0

        # Release
        horizon = (self.batch_t + 4) & TIME_MASK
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
        return (rel(record.t, horizon), record.dm, int(record.storm))

    def _friends(self, hit):
        lim = self.limits
        out = []
        for cluster in self._by_age():
            if not notafter((cluster.first - lim.w) & TIME_MASK, hit.t):
                continue
            if not notafter(hit.t, (cluster.last + lim.w) & TIME_MASK):
                continue
            if hit.dm + lim.dmwin < cluster.dm_lo or hit.dm > cluster.dm_hi + lim.dmwin:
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
                    first=hit.t,
                    last=hit.t,
                    dm_lo=hit.dm,
                    dm_hi=hit.dm,
                    size=1,
                    best=hit,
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
            self.clusters.remove(other)
        into.first = earlier(into.first, hit.t)
        into.last = hit.t if before(into.last, hit.t) else into.last
        into.dm_lo = min(into.dm_lo, hit.dm)
        into.dm_hi = max(into.dm_hi, hit.dm)
        into.size = min(SIZE_MAX, into.size + 1)
        if better(hit, into.best):
            into.best = hit

    def _fire(self, cluster):
        cluster.fired = True
        self.counters.add("CL_TRIGGERS")
        self.fires.append(Fire(batch_t=self.batch_t, first=cluster.first))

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
                t=best.t,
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
