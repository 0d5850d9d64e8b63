import ipaddress
import struct
from dataclasses import dataclass, field

import numpy as np

from .frontend import Spectrum, StreamFrontEnd
from .params import COUNT_MASK, GAP_FILL_LIMIT

# FRAME LAYOUT
ETHERTYPE_IPV4 = 0x0800
IP_VERSION_IHL = 0x45
IP_PROTO_UDP = 17
IP_FLAG_MF = 0x2000
IP_OFFSET_MASK = 0x1FFF
PAYLOAD_MAGIC = 0x49475A50
PAYLOAD_VERSION = 1
HEADER_BYTES = 58  # up to the first channel power
FRAME_MIN = 58
FRAME_MAX = 1518
BEAT_BYTES = 8

# REORDER WINDOW
SLOTS = 16
WINDOW = 8
LATE_SPAN = 8

# A valid packet whose last beat comes up to this many cycles after a fill's
# deadline is handled before the fill
FILL_WAIT = 2
LATE_REACH_MAX = 8191  # R and M saturate

# Cycles from the one in which a write of FE_PERIOD takes effect to the first
# interval of the period alone that uses it, and to the start of the interval
# made when the write turns the hold timeout on. Intervals of period and
# timeout start at arrivals, which the cases keep far from any write.
PACKET_PERIOD_DELAY = 3
PACKET_SWITCH_ON_DELAY = 6


def ip_value(address):
    return int(ipaddress.IPv4Address(address)) if isinstance(address, str) else int(address)


def ip_text(address):
    return str(ipaddress.IPv4Address(ip_value(address)))


@dataclass
class Link:
    """Addresses of the frames of a case."""

    dst_ip: int = 0x0A000002
    dst_port: int = 5000
    src_ip: int = 0x0A000001
    src_port: int = 4000
    dst_mac: str = "02:49:47:5a:00:01"
    src_mac: str = "02:49:47:5a:00:02"

    @classmethod
    def from_case(cls, fe):
        link = cls()
        if "dst_ip" in fe:
            link.dst_ip = ip_value(fe["dst_ip"])
        if "dst_port" in fe:
            link.dst_port = int(fe["dst_port"])
        return link


# FRAME BUILDING
def payload_bytes(powers, seq, nchan, impair):
    header = struct.pack(
        ">IBBHQ",
        impair.get("magic", PAYLOAD_MAGIC),
        impair.get("version", PAYLOAD_VERSION),
        impair.get("beam", 0) & 0xFF,
        impair.get("nchan", nchan),
        (impair.get("seq_high", 0) & 0xFFFF) << 48 | (seq & COUNT_MASK),
    )
    return header + np.asarray(powers, dtype=np.uint8).tobytes()


def build_frame(powers, seq, nchan, link, impair=None):
    """Bytes and MAC error flag of one frame carrying a spectrum."""
    # Imported here so that the stream variant runs without scapy
    from scapy.layers.inet import IP, UDP, IPOption_EOL, IPOption_NOP
    from scapy.layers.l2 import Ether
    from scapy.packet import Raw

    impair = impair or {}
    payload = payload_bytes(powers, seq, nchan, impair)

    # Headers with the faults asked for
    ip_fields = {
        "src": ip_text(impair.get("src_ip", link.src_ip)),
        "dst": ip_text(impair.get("dst_ip", link.dst_ip)),
        "tos": impair.get("tos", 0),
        "id": impair.get("ident", seq & 0xFFFF),
        "ttl": impair.get("ttl", 64),
        "flags": (2 if impair.get("df") else 0) | (1 if impair.get("mf") else 0),
        "frag": impair.get("frag_offset", 0),
    }
    for key, name in (("ip_version", "version"), ("proto", "proto")):
        if key in impair:
            ip_fields[name] = impair[key]
    if impair.get("ip_options"):
        words = impair["ip_options"]
        ip_fields["options"] = [IPOption_NOP()] * (4 * words - 1) + [IPOption_EOL()]
    if "ip_len_delta" in impair:
        ip_fields["len"] = 20 + 4 * impair.get("ip_options", 0) + 8 + len(payload) + impair["ip_len_delta"]
    udp_fields = {"sport": impair.get("src_port", link.src_port), "dport": impair.get("dst_port", link.dst_port)}
    if "udp_len_delta" in impair:
        udp_fields["len"] = 8 + len(payload) + impair["udp_len_delta"]
    if "udp_csum" in impair:
        udp_fields["chksum"] = impair["udp_csum"]

    ether = Ether(dst=link.dst_mac, src=link.src_mac, type=impair.get("ethertype", ETHERTYPE_IPV4))
    frame = ether / IP(**ip_fields) / UDP(**udp_fields) / Raw(payload)
    if impair.get("bad_csum"):
        correct = IP(bytes(frame[IP])).chksum  # IP parsed alone, as the EtherType may be another
        ip_fields["chksum"] = correct ^ 0x0100
        frame = ether / IP(**ip_fields) / UDP(**udp_fields) / Raw(payload)
    data = bytes(frame)

    # Length faults and trailing bytes
    if "cut" in impair:
        data = data[: len(data) - impair["cut"]]
    if "runt" in impair:
        data = data[: impair["runt"]]
    if "pad" in impair:
        data = data + bytes((17 * k + 5) & 0xFF for k in range(impair["pad"]))
    if "length" in impair:
        extra = impair["length"] - len(data)
        data = data[: impair["length"]] if extra < 0 else data + bytes(extra)
    return data, int(bool(impair.get("mac_err")))


def frame_beats(data, tuser, idle_first, beat_idle, rng, noise=False, null_last=False):
    """Beats (idle, tlast, tuser, tkeep, tdata) of one frame.

    Bytes past the end of the frame on the last beat are random, and with
    noise set so are tkeep and tuser of the other beats, which the input
    ignores. With null_last the frame ends in an extra beat with no tkeep
    bit set, so its length becomes eight bytes for every beat before it.
    """
    nbeats = max(1, -(-len(data) // BEAT_BYTES))
    out = []
    for index in range(nbeats):
        chunk = data[BEAT_BYTES * index : BEAT_BYTES * (index + 1)]
        last = index == nbeats - 1
        fill = bytes(int(value) for value in rng.integers(0, 256, BEAT_BYTES - len(chunk)))
        word = int.from_bytes(chunk + fill, "little")
        if last:
            keep = (1 << len(chunk)) - 1
            user = tuser
        elif noise:
            keep = int(rng.integers(0, 256))
            user = int(rng.integers(0, 2))
        else:
            keep = 0xFF
            user = 0
        if index == 0:
            idle = idle_first
        else:
            idle = int(rng.integers(0, beat_idle + 1)) if beat_idle else 0
        out.append((idle, int(last), user, keep, word))
    if null_last:
        idle, _, _, _, word = out[-1]
        out[-1] = (idle, 0, 0, 0xFF, word)
        out.append((0, 1, tuser, 0, int(rng.integers(0, 1 << 63))))
    return out


# FRAME INPUT
@dataclass
class InputFrame:
    """One tlast-terminated frame as it arrived."""

    ordinal: int
    data: bytes
    tuser: int
    start: int  # cycle of the first beat
    end: int  # cycle of the tlast beat
    claim: int  # cycle in which the payload header is complete


def split_frames(beats):
    """Group frame beats into frames with cycle times, from cycle 0 for an idle of 0."""
    frames = []
    cycle = -1
    group = []
    for idle, tlast, tuser, tkeep, tdata in beats:
        cycle += 1 + idle
        group.append((cycle, tdata))
        if tlast:
            used = bin(tkeep & 0xFF).count("1")
            data = b"".join(word.to_bytes(BEAT_BYTES, "little") for _, word in group[:-1])
            data += group[-1][1].to_bytes(BEAT_BYTES, "little")[:used]
            claim_beat = min(len(group) - 1, (HEADER_BYTES - 1) // BEAT_BYTES)
            frames.append(
                InputFrame(
                    ordinal=len(frames),
                    data=data,
                    tuser=tuser & 1,
                    start=group[0][0],
                    end=cycle,
                    claim=group[claim_beat][0],
                )
            )
            group = []
    return frames


def ones_complement_sum(data):
    total = 0
    for index in range(0, len(data), 2):
        total += data[index] << 8 | data[index + 1]
        total = (total & 0xFFFF) + (total >> 16)
    return total


def check_frame(frame, nchan, cfg):
    """First drop cause of a frame, or None with the sequence number and powers."""
    data = frame.data
    size = len(data)

    def word(offset):
        return data[offset] << 8 | data[offset + 1]

    if frame.tuser:
        return "PKT_MAC_ERR", None, None
    if size < FRAME_MIN or size > FRAME_MAX:
        return "PKT_LENGTH", None, None
    if word(12) != ETHERTYPE_IPV4:
        return "PKT_ETHERTYPE", None, None
    if data[14] != IP_VERSION_IHL:
        return "PKT_IP_HDR", None, None
    if word(20) & (IP_FLAG_MF | IP_OFFSET_MASK):
        return "PKT_FRAGMENT", None, None
    if ones_complement_sum(data[14:34]) != 0xFFFF:
        return "PKT_IP_CSUM", None, None
    if data[23] != IP_PROTO_UDP:
        return "PKT_PROTO", None, None
    if int.from_bytes(data[30:34], "big") != cfg.dst_ip or word(36) != cfg.dst_port:
        return "PKT_DST", None, None
    total = word(16)
    if total != 44 + nchan or word(38) != 24 + nchan or size < 14 + total:
        return "PKT_LENGTH", None, None
    if (
        int.from_bytes(data[42:46], "big") != PAYLOAD_MAGIC
        or data[46] != PAYLOAD_VERSION
        or word(48) != nchan
    ):
        return "PKT_PAYLOAD", None, None
    seq = int.from_bytes(data[50:58], "big") & COUNT_MASK
    powers = np.frombuffer(data[HEADER_BYTES : HEADER_BYTES + nchan], dtype=np.uint8).copy()
    return None, seq, powers


# REORDER WINDOW
@dataclass
class Held:
    powers: np.ndarray
    source: int


@dataclass
class SlotUse:
    """Slot occupancy, with every spectrum taking the search its average share of a sweep.

    The search is taken to buffer nothing, which overstates the slots in use
    whenever the input runs ahead of the sweeps.
    """

    nchan: int
    output_free: int = 0  # cycle from which the output is idle
    releases: list = field(default_factory=list)  # end of read-out of sent payloads
    peak: int = 0

    def sent(self, cycle, data, service):
        start = max(cycle + 1, self.output_free)
        self.output_free = start + service
        if data:
            self.releases.append(self.output_free)

    def in_use(self, cycle, held):
        self.releases = [end for end in self.releases if end > cycle]
        return held + len(self.releases)


class PacketFrontEnd(StreamFrontEnd):
    """Frame checks, reorder window and hold timeout of the packet input.

    Slot use is only estimated (see SlotUse), so a predicted PKT_FULL is an
    estimate too. Cases that must not reach it keep the peak well below 16.
    """

    def __init__(self, nchan, fe_cfg, counters, slot_limit=SLOTS):
        super().__init__(nchan, fe_cfg, counters)
        self.held = {}
        self.now = 0
        self.run_overdue = False  # E overdue since the run started
        self.owed = 0  # periods after self.deadline before the deadline of E
        self.slots = SlotUse(nchan)
        self.slot_limit = slot_limit
        self.full_counters = ("PKT_FULL",)  # and the beam's FE_SLOT_DROP at four beams
        self.service_share = 1  # beams that share the search
        self.search = None
        self.arrivals = []  # end of each valid frame, with the deadline pending before and after it
        self.deadlines = []  # cycles of the deadlines reached, fill made or not
        self.cluster_decisions = []  # deadlines at which only an unfired cluster allows a fill
        self.restart_reach = 0  # M, the filled numbers just below E not yet restarted

    def _service(self):
        """Cycles the search needs per spectrum: one per channel, or its share of a sweep."""
        search = self.search
        if search is None:
            return self.nchan
        plan = search.norm.plan or search.norm.pending
        if plan is None:
            return self.nchan
        return max(self.nchan, -(-self.service_share * search.sweep_cycles // (4 * plan.decim)))

    # FRAMES
    def receive(self, item, search=None):
        """Fills due up to the frame's last beat, then the frame.

        The caller makes the fills due more than FILL_WAIT cycles before it.
        """
        self.search = search
        self.counters.add("PKT_FRAMES")
        cause, seq, powers = check_frame(item, self.nchan, self.cfg)
        if cause is not None:
            self.counters.add(cause)
            out = self.fills_before(item.end, search)
            self.now = max(self.now, item.end)
            return out
        return self.receive_payload(item, seq, powers, search)

    def receive_payload(self, item, seq, powers, search=None):
        """The window's rules for a payload that passed the frame checks.

        A fill due in the last FILL_WAIT cycles or in the frame's own cycle
        waits for the payload. It is not made if the payload moves E or
        restarts its interval, and is made in the cycle after the frame
        otherwise.
        """
        self.search = search
        t = item.end
        out = self.fills_before(t - FILL_WAIT, search)
        self.now = max(self.now, t)
        before = self.next_deadline()
        state = (self.expected, self.deadline, self.owed)
        out += self._sequence(item, seq, powers)
        waiting = before is not None and before <= t
        if waiting and (self.expected, self.deadline, self.owed) == state:
            self._start(t + 1, 0, 0)
        self.arrivals.append((t, (before, self.next_deadline())))
        return out

    def fills_before(self, limit, search=None):
        """Make every fill whose deadline comes before cycle limit."""
        out = []
        while self.next_deadline() is not None and self.next_deadline() < limit:
            out += self.watchdog_fill(search) or []
        return out

    def _slot_free(self, item):
        in_use = self.slots.in_use(item.claim, len(self.held))
        self.slots.peak = max(self.slots.peak, in_use + 1)
        if in_use < self.slot_limit:
            return True
        for name in self.full_counters:
            self.counters.add(name)
        return False

    def _sequence(self, item, seq, powers):
        t = item.end
        if self.expected is None:
            if not self._slot_free(item):
                return []
            self.expected = seq
            self.held[seq] = Held(powers, item.ordinal)
            out = self._drain(t)
            self._start(t, self.cfg.period + self.cfg.timeout, 0)
            return out

        ahead = (seq - self.expected) & COUNT_MASK
        behind = (self.expected - seq) & COUNT_MASK
        gap_max = min(GAP_FILL_LIMIT, self.cfg.gap_fill_max)
        # The late span reaches back over every timeout fill since the last
        # data sent (R). A late packet restarts the last interval of E once
        # per filled number above the last restart (M), in ascending order,
        # and never while a cluster waits to fire.
        late = 1 <= behind <= max(LATE_SPAN, min(self.watchdog_fills, LATE_REACH_MAX))
        if late or seq in self.held:
            self._clear_run()
            self.counters.add("FE_LATE")
            if late and behind <= self.restart_reach and self._in_last_interval(t):
                waits = self._cluster_waits(t)
                self._decided(t, not waits, self._deadline(), t + self.cfg.period + self.cfg.timeout)
                if not waits:
                    self._start(t, self.cfg.period + self.cfg.timeout, 0)
                    self.restart_reach = behind - 1
            return []
        if ahead <= WINDOW - 1 + gap_max:
            if not self._slot_free(item):
                return []
            self._clear_run()
            out = []
            first = (seq - (WINDOW - 1)) & COUNT_MASK
            if ahead >= WINDOW:
                while self.expected != first:
                    out.append(self._send_next(t, "FE_GAP_FILL"))
            self.held[seq] = Held(powers, item.ordinal)
            along = self._drain(t)
            if ahead >= WINDOW:
                self._start(t, self.cfg.period + self.cfg.timeout, 0)
            elif ahead == 0:
                self._start(t, self.cfg.period + self.cfg.timeout, len(along) - 1)
            return out + along
        return self._candidate(item, seq, powers)

    # RESYNCHRONIZATION
    def _overdue(self, cycle):
        if self.cfg.period == 0:
            return True
        return self.run_overdue or self._deadline() < cycle

    def _candidate(self, item, seq, powers):
        if self.run_next is None or seq != self.run_next:
            self.run_next = (seq + 1) & COUNT_MASK
            self.run_len = 0
            self.run_overdue = False
            self.counters.add("FE_STRAY")
            return []

        # A packet that would complete the run but finds no slot leaves the run as it was.
        if self.run_len + 1 >= self.cfg.resync_run and self._overdue(item.end):
            if not self._slot_free(item):
                return []
            return self._resync(item, seq, powers)
        self.run_len += 1
        self.run_next = (seq + 1) & COUNT_MASK
        self.counters.add("FE_STRAY")
        return []

    def _resync(self, item, seq, powers):
        t = item.end
        out = []
        if self.held:
            top = max(self.held, key=lambda number: (number - self.expected) & COUNT_MASK)
            while self.expected != (top + 1) & COUNT_MASK:
                out.append(self._send_next(t, "FE_GAP_FILL"))
        self._clear_run()
        self.counters.add("FE_RESYNC")
        self.expected = seq
        self.held[seq] = Held(powers, item.ordinal)
        out += self._drain(t, resync=True)
        self._start(t, self.cfg.period + self.cfg.timeout, 0)
        return out

    def _clear_run(self):
        super()._clear_run()
        self.run_overdue = False

    # SENDING
    def _send_next(self, cycle, fill_counter=None, resync=False):
        """Send E, as data if held and otherwise as a fill counted in fill_counter.

        Every number sent moves M in the order of sending, whatever the
        decision that sends it. The caller sets the deadline of the new E
        with _start.
        """
        number = self.expected
        self.expected = (number + 1) & COUNT_MASK
        held = self.held.pop(number, None)
        self.slots.sent(cycle, held is not None, self._service())
        if held is None:
            self.counters.add(fill_counter)
            self.restart_reach = min(self.restart_reach + 1, LATE_REACH_MAX)
            return Spectrum(
                count=number,
                powers=np.zeros(self.nchan, dtype=np.uint8),
                fill=True,
                resync=False,
                cycle=cycle,
                source=-1,
                timeout_fill=fill_counter == "FE_TIMEOUT_FILL",
            )
        self.counters.add("FE_SPECTRA")
        self.watchdog_fills = 0
        self.restart_reach = 0
        self.watchdog_stopped = False
        return Spectrum(
            count=number, powers=held.powers, fill=False, resync=resync, cycle=cycle, source=held.source
        )

    def _drain(self, cycle, resync=False):
        out = []
        while self.expected in self.held:
            out.append(self._send_next(cycle, resync=resync and not out))
        return out

    # HOLD TIMEOUT
    # The deadline of E is the end of a chain of intervals: the first starts
    # at the event that moved E, and one more FE_PERIOD follows for each
    # number an arrival or a fill sends along with it. Every interval takes the settings in force
    # when it starts, so a write moves no interval that has started.
    def _start(self, cycle, length, owed):
        self.deadline = cycle + length
        self.owed = owed

    def _deadline(self):
        return self.deadline + self.owed * self.cfg.period

    def _in_last_interval(self, cycle):
        """The interval running in cycle is the last of the chain to the deadline of E.

        An interval runs from the cycle after its start, and a deadline that
        has passed leaves the last interval running while its fill waits.
        """
        return self.owed == 0 or cycle > self._deadline() - self.cfg.period

    def settle(self, cycle):
        """Fix the intervals that start before a write that takes effect in cycle is seen."""
        while self.owed > 0 and self.deadline < cycle + PACKET_PERIOD_DELAY:
            self.deadline += self.cfg.period
            self.owed -= 1

    def switched_on(self, cycle):
        self._start(cycle + PACKET_SWITCH_ON_DELAY, self.cfg.period + self.cfg.timeout, 0)

    def next_deadline(self):
        if self.cfg.period == 0 or self.expected is None or self.watchdog_stopped:
            return None
        return self._deadline()

    def watchdog_fill(self, search):
        """Fill E at its deadline and send what it frees, or stop at the fill limit."""
        self.search = search
        cycle = self._deadline()
        if cycle < self.now:
            raise RuntimeError(f"hold-timeout deadline {cycle} passed unseen before cycle {self.now}")
        self.deadlines.append(cycle)
        if self.run_next is not None:
            self.run_overdue = True
        plan = search.active_plan() if search is not None else None
        if plan is not None and self.watchdog_fills >= max(self.cfg.gap_fill_max, plan.decim * (plan.clus_w + 8)):
            self.cluster_decisions.append(cycle)
        if not self._may_fill(search):
            self.watchdog_stopped = True
            return None
        self.now = cycle
        self.watchdog_fills += 1
        out = [self._send_next(cycle, "FE_TIMEOUT_FILL")]
        along = self._drain(cycle)
        self._start(cycle, self.cfg.period, len(along))
        return out + along


# CASE FRAMES
FAULT_KEYS = {
    "null_last",
    "mac_err",
    "ethertype",
    "ip_version",
    "ip_options",
    "df",
    "mf",
    "frag_offset",
    "bad_csum",
    "proto",
    "dst_ip",
    "dst_port",
    "ip_len_delta",
    "udp_len_delta",
    "cut",
    "runt",
    "pad",
    "length",
    "magic",
    "version",
    "nchan",
    "beam",
    "seq_high",
    "tos",
    "ident",
    "ttl",
    "src_ip",
    "src_port",
    "udp_csum",
    "noise",
}
INJECT_GAP = 40  # idle cycles ahead of an injected or repeated frame


def fault_of(item, skip):
    fault = {key: value for key, value in item.items() if key not in skip}
    unknown = set(fault) - FAULT_KEYS
    if unknown:
        raise ValueError(f"unknown frame fault {sorted(unknown)}")
    return fault


def insert_frames(builder):
    """Attach the case's frame faults to the schedule and add its injected frames.

    An injected frame follows the first send of slot "after" and carries that
    slot's powers with the number "seq_offset" above the slot's own (the next
    expected number by default), so it would take that number if it passed.
    """
    packet = builder.case.get("packet", {})
    builder.link = Link.from_case(builder.case.get("fe", {}))
    faults = {item["at"]: fault_of(item, {"at"}) for item in packet.get("faults", [])}
    inject = {}
    for item in packet.get("inject", []):
        inject.setdefault(item["after"], []).append(item)

    sched = builder.schedule
    rows = list(sched.rows)
    columns = {"counts": [], "rows": [], "beats": [], "starts": [], "positions": [], "faults": [], "gaps": []}

    def add(count, row, start, position, fault, gap):
        columns["counts"].append(count)
        columns["rows"].append(row)
        columns["beats"].append(0)
        columns["starts"].append(start)
        columns["positions"].append(position)
        columns["faults"].append(fault)
        columns["gaps"].append(gap)

    seen = set()
    for index, row in enumerate(rows):
        first = row not in seen
        seen.add(row)
        add(
            sched.counts[index],
            row,
            sched.starts[index],
            sched.positions[index],
            faults.pop(row, {}) if first else {},
            INJECT_GAP,
        )
        if first:
            for item in inject.pop(row, []):
                count = (sched.counts[index] + item.get("seq_offset", 1)) & COUNT_MASK
                fault = fault_of(item, {"after", "seq_offset", "gap"})
                add(count, row, None, sched.positions[index], fault, item.get("gap", INJECT_GAP))
    if faults or inject:
        raise ValueError(f"frame faults on slots never sent: {sorted(set(faults) | set(inject))}")
    for name, values in columns.items():
        setattr(sched, name, values)


def packet_beats(builder):
    """Frame beats of every send, their end cycles and the index of each frame's first beat."""
    sched = builder.schedule
    timing = builder.case.get("timing", {})
    beat_idle = timing.get("beat_idle", 0)
    noise = builder.case.get("packet", {}).get("noise", False)
    beats = []
    ends = []
    firsts = []
    cycle = -1
    for index, (count, row) in enumerate(zip(sched.counts, sched.rows)):
        fault = sched.faults[index]
        data, tuser = build_frame(builder.sky.powers(row), count, builder.nchan, builder.link, fault)
        start = sched.starts[index]
        if start is None:
            start = cycle + 1 + sched.gaps[index]
        start = max(start, cycle + 1)
        frame = frame_beats(
            data, tuser, start - cycle - 1, beat_idle, builder.rng, noise or fault.get("noise"), fault.get("null_last", False)
        )
        firsts.append(len(beats))
        for beat in frame:
            cycle += 1 + beat[0]
        beats.extend(frame)
        ends.append(cycle)
    builder.frame_firsts = firsts
    return beats, ends


def numbering_restarts(counts):
    highest = None
    for count in counts:
        if highest is not None and count + LATE_SPAN < highest:
            return True
        highest = count if highest is None else max(highest, count)
    return False


def split_at_reset(builder):
    """Beats and register accesses that the model runs, from the reset on if the case has one.

    The bench waits the idle count of beat reset_beat, holds reset for
    reset_cycles and offers that beat in the first cycle after reset ends, so
    it is taken one cycle later. Registers set before the reset (addresses and
    front-end settings, no plan) are lost, and the case's accesses are made
    again once the first frame after the reset has been sent.
    """
    builder.reset_beat = None
    builder.ordinal_offset = 0
    reset = builder.case.get("packet", {}).get("reset")
    if reset is None:
        return builder.beats, builder.regops
    byte = reset.get("byte", 0)
    if byte % BEAT_BYTES:
        raise ValueError("a reset falls between beats")
    sched = builder.schedule
    index = sched.rows.index(reset["at"])
    cut = builder.frame_firsts[index] + byte // BEAT_BYTES
    builder.reset_beat = cut
    builder.reset_cycles = reset.get("cycles", 3)
    builder.ordinal_offset = index

    idle, *rest = builder.beats[cut]
    builder.beats[cut] = (reset.get("idle", 0), *rest)
    model_beats = [(1, *rest)] + builder.beats[cut + 1 :]
    builder.ends = [frame.end for frame in split_frames(model_beats)]

    before = [op for op in builder.regops if op.ord < 0 and not is_plan_op(op)]
    after = []
    model_ops = []
    for op in builder.regops:
        moved = type(op)(max(op.ord, index + 1), op.kind, op.addr, op.data, op.mask)
        after.append(moved)
        model_ops.append(type(op)(moved.ord - index, op.kind, op.addr, op.data, op.mask))
    builder.regops = before + after
    return model_beats, model_ops


def is_plan_op(op):
    from . import params as P

    if op.kind != "W":
        return False
    return op.addr in P.PLAN_FIELD_MASK or op.addr >= P.REG_COEF_BASE or op.addr == P.REG_CTRL or (
        P.REG_MASK_BASE <= op.addr < P.REG_MASK_BASE + 32
    )
