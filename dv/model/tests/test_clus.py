from dataclasses import dataclass

from igz_model import params as P
from igz_model.clus import Clusterer
from igz_model.detect import Hit


@dataclass
class Batch:
    t: int
    counts: list
    epoch: int = 1


@dataclass
class Limits:
    clus_w: int = 4
    clus_dmwin: int = 2
    span_max: int = 256
    storm_hits: int = 64
    storm_batches: int = 4


def hit(t, dm, snr, width=0):
    return Hit(t=t, count=1000 + t, dm=dm, width=width, snr=snr, fill=False, epoch=1)


class Harness:
    def __init__(self, **limits):
        self.counters = P.Counters()
        self.clus = Clusterer(self.counters)
        self.plan = Limits(**limits)
        self.records = []

    def batch(self, t, hits=()):
        batch = Batch(t, [1000 + t + k for k in range(4)])
        self.clus.batch_start(batch, self.plan)
        for item in hits:
            self.clus.hit(item)
        released = self.clus.batch_end(batch, self.plan)
        self.records.extend(released)
        return released


def test_friends_join_and_record_fields():
    h = Harness()
    h.batch(0)
    h.batch(4, [hit(5, 10, 2000), hit(6, 11, 2500), hit(6, 13, 1000)])
    assert h.counters["CL_CLUSTERS"] == 1
    assert h.counters["CL_TRIGGERS"] == 0
    # first 5 + W and last 6 + W are both searched by the end of batch 8
    h.batch(8)
    assert h.counters["CL_TRIGGERS"] == 1
    assert len(h.records) == 1
    record = h.records[0]
    assert (record.dm, record.snr, record.size, record.dm_lo, record.dm_hi) == (11, 2500, 3, 10, 13)
    assert record.count == 1006 and not record.truncated


def test_unrelated_hits_fill_the_table():
    h = Harness(clus_dmwin=0)
    hits = [hit(20 + (k % 4), 4 * k, 3000 + k) for k in range(17)]
    h.batch(20, hits)
    assert h.counters["CL_CLUSTERS"] == 17
    assert h.counters["CL_TRUNCATED"] == 1
    assert h.counters["CL_TRIGGERS"] >= 1
    # The oldest cluster with the earliest first time closed early
    h.batch(24)
    h.batch(28)
    truncated = [r for r in h.records if r.truncated]
    assert len(truncated) == 1 and truncated[0].dm == 0
    times = [r.t for r in h.records]
    assert times == sorted(times)


def test_fired_clusters_never_merge():
    h = Harness(clus_w=4, clus_dmwin=5)
    h.batch(0, [hit(3, 10, 2000), hit(3, 20, 2000)])
    h.batch(4, [hit(6, 10, 2000), hit(6, 20, 2000)])
    assert h.counters["CL_TRIGGERS"] == 2  # both fired, both still open
    assert len(h.clus.clusters) == 2
    # A friend of both joins the older one only
    h.batch(8, [hit(8, 15, 100)])
    # The younger cluster closed untouched at the end of the batch, the older one grew
    assert len(h.clus.clusters) == 1
    assert (h.clus.clusters[0].size, h.clus.clusters[0].dm_hi) == (3, 15)
    h.batch(12)
    h.batch(16)
    assert [(r.dm_lo, r.dm_hi, r.size) for r in h.records] == [(10, 15, 3), (20, 20, 2)]
    assert h.counters["CL_TRIGGERS"] == 2


def test_unfired_merge_into_fired_fires_once():
    h = Harness(clus_w=4, clus_dmwin=2)
    h.batch(0, [hit(1, 10, 2000)])
    h.batch(4, [hit(5, 10, 2000), hit(6, 14, 2000)])
    assert h.counters["CL_TRIGGERS"] == 1  # the first cluster only
    h.batch(8, [hit(8, 12, 500)])  # friend of both: one cluster
    assert len(h.clus.clusters) == 1
    assert h.clus.clusters[0].fired
    for t in (12, 16, 20):
        h.batch(t)
    assert h.counters["CL_TRIGGERS"] == 1
    assert h.counters["CL_CLUSTERS"] == 2
    assert len(h.records) == 1 and h.records[0].size == 4


def test_release_in_time_order_ties_to_lower_dm():
    h = Harness(clus_w=1, clus_dmwin=0)
    h.batch(0, [hit(2, 30, 900), hit(2, 5, 900), hit(1, 40, 900)])
    h.batch(4)
    h.batch(8)
    assert [(r.t, r.dm) for r in h.records] == [(1, 40), (2, 5), (2, 30)]


def test_best_member_ties_go_to_earlier_time():
    h = Harness()
    h.batch(0, [hit(3, 10, 1000), hit(2, 11, 1000)])
    h.batch(4)
    h.batch(8)
    h.batch(12)
    assert h.records[0].t == 2 and h.records[0].dm == 11


def test_span_max_truncates():
    h = Harness(clus_w=4, span_max=8)
    for t in range(0, 24, 4):
        h.batch(t, [hit(t + 1, 10, 1000), hit(t + 3, 10, 1000)])
    assert h.counters["CL_TRUNCATED"] >= 1


def test_storm_starts_after_lead_in_and_reports():
    h = Harness(storm_hits=3, storm_batches=2, clus_dmwin=0)

    def busy(t):
        return [hit(t + (k % 4), k, 2000) for k in range(6)]

    h.batch(0, busy(0))  # one stormy batch, all six clustered
    assert not h.clus.storm
    assert h.counters["CL_CLUSTERS"] == 6
    h.batch(4, busy(4))  # second stormy batch: its fourth hit starts the storm
    assert h.clus.storm
    assert h.counters["CL_STORMS"] == 1
    assert h.counters["CL_STORM_HITS"] == 3
    assert h.counters["CL_CLUSTERS"] == 6  # three hits joined earlier clusters or opened none
    h.batch(8)
    h.batch(12)  # two quiet batches end it
    assert not h.clus.storm
    for t in range(16, 60, 4):
        h.batch(t)
    storms = [r for r in h.records if r.storm]
    assert len(storms) == 1
    assert storms[0].count == 1004 and storms[0].size == 3
    times = [r.t for r in h.records]
    assert times == sorted(times)
    assert h.counters["CL_TRIGGERS"] == h.counters["CL_CLUSTERS"]


def test_queue_drop_sets_overflow():
    h = Harness(clus_w=4, clus_dmwin=0)
    # One cluster at DM 60 stays open and holds the horizon while others close
    for t in range(0, 80, 4):
        short = [hit(t + 1, (t // 2) % 50, 900), hit(t + 1, (t // 2 + 1) % 50, 900)]
        h.batch(t, [hit(t, 60, 900)] + short)
    assert h.records == []
    assert len(h.clus.queue) == 16
    assert h.counters["CL_QUEUE_DROP"] > 0
    assert h.clus.overflow
