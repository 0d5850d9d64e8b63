from dataclasses import dataclass

import numpy as np

from .params import COUNT_MASK, GAP_FILL_LIMIT

# Cycles from the one in which a write of FE_PERIOD that turns the watchdog on
# takes effect to the start of the interval it sets
SWITCH_ON_DELAY = 3


@dataclass
class InputSpectrum:
    """One tlast-terminated group of beats as it arrived."""

    ordinal: int  # position among all groups of the input
    count: int  # tuser of the first beat
    beats: int
    powers: np.ndarray  # uint8 per channel, valid only when beats is exact
    start: int  # cycle of the first beat
    end: int  # cycle of the tlast beat


@dataclass
class Spectrum:
    """A spectrum sent on to normalization."""

    count: int
    powers: np.ndarray
    fill: bool
    resync: bool
    cycle: int  # cycle at which the front end decided it
    source: int  # input ordinal, or -1 for a fill
    timeout_fill: bool = False


def split_beats(beats, nchan):
    """Group (idle, tlast, tuser, tdata) beats into input spectra with cycle times."""
    spectra = []
    cycle = -1
    group = []
    for idle, tlast, tuser, tdata in beats:
        cycle += 1 + idle
        group.append((cycle, tuser, tdata))
        if tlast:
            nbeats = nchan // 8
            powers = np.zeros(nchan, dtype=np.uint8)
            if len(group) == nbeats:
                words = np.array([word for _, _, word in group], dtype=np.uint64)
                powers = words.view(np.uint8).reshape(-1)[:nchan].copy()
            spectra.append(
                InputSpectrum(
                    ordinal=len(spectra),
                    count=group[0][1] & COUNT_MASK,
                    beats=len(group),
                    powers=powers,
                    start=group[0][0],
                    end=group[-1][0],
                )
            )
            group = []
    return spectra


class StreamFrontEnd:
    """Sequence state of the stream input, fed one input spectrum at a time."""

    def __init__(self, nchan, fe_cfg, counters):
        self.nchan = nchan
        self.cfg = fe_cfg
        self.counters = counters
        self.expected = None  # N
        self.run_next = None  # next number of a resynchronization run
        self.run_len = 0
        self.deadline = None  # cycle of the fill for N, set when its interval starts
        self.watchdog_fills = 0  # since the last accepted spectrum
        self.watchdog_stopped = False
        self.search = None
        self.restart_decisions = []  # (cycle, restarted, earlier deadline) of arrivals the clusterer decides
        self.flips = set()  # cycles of those decisions to take the other way, as the DUT might

    # WATCHDOG
    def _may_fill(self, search):
        if self.watchdog_fills < self.cfg.gap_fill_max:
            return True
        plan = search.active_plan() if search is not None else None
        if plan is None:
            return False
        if search.has_unfired_cluster():
            return True
        return self.watchdog_fills < plan.decim * (plan.clus_w + 8)

    def next_deadline(self):
        if self.cfg.period == 0 or self.expected is None or self.watchdog_stopped:
            return None
        return self.deadline

    def settle(self, cycle):
        """Nothing to fix before a write: a deadline of the stream input is whole once set."""

    def switched_on(self, cycle):
        """FE_PERIOD went from zero to nonzero in a write that takes effect in cycle."""
        self.deadline = cycle + SWITCH_ON_DELAY + self.cfg.period + self.cfg.timeout

    def _restart(self, end):
        """A complete spectrum ending in cycle end starts a full interval."""
        self.deadline = end + 1 + self.cfg.period + self.cfg.timeout

    def _cluster_waits(self, cycle):
        waits = self.search is not None and self.search.has_unfired_cluster()
        return waits != (cycle in self.flips)

    def _decided(self, cycle, restarted, kept, restart):
        """Record a restart that the clusterer alone decided, with the earlier of the two deadlines.

        The DUT's clusterer lags the model's, so the case generator checks the
        decision against the cluster's changes.
        """
        if self.cfg.period != 0:
            self.restart_decisions.append((cycle, restarted, min(kept, restart)))

    def watchdog_fill(self, search):
        """Make the fill that falls due at next_deadline(), or stop the watchdog."""
        if not self._may_fill(search):
            self.watchdog_stopped = True
            return None
        deadline = self.deadline
        spectrum = Spectrum(
            count=self.expected,
            powers=np.zeros(self.nchan, dtype=np.uint8),
            fill=True,
            resync=False,
            cycle=deadline,
            source=-1,
            timeout_fill=True,
        )
        self.counters.add("FE_TIMEOUT_FILL")
        self.expected = (self.expected + 1) & COUNT_MASK
        self.deadline = deadline + self.cfg.period
        self.watchdog_fills += 1
        return spectrum

    # SEQUENCE RULES
    def _accept(self, item, resync=False):
        self.expected = (item.count + 1) & COUNT_MASK
        self._restart(item.end)
        self.watchdog_fills = 0
        self.watchdog_stopped = False
        self.counters.add("FE_SPECTRA")
        return Spectrum(
            count=item.count,
            powers=item.powers,
            fill=False,
            resync=resync,
            cycle=item.end,
            source=item.ordinal,
        )

    def receive(self, item, search=None):
        """Apply the rules to one input spectrum; returns the spectra sent on.

        Fills due before item.end must already have been made.
        """
        self.search = search
        deadline = self.next_deadline()
        out = self._classify(item)
        if any(not spectrum.fill for spectrum in out):
            return out

        # A spectrum that is not accepted is classified against N before a
        # fill of the same cycle, and its load of the timer wins over the
        # fill's reload. While a cluster waits to fire it loads nothing, so
        # the fills keep the nominal pace.
        complete = self.expected is not None and item.beats == self.nchan // 8
        waits = complete and self._cluster_waits(item.end)
        fill = self.watchdog_fill(search) if deadline == item.end else None
        if complete and not self.watchdog_stopped:
            self._decided(item.end, not waits, self.deadline, item.end + 1 + self.cfg.period + self.cfg.timeout)
        if complete and not waits:
            self._restart(item.end)
        return out + ([fill] if fill is not None else [])

    def _classify(self, item):
        nbeats = self.nchan // 8
        if item.beats < nbeats:
            self.counters.add("FE_SHORT")
            return []
        if item.beats > nbeats:
            self.counters.add("FE_LONG")
            return []
        if self.expected is None:
            return [self._accept(item)]
        return self._sequence(item)

    def _sequence(self, item):
        ahead = (item.count - self.expected) & COUNT_MASK
        behind = (self.expected - item.count) & COUNT_MASK
        gap_max = min(GAP_FILL_LIMIT, self.cfg.gap_fill_max)
        if ahead == 0:
            self._clear_run()
            return [self._accept(item)]
        if 1 <= behind <= 8:
            self._clear_run()
            self.counters.add("FE_LATE")
            return []
        if 1 <= ahead <= gap_max:
            self._clear_run()
            out = []
            for offset in range(ahead):
                out.append(
                    Spectrum(
                        count=(self.expected + offset) & COUNT_MASK,
                        powers=np.zeros(self.nchan, dtype=np.uint8),
                        fill=True,
                        resync=False,
                        cycle=item.end,
                        source=-1,
                    )
                )
                self.counters.add("FE_GAP_FILL")
            out.append(self._accept(item))
            return out

        # Resynchronization run
        if self.run_next is not None and item.count == self.run_next:
            self.run_len += 1
            if self.run_len >= self.cfg.resync_run:
                self._clear_run()
                self.counters.add("FE_RESYNC")
                return [self._accept(item, resync=True)]
            self.run_next = (item.count + 1) & COUNT_MASK
            self.counters.add("FE_STRAY")
            return []
        self.run_next = (item.count + 1) & COUNT_MASK
        self.run_len = 0
        self.counters.add("FE_STRAY")
        return []

    def _clear_run(self):
        self.run_next = None
        self.run_len = 0
