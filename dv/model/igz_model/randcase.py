import numpy as np

from . import params as P
from .packet import PAYLOAD_MAGIC, Link

NCHAN = P.BUILDS["test"][0]
NBEATS = NCHAN // 8
LEAD_IN = 2000

# Cycles from the last beat of a spectrum until every count it causes has been
# made, sweep excluded: front end, normalization, excision, staging, boxcar,
# S/N, clusterer and the record's entry into the FIFO. Generous on purpose.
SETTLE_MARGIN = 700

# Upper bound of one register access by the bench, before the random wait
ACCESS_CYCLES = 6

# Registers read back under traffic, besides COEF
STABLE_REGS = [
    "ID",
    "BUILD",
    "CTRL",
    "IRQ_ENABLE",
    "PLAN_NDM",
    "PLAN_DM0",
    "PLAN_DECIM",
    "PLAN_NORM",
    "PLAN_DEAD",
    "PLAN_SK",
    "PLAN_SK_BOUNDS",
    "PLAN_RFI",
    "PLAN_SNR",
    "PLAN_SNR_FLOOR",
    "PLAN_CLUS",
    "PLAN_SPAN",
    "PLAN_STORM",
    "MASK_BASE",
    "FE_GAP",
    "FE_PERIOD",
    "FE_TIMEOUT",
    "FE_DST_IP",
    "FE_DST_PORT",
]

STATUS_PLAN_BITS = 0x10F  # BUSY, PENDING, PLAN_ERR, ACTIVE and EPOCH
STATUS_ACTIVE = 1 << 3
STATUS_EPOCH = 1 << 8


class Draw:
    """Plain Python values from one NumPy generator, so the case is JSON as drawn."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    def int(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def real(self, low, high, digits=3):
        return round(float(self.rng.uniform(low, high)), digits)

    def chance(self, probability):
        return bool(self.rng.random() < probability)

    def pick(self, items):
        return items[int(self.rng.integers(0, len(items)))]

    def sample(self, items, count):
        chosen = self.rng.choice(len(items), size=count, replace=False)
        return [items[int(index)] for index in sorted(chosen)]


def random_plan(draw, decim):
    """Legal plan fields, with DECIM given."""
    w = draw.int(1, 16)
    sk_lo = draw.real(0.3, 0.9)
    plan = {
        "ndm": draw.pick([16, 32, 48, 64]),
        "dm0": draw.int(0, 40),
        "decim": decim,
        "norm_shift": draw.int(3, 10),
        "norm_gain": draw.real(1.5, 4.0),
        "dead_floor": draw.int(0, 2),
        "dead_spectra": draw.pick([64, 128, 256]),
        "sk_en": draw.chance(0.5),
        "sk_log2m": draw.int(4, 8),
        "sk_lo": sk_lo,
        "sk_hi": draw.real(max(sk_lo, 1.1), 3.0),
        "zerodm": draw.chance(0.5),
        "impulse": draw.chance(0.5),
        "impulse_thresh": draw.real(1.5, 4.0, 2),
        "snr_thr": draw.real(6.5, 12.0, 2),
        "snr_warm": draw.int(1, 4),
        "snr_floor": draw.int(1, 16),
        "w": w,
        "dmwin": draw.int(1, 16),
        "span_max": draw.int(max(w, 16), 256),
        "storm_hits": draw.int(24, 128),
        "storm_batches": draw.int(1, 8),
    }
    if draw.chance(0.5):
        plan["mask"] = sorted(draw.sample(list(range(NCHAN)), draw.int(1, 4)))
    else:
        plan["mask"] = []
    return plan


def changed_fields(draw, plan):
    """A plan change: a new DECIM half the time, and a random part of the rest."""
    decim = draw.int(1, 8) if draw.chance(0.5) else plan["decim"]
    fresh = random_plan(draw, decim)
    names = [name for name in fresh if name != "decim"]
    keep = draw.sample(names, draw.int(2, 8))
    change = {name: fresh[name] for name in keep}
    change["decim"] = decim
    merged = dict(plan)
    merged.update(change)
    if merged["span_max"] < merged["w"]:
        change["span_max"] = merged["w"]
    if merged["sk_lo"] > merged["sk_hi"]:
        change["sk_hi"] = merged["sk_lo"]
    return change


def settle_reads(ndm):
    """Reads needed to wait out a sweep and the pipeline, at four cycles or more each."""
    return (35 + 16 * ndm + SETTLE_MARGIN + 3) // 4


def second_delay(plan, second, delay):
    """Largest delay of the second plan, from the first one's and the cold-plasma scaling."""
    last = plan["dm0"] + plan["ndm"] - 1
    last_second = second["dm0"] + second["ndm"] - 1
    return -(-delay * plan["decim"] * last_second // (second["decim"] * last))


def blank_slots(plan, delay):
    """Input slots in which a plan, or a resynchronization under it, blanks the search."""
    return (delay + 16 + 4 * plan["snr_warm"] + 12) * plan["decim"]


def draw_pulses(draw, slots, plans, delays, change_at, blanked, clear_of, taken):
    """Three to eight pulses whose sweeps stay clear of the blanked spans, each slot added to taken."""
    pulses = []
    for _ in range(draw.int(3, 8)):
        for _ in range(20):
            slot = draw.int(60, slots - 60)
            index = 0 if slot < change_at else 1
            current, delay = plans[index], delays[index]
            width = draw.pick([1, 1, 2, 2, 3, 4, 5, 6, 8, 10, 12, 16])
            first = slot - (delay + width) * current["decim"]
            last = slot + 8 * current["decim"]
            if clear_of(slot, 12) and all(last < begin or first > end for begin, end in blanked):
                taken.append(slot)
                pulses.append(
                    {
                        "at": slot,
                        "trial": draw.int(current["ndm"] // 3, current["ndm"] - 1),
                        "width": width,
                        "snr": draw.real(12.0, 45.0, 1),
                    }
                )
                break
    return pulses


def draw_sky(draw, slots):
    """CW and impulses, each present in two cases of five, and a dead channel in three of ten."""
    rfi = {}
    if draw.chance(0.4):
        rfi["cw"] = {
            "channels": draw.sample(list(range(NCHAN)), draw.int(1, 6)),
            "amplitude": draw.real(1.0, 4.0, 2),
            "period": draw.int(4, 32),
            "duty": draw.real(0.2, 0.8, 2),
        }
    if draw.chance(0.4):
        rfi["impulses"] = {"every": draw.int(60, 400), "amplitude": draw.real(2.0, 8.0, 2), "offset": draw.int(0, 59)}
    dead = []
    if draw.chance(0.3):
        dead.append({"channel": draw.int(0, NCHAN - 1), "from": draw.int(50, slots - 50)})
    return rfi, dead


def draw_frame(draw):
    """The plan and its change, the case length, the largest delay, the period and the bus delay."""
    decim = draw.pick([1, 1, 1, 2, 2, 3, 4, 5, 6, 8])
    plan = random_plan(draw, decim)
    change = changed_fields(draw, plan)
    second = dict(plan)
    second.update(change)
    decim_most = max(plan["decim"], second["decim"])

    # Delays small enough that the search leaves blanking early at any DECIM
    slots = min(1100, 450 + 80 * decim_most)
    max_delay = draw.int(8, max(12, 96 // decim_most))
    period = draw.int(350, 600)
    axil_delay = draw.int(0, 3)
    return plan, change, second, slots, max_delay, period, axil_delay


def random_case(seed):
    draw = Draw(seed)
    plan, change, second, slots, max_delay, period, axil_delay = draw_frame(draw)
    access = ACCESS_CYCLES + axil_delay

    # Slots reserved for the plan change and the quiet points
    change_at = draw.int(int(0.35 * slots), int(0.5 * slots))
    quiet = [draw.int(100, change_at - 40), draw.int(change_at + 40 + 8 * max(plan["decim"], second["decim"]), slots - 90)]
    reserved = [change_at] + quiet

    settle = [settle_reads(plan["ndm"]), settle_reads(second["ndm"])]
    plan_ops = 2 * NCHAN + 20
    gaps = {change_at: plan_ops * access + 200}
    for where, reads in zip(quiet, settle):
        gaps[where] = (reads + len(P.CNT) + 4) * access + 200

    watchdog = draw.chance(0.75)
    timeout = max(gaps.values()) + period + draw.int(300, 2000) if watchdog else 0
    fe = {
        "gap_fill_max": draw.pick([2, 5, 8, 8]),
        "resync_run": draw.int(1, 3),
        "period": period if watchdog else 0,
        "timeout": timeout,
    }

    def clear_of(slot, distance):
        return all(abs(slot - other) >= distance for other in reserved)

    def free_slot(low, high, distance):
        for _ in range(200):
            slot = draw.int(low, high)
            if clear_of(slot, distance):
                reserved.append(slot)
                return slot
        return None

    # Input errors, each well away from the quiet points and the plan change.
    # Only one counter jump is large enough to resynchronize and blank the search.
    errors = []
    kinds = ["short", "long", "duplicate", "swap", "skip", "stray", "skip"]
    jumped = False
    jump_at = None
    for _ in range(draw.int(2, 7)):
        kind = draw.pick(kinds)
        slot = free_slot(40, slots - 60, 30)
        if slot is None:
            continue
        item = {"at": slot, "kind": kind}
        if kind == "short":
            item["missing"] = draw.int(1, NBEATS - 1)
        elif kind == "long":
            item["extra"] = draw.int(1, 3)
        elif kind == "skip":
            item["count"] = draw.int(1, fe["gap_fill_max"] + (0 if jumped else 4))
            if item["count"] > fe["gap_fill_max"]:
                jumped = True
                jump_at = slot
        elif kind == "stray":
            item["offset"] = draw.pick([-draw.int(9, 100000), draw.int(13, 1 << 40)])
        errors.append(item)

    # Outages shorter than the watchdog's own fill limit, so an unfired
    # cluster never decides whether it stops
    timing = {"outages": [], "gaps": []}
    for _ in range(draw.int(0, 2)):
        slot = free_slot(60, slots - 80, 40)
        if slot is not None:
            limit = min(plan["decim"], second["decim"]) * (min(plan["w"], second["w"]) + 8) - 1
            timing["outages"].append({"at": slot, "length": draw.int(1, max(1, min(limit, 10)))})
    for _ in range(draw.int(0, 4)):
        slot = free_slot(20, slots - 40, 25)
        if slot is not None:
            most = (timeout - period) // 2 if watchdog else 20 * period
            gaps[slot] = draw.int(1, max(1, most))
    timing["gaps"] = [{"at": slot, "idle": idle} for slot, idle in sorted(gaps.items())]
    timing["beat_idle"] = draw.pick([0, 0, 2, 8])
    timing["jitter"] = draw.pick([0, 0, period // 16, period // 8])
    if not watchdog and draw.chance(0.5):
        slot = free_slot(60, slots - 100, 60)
        if slot is not None:
            timing["bursts"] = [{"from": slot, "count": draw.int(4, 24), "period": draw.int(NBEATS + 40, 200)}]

    # Pulses away from the reserved slots, so none is cut by a quiet gap, and
    # outside the blanking that follows reset, the plan change and a jump
    delays = [max_delay, second_delay(plan, second, max_delay)]
    blanked = [(0, blank_slots(plan, delays[0])), (change_at, change_at + blank_slots(second, delays[1]))]
    if jump_at is not None:
        current, delay = (plan, delays[0]) if jump_at < change_at else (second, delays[1])
        blanked.append((jump_at, jump_at + blank_slots(current, delay)))
    pulses = draw_pulses(draw, slots, (plan, second), delays, change_at, blanked, clear_of, reserved)

    rfi, dead = draw_sky(draw, slots)

    # Register traffic: reads of stable registers under traffic, and at each
    # quiet point the counters and STATUS, with a counter clear at one of them
    accesses = []
    for _ in range(draw.int(4, 12)):
        slot = draw.int(0, slots - 1)
        if slot in reserved:
            continue
        for _ in range(draw.int(1, 4)):
            accesses.append(stable_read(draw, slot))
    if draw.chance(0.5):
        accesses.append({"after": draw.int(1, slots - 1), "kind": "W", "reg": "FE_DST_IP", "data": draw.int(0, (1 << 32) - 1)})
    if draw.chance(0.5):
        accesses.append({"after": draw.int(1, slots - 1), "kind": "W", "reg": "IRQ_ENABLE", "data": draw.int(0, 0x7F)})
    clear_at = draw.pick([None, 0, 1])
    for index, (slot, reads) in enumerate(zip(quiet, settle)):
        for _ in range(reads):
            accesses.append(stable_read(draw, slot))
        for name in P.CNT:
            if name not in P.CNT_UNPREDICTED:
                accesses.append({"after": slot, "kind": "R", "reg": P.REG_CNT_BASE + 4 * P.CNT[name], "data": "model"})
        epoch = STATUS_EPOCH if index == 0 else 0
        accesses.append({"after": slot, "kind": "R", "reg": "STATUS", "data": STATUS_ACTIVE | epoch, "mask": STATUS_PLAN_BITS})
        if clear_at == index:
            accesses.append({"after": slot, "kind": "W", "reg": "CTRL", "data": P.CTRL_CNT_CLEAR})

    # Watchdog off once the input has ended. Fills made after the end stop
    # when the clusterer holds no unfired cluster, which the model sees up to
    # a sweep earlier than the RTL, and fill data can open clusters of their
    # own (a dead channel under zero-DM subtraction), so the fill count there
    # is not predicted exactly.
    accesses.append({"after": slots, "kind": "W", "reg": "FE_PERIOD", "data": 0})

    # Bench timing, and a reset somewhere in the first half of the input
    approximate_end = LEAD_IN + slots * period + sum(gaps.values())
    bench = {
        "sink_ready": draw.pick([100, 80, 50, 30]),
        "axil_delay": axil_delay,
        "reset_at": draw.int(LEAD_IN + 20 * period, approximate_end // 2),
        "reset_len": draw.int(1, 20),
    }
    if draw.chance(0.5):
        bench["gap_max"] = draw.int(1, 12)
        bench["gap_pct"] = draw.int(1, 20)

    # Bounds stretched by every hold-up the input has: gaps, outages and fills
    lost = sum(outage["length"] for outage in timing["outages"])
    slack = sum(gaps.values()) + lost * (period + timeout) + 2 * timeout + 16 * timing["jitter"] + 4 * period
    if "bursts" in timing:
        slack += 24 * period

    return {
        "name": f"random_{seed}",
        "description": "Constrained-random plans, input errors, register traffic and a reset",
        "build": "test",
        "seed": seed,
        "slots": slots,
        "period": period,
        "lead_in": LEAD_IN,
        "band": {"f_lo": 1200.0, "f_hi": 1500.0, "max_delay": max_delay},
        "plan": plan,
        "plans": [{"after": change_at, "plan": change}],
        "fe": fe,
        "errors": errors,
        "timing": timing,
        "pulses": pulses,
        "rfi": rfi,
        "dead": dead,
        "accesses": accesses,
        "trigger_slack": slack,
        "bench": bench,
    }


def stable_read(draw, slot):
    if draw.chance(0.2):
        return {"after": slot, "kind": "R", "reg": P.REG_COEF_BASE + 4 * draw.int(0, NCHAN - 1), "data": "model"}
    name = draw.pick(STABLE_REGS)
    return {"after": slot, "kind": "R", "reg": name, "data": "model"}


# PACKET CASES
# A hold-timeout deadline must be this far from the last beat of any valid
# frame, because the DUT decides a frame a fixed few cycles after that beat.
DEADLINE_MARGIN = 100

# Latest phase of an arrival after the slot start: an injected frame follows
# its slot's frame by INJECT_GAP idle cycles, and padding adds a few beats.
ARRIVAL_SPREAD = 90

PACKET_ATTEMPTS = 20
PACKET_STREAM = 0x504B54  # keeps the packet draws apart from the stream ones

DROP_CAUSES = [
    "mac_err",
    "runt",
    "long",
    "ethertype",
    "ip_header",
    "fragment",
    "checksum",
    "protocol",
    "destination",
    "lengths",
    "payload",
]

VALID_VARIATIONS = ["pad", "df", "seq_high", "beam", "tos", "ident", "ttl", "src_ip", "src_port", "udp_csum", "noise"]


def frame_fault(draw, cause):
    """Frame fields that make the frame fail under one drop cause."""
    if cause == "mac_err":
        return {"mac_err": True}
    if cause == "runt":
        return {"runt": draw.int(1, 57)}
    if cause == "long":
        return {"length": draw.int(1519, 1600)}
    if cause == "ethertype":
        return {"ethertype": draw.pick([0x86DD, 0x0806, 0x8100, 0x0801, draw.int(0, 0x07FF)])}
    if cause == "ip_header":
        if draw.chance(0.5):
            return {"ip_options": draw.int(1, 3)}
        return {"ip_version": draw.pick([0, 5, 6, 15])}
    if cause == "fragment":
        return {"mf": True} if draw.chance(0.5) else {"frag_offset": draw.int(1, 0x1FFF)}
    if cause == "checksum":
        return {"bad_csum": True}
    if cause == "protocol":
        return {"proto": draw.pick([1, 6, 16, 18, 255])}
    if cause == "destination":
        if draw.chance(0.5):
            return {"dst_ip": Link.dst_ip ^ 1 << draw.int(0, 31)}
        return {"dst_port": Link.dst_port ^ 1 << draw.int(0, 15)}
    if cause == "lengths":
        delta = draw.pick([-1, 1]) * draw.int(1, 16)
        return draw.pick([{"ip_len_delta": delta}, {"udp_len_delta": delta}, {"cut": draw.int(1, 32)}])
    if cause == "payload":
        return draw.pick(
            [{"magic": PAYLOAD_MAGIC ^ 1 << draw.int(0, 31)}, {"version": draw.pick([0, 2, 255])}, {"nchan": NCHAN * 2}]
        )
    raise ValueError(f"unknown drop cause {cause}")


def bad_frame(draw):
    """One drop cause, or two whose order the check decides."""
    causes = draw.sample(DROP_CAUSES, 2 if draw.chance(0.3) else 1)
    fault = {}
    for cause in causes:
        fault.update(frame_fault(draw, cause))
    return fault


def valid_variation(draw):
    """A frame field that the checks ignore."""
    kind = draw.pick(VALID_VARIATIONS)
    values = {
        "pad": lambda: draw.int(1, 64),
        "df": lambda: True,
        "seq_high": lambda: draw.int(1, 0xFFFF),
        "beam": lambda: draw.int(1, 255),
        "tos": lambda: draw.int(1, 255),
        "ident": lambda: draw.int(0, 0xFFFF),
        "ttl": lambda: draw.int(1, 255),
        "src_ip": lambda: draw.int(0, (1 << 32) - 1),
        "src_port": lambda: draw.int(0, 0xFFFF),
        "udp_csum": lambda: draw.int(1, 0xFFFF),
        "noise": lambda: True,
    }
    return {kind: values[kind]()}


def injected_number(draw, gap_fill_max):
    """Offset from the slot's own number of an injected valid frame, from far below to far above."""
    return draw.pick(
        [
            -draw.int(9, 100000),  # stray below
            -draw.int(0, 8),  # late or duplicate
            draw.int(2, 7),  # early, then the real one is a duplicate
            draw.int(8, 7 + gap_fill_max),  # slides the window
            draw.int(8 + gap_fill_max, 1 << 40),  # stray above
        ]
    )


def random_packet_case(seed, attempt=0):
    draw = Draw([seed, PACKET_STREAM, attempt])
    plan, change, second, slots, max_delay, period, axil_delay = draw_frame(draw)

    # Hold timeout with its deadline phase between the arrivals of the slot
    # grid, which the jitter of a few periods may move
    watchdog = draw.chance(0.8)
    jitter = draw.pick([0, 0, period // 64, period // 32])
    if ARRIVAL_SPREAD + 2 * DEADLINE_MARGIN + 6 * jitter > period:
        jitter = 0
    periods_held = draw.pick([0, 0, 1, 1, 2, 3, 5, 9])
    phase = draw.int(ARRIVAL_SPREAD + DEADLINE_MARGIN + 3 * jitter, period - DEADLINE_MARGIN - 3 * jitter)
    timeout = phase + period * periods_held
    gap_fill_max = draw.pick([2, 5, 8, 8])
    fe = {
        "gap_fill_max": gap_fill_max,
        "resync_run": draw.int(1, 3),
        "period": period if watchdog else 0,
        "timeout": timeout,
    }

    # The shadow writes of the plan change are spread over the slots before
    # it, so that only APPLY lands in the change slot and no input waits
    change_at = draw.int(int(0.35 * slots), int(0.5 * slots))
    spread = 12
    reserved = [change_at - k for k in range(spread + 1)]

    pulse_slots = []

    # Faults keep their distance from each other, and 12 slots from a pulse
    def clear_of(slot, distance):
        near = min(distance, 12)
        return all(abs(slot - other) >= distance for other in reserved) and all(
            abs(slot - other) >= near for other in pulse_slots
        )

    def free_slot(low, high, distance):
        for _ in range(200):
            slot = draw.int(low, high)
            if clear_of(slot, distance):
                reserved.append(slot)
                return slot
        return None

    packet = {"faults": [], "inject": []}
    first_error = 70
    reset_at = None
    if draw.chance(0.4):
        reset_at = draw.int(5, 25)
        reserved.append(reset_at)
        packet["reset"] = {
            "at": reset_at,
            "byte": 8 * draw.int(0, 11),
            "idle": draw.int(0, 5),
            "cycles": draw.int(1, 20),
        }
        first_error = reset_at + 45

    # Only one renumbering is drawn, so at most one resynchronization blanks
    # the search. It comes after the blanking of the plan change, so that
    # pulses still fit before it.
    errors = []
    delays = [max_delay, second_delay(plan, second, max_delay)]
    change_end = change_at + blank_slots(second, delays[1])
    renumber_at = None
    if draw.chance(0.6) and change_end + 40 < slots - 100:
        renumber_at = free_slot(change_end + 40, slots - 100, 30)
        if renumber_at is not None:
            if draw.chance(0.5):
                count = draw.pick([draw.int(8 + gap_fill_max, 1000), draw.int(1001, 1 << 40)])
                errors.append({"at": renumber_at, "kind": "skip", "count": count})
            else:
                errors.append({"at": renumber_at, "kind": "restart", "count": draw.pick([0, draw.int(0, 1 << 47)])})

    timing = {
        "beat_idle": draw.pick([0, 0, 0, 1, 2]),
        "jitter": jitter,
    }
    burst = None
    if draw.chance(0.4):
        slot = free_slot(first_error, slots - 100, 40)
        if slot is not None:
            burst = {"from": slot, "count": draw.int(3, 8), "period": draw.int(0, period // 2)}
            timing["bursts"] = [burst]
            reserved.extend(range(slot, slot + burst["count"] + 1))

    # Pulses outside the blanking that follows the first plan, the change
    # and a renumbering
    start = 0 if reset_at is None else reset_at + 1
    blanked = [(0, start + blank_slots(plan, delays[0]) + 20), (change_at, change_end)]
    if renumber_at is not None:
        current, delay = (plan, delays[0]) if renumber_at < change_at else (second, delays[1])
        wait = timeout // period + fe["resync_run"] + 2
        blanked.append((renumber_at, renumber_at + wait + blank_slots(current, delay)))
    pulses = draw_pulses(draw, slots, (plan, second), delays, change_at, blanked, clear_of, pulse_slots)

    # Packet faults, each well away from the others and the plan change
    outages = []
    kinds = [
        "loss",
        "loss",
        "adjacent_loss",
        "swap",
        "displace",
        "displace_far",
        "duplicate",
        "inject_bad",
        "own_bad",
        "inject_number",
        "skip",
        "stray",
    ]
    displaced = 0
    for _ in range(draw.int(4, 10)):
        kind = draw.pick(kinds)
        slot = free_slot(first_error, slots - 60, 30)
        if slot is None:
            continue
        if kind == "loss":
            outages.append({"at": slot, "length": 1})
        elif kind == "adjacent_loss":
            outages.append({"at": slot, "length": 2})
        elif kind == "swap":
            errors.append({"at": slot, "kind": "swap"})
            displaced = max(displaced, 1)
        elif kind in ("displace", "displace_far"):
            by = draw.int(2, 7) if kind == "displace" else draw.int(8, 12)
            errors.append({"at": slot, "kind": "displace", "by": by})
            displaced = max(displaced, by)
        elif kind == "duplicate":
            errors.append({"at": slot, "kind": "duplicate"})
        elif kind == "inject_bad":
            packet["inject"].append({"after": slot, **bad_frame(draw)})
        elif kind == "own_bad":
            packet["faults"].append({"at": slot, **bad_frame(draw)})
        elif kind == "inject_number":
            packet["inject"].append({"after": slot, "seq_offset": injected_number(draw, gap_fill_max)})
        elif kind == "skip":
            errors.append({"at": slot, "kind": "skip", "count": draw.int(1, 7 + gap_fill_max)})
        elif kind == "stray":
            errors.append({"at": slot, "kind": "stray", "offset": draw.pick([-draw.int(9, 100000), draw.int(16, 1 << 40)])})

    # Dropped frames between the others leave the numbering alone, so they
    # need little room
    for _ in range(draw.int(2, 8)):
        slot = free_slot(first_error, slots - 60, 3)
        if slot is not None:
            packet["inject"].append({"after": slot, **bad_frame(draw)})

    # Ignored fields varied on frames that are otherwise left alone
    for _ in range(draw.int(0, 6)):
        slot = free_slot(first_error, slots - 60, 3)
        if slot is not None:
            packet["faults"].append({"at": slot, **valid_variation(draw)})
    packet["noise"] = draw.chance(0.3)

    # With the hold timeout on, these idle gaps end before the deadline.
    # Longer pauses are drawn further down.
    gaps = {}
    longest = timeout - DEADLINE_MARGIN - 3 * jitter if watchdog else 20 * period
    for _ in range(draw.int(0, 4)):
        slot = free_slot(first_error, slots - 40, 25)
        if slot is not None and longest >= 1:
            gaps[slot] = draw.int(1, longest)
    timing["outages"] = outages
    timing["gaps"] = [{"at": slot, "idle": idle} for slot, idle in sorted(gaps.items())]

    rfi, dead = draw_sky(draw, slots)

    # Reads of registers that only the case writes, in slots where the source
    # idles long enough that no frame waits for them
    accesses = []
    in_burst = set() if burst is None else set(range(burst["from"], burst["from"] + burst["count"] + 1))
    for _ in range(draw.int(4, 12)):
        slot = draw.int(1, slots - 1)
        if slot in reserved or slot in in_burst:
            continue
        for _ in range(draw.int(1, 4)):
            accesses.append(stable_read(draw, slot))
    if draw.chance(0.5):
        slot = draw.int(1, slots - 1)
        if slot not in in_burst:
            accesses.append({"after": slot, "kind": "W", "reg": "IRQ_ENABLE", "data": draw.int(0, 0x7F)})

    # Bench timing. Source gaps of the bench stay off, because arrivals that
    # the model does not see would move against the deadlines.
    approximate_end = LEAD_IN + slots * period + sum(gaps.values())
    bench = {
        "sink_ready": draw.pick([100, 80, 50, 30]),
        "axil_delay": axil_delay,
        "reset_at": draw.int(LEAD_IN + 20 * period, approximate_end // 2),
        "reset_len": draw.int(1, 20),
    }

    # Pauses past FE_TIMEOUT with the numbering kept, and single packets sent
    # early, drawn last so that the draws above stay those of the seed. A
    # pause ends between two of its fill deadlines, and makes no more fills
    # than the watchdog's limit, so that no unfired cluster decides whether
    # the watchdog stops.
    pauses = {}
    if watchdog:
        for _ in range(draw.int(0, 2)):
            slot = free_slot(first_error, slots - 60, 30)
            if slot is None:
                continue
            current = plan if slot < change_at else second
            limit = max(gap_fill_max, current["decim"] * (current["w"] + 8))
            fills = draw.pick([1, 2, draw.int(1, min(limit, 16)), min(limit, 16)])
            low = DEADLINE_MARGIN + 40 + 3 * jitter
            phase = draw.int(low, period - low) if period >= 2 * low else period // 2
            pauses[slot] = timeout + (fills - 1) * period + phase
    early = []
    for _ in range(draw.int(0, 1)):
        slot = free_slot(first_error, slots - 60, 30)
        if slot is not None:
            ahead = draw.int(2, 7 + gap_fill_max)
            errors.append({"at": slot + ahead, "kind": "displace", "by": -ahead})
            early.append(ahead)
    if pauses:
        timing["gaps"] = sorted(timing["gaps"] + [{"at": slot, "idle": idle} for slot, idle in pauses.items()],
                                key=lambda gap: gap["at"])

    # Bounds stretched by every hold-up the input has
    events = len(outages) + len(errors) + len(packet["faults"]) + len(packet["inject"])
    slack = sum(gaps.values()) + events * (period + timeout) + 2 * timeout + 16 * timing["jitter"] + 4 * period
    slack += displaced * period
    slack += sum(pauses.values()) + len(pauses) * (period + timeout)
    slack += sum(ahead + 1 for ahead in early) * period
    if burst is not None:
        slack += 24 * period

    return {
        "name": f"pkt_random_{seed}",
        "description": "Constrained-random plans, packet faults, register reads and resets",
        "variant": "pkt",
        "build": "test",
        "seed": seed,
        "slots": slots,
        "period": period,
        "lead_in": LEAD_IN,
        "band": {"f_lo": 1200.0, "f_hi": 1500.0, "max_delay": max_delay},
        "plan": plan,
        "plans": [{"after": change_at, "plan": change, "spread": spread}],
        "fe": fe,
        "errors": errors,
        "timing": timing,
        "packet": packet,
        "pulses": pulses,
        "rfi": rfi,
        "dead": dead,
        "accesses": accesses,
        "trigger_slack": slack,
        "deadline_margin": DEADLINE_MARGIN if watchdog else 0,
        "bench": bench,
    }


def packet_case_builder(seed, run_seed):
    """Model run of the first packet case drawn from seed that keeps its margins.

    A draw is retried when the model puts a deadline too near an arrival,
    comes near PKT_FULL or sees a trigger miss its bound. Returns the builder,
    whose warnings are those of the last draw, and the draws made.
    """
    import copy

    from .gen import CaseBuilder, mix_seed

    for attempt in range(PACKET_ATTEMPTS):
        case = random_packet_case(seed, attempt)
        case["seed"] = mix_seed(case["seed"], run_seed)
        builder = CaseBuilder(copy.deepcopy(case), "pkt")
        builder.run()
        if not builder.warnings:
            break
        print(f"{case['name']}: draw {attempt} rejected: {builder.warnings[0]}")
    return builder, attempt + 1
