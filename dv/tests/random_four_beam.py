"""Constrained-random four-beam cases, drawn from one seed as JSON case descriptions."""

import random

NDM_PER_BEAM = 32  # test4: 128 trial DMs over four beams
PLAN_GAP = 1000  # idle input cycles at a plan switch
WIDTHS = [1, 1, 2, 2, 3, 4, 6, 8, 12, 16]

# Faults that one beam may carry, and the variants they apply to
FAULTS = {
    "jump": ("stream", "pkt"),
    "outage": ("stream", "pkt"),
    "restart": ("stream", "pkt"),
    "storm": ("stream", "pkt"),
    "step": ("stream", "pkt"),
    "displace": ("pkt",),
    "beam_id": ("pkt",),
}


def blank_slots(max_delay, decim, warm=1):
    """Input slots after the start in which the search is still blanked, with margin."""
    return (max_delay + 16 + 4 * warm + 12) * decim + 20


def draw_pulses(rng, first, last, ndm, count):
    pulses = []
    for _ in range(count):
        pulses.append({
            "at": rng.randint(first, last),
            "trial": rng.randint(0, ndm - 1),
            "width": rng.choice(WIDTHS),
            "snr": rng.choice([25, 30, 40, 60]),
        })
    return sorted(pulses, key=lambda pulse: pulse["at"])


def draw_fault(rng, kind, first, last, decim):
    at = rng.randint(first, last)
    if kind == "jump":
        return {"errors": [{"at": at, "kind": "skip", "count": rng.randint(1, 8)}]}
    if kind == "outage":
        return {"timing": {"outages": [{"at": at, "length": rng.randint(2, 12 * decim)}]}}
    if kind == "restart":
        return {"errors": [{"at": at, "kind": "restart", "count": rng.randint(0, 5000)}]}
    if kind == "storm":
        return {"flood": {"from": at, "length": rng.randint(8, 40) * decim,
                          "amplitude": rng.choice([6.0, 8.0, 10.0])}}
    if kind == "step":
        return {"count_step": rng.choice([2, 3])}
    if kind == "displace":
        return {"errors": [{"at": at, "kind": "displace", "by": rng.randint(1, 12)}]}
    return {"packet": {"faults": [{"at": at, "beam": rng.choice([4, 5, 128, 255])}]}}


def quiet_switch(case, switch_at):
    """Hold every beam's input idle before the switch slot, with the watchdog quiet meanwhile.

    The bench holds the input while it writes the plan, and the model takes
    the writes and APPLY as instant. Only an idle input covering the writes
    and the validation after APPLY keeps the two timelines equal, so that the
    plan is accepted before the first spectrum of the new plan reaches norm and
    no arrival moves against a watchdog deadline. No fill may fall in the gap
    either, since one reaching norm during validation would race the switch.
    """
    for beam in case["beam"]:
        beam.setdefault("timing", {}).setdefault("gaps", []).append({"at": switch_at, "idle": PLAN_GAP})
    fe = case.setdefault("fe", {})
    fe["timeout"] = max(fe.get("timeout", case["period"] // 4), PLAN_GAP + case["period"])


def random_case(seed, variant, attempt=0):
    """The case of a seed. A later attempt draws afresh, for a case the model refuses."""
    rng = random.Random(40_000 + 97 * seed + (1 if variant == "pkt" else 0) + 7_919 * attempt)
    decim = rng.choice([1, 1, 2, 3, 4, 5, 6, 7, 8])
    max_delay = rng.choice([12, 40, 60, 100])
    ndm = rng.choice([16, 32])
    w = rng.randint(1, 8)
    decimated_period = rng.choice([1000, 1200, 1600])
    period = max(100, decimated_period // decim)
    blank = blank_slots(max_delay, decim)
    slots = blank + rng.randint(120, 200) * decim // 2 + 60
    first, last = blank, slots - 40 - (w + 8) * decim

    plan = {"ndm": ndm, "decim": decim, "w": w, "dm0": rng.randint(0, 8),
            "dmwin": rng.randint(1, 8)}
    interleave = {"order": rng.choice(["fixed", "random"])}
    if rng.random() < 0.4:
        interleave["phase"] = "random"
    idle = [rng.randrange(4)] if rng.random() < 0.15 else []
    if idle:
        interleave["idle"] = idle

    beams = [{"pulses": draw_pulses(rng, first, last, ndm, rng.randint(1, 3))} for _ in range(4)]

    # A plan switch to another DECIM after the first part, with pulses after
    # its blanking. COEF is rewritten for the new DECIM, so the delay in
    # decimated samples scales by decim / new_decim.
    plans = []
    if rng.random() < 0.3:
        choices = [new for new in range(1, 9) if new != decim and period * new >= 1000
                   and max_delay * decim // new + 8 <= 480]
        if choices:
            new_decim = rng.choice(choices)
            switch_at = slots
            second = switch_at + blank_slots(max_delay * decim // new_decim, new_decim)
            span = rng.randint(60, 100) * new_decim // 2
            slots = second + span + 40 + (w + 8) * new_decim
            plans = [{"after": switch_at, "plan": {"decim": new_decim}}]
            for beam in beams:
                beam["pulses"] += draw_pulses(rng, second, second + span, ndm, 1)
    faulty = None
    if rng.random() < 0.7:
        faulty = rng.choice([beam for beam in range(4) if beam not in idle])
        kind = rng.choice([name for name, variants in FAULTS.items() if variant in variants])
        beams[faulty].update(draw_fault(rng, kind, first, last, decim))
        if kind == "storm":
            plan.update({"storm_hits": 64, "storm_batches": 2})

    # A stepping source may fill its own input slots, at times that depend
    # on the sweeps, so the model leaves that beam's results out
    unchecked = [faulty] if faulty is not None and kind == "step" else []

    case = {
        "name": f"fb_random_{variant}_{seed}",
        "description": f"Four-beam case drawn from seed {seed}"
                       + (f", a fault in beam {faulty}" if faulty is not None else ""),
        "beams": 4,
        "build": "test4",
        "seed": 600 + seed,
        "slots": slots,
        "period": period,
        "band": {"f_lo": 1200, "f_hi": 1500, "max_delay": max_delay},
        "plan": plan,
        "interleave": interleave,
        "beam": beams,
    }
    if plans:
        case["plans"] = plans
    if unchecked:
        case["unchecked_beams"] = unchecked
    if variant == "pkt":
        case["variant"] = "pkt"
        case["fe"] = {"timeout": rng.choice([period // 4, period, 2 * period])}
    if rng.random() < 0.5:
        case["bench"] = {"sink_ready": rng.choice([40, 70, 90])}
    if plans:
        quiet_switch(case, switch_at)
    if variant == "pkt":
        draw_hold_faults(rng, case, faulty, idle, first, last, max_delay, decim, w, bool(plans))
    return case


def draw_hold_faults(rng, case, faulty, idle, first, last, max_delay, decim, w, switch):
    """Pauses past FE_TIMEOUT with the numbering kept, or one early packet, in beams without a fault.

    Drawn after the rest of the case, so that the draws before them stay
    those of the seed. A pause ends between two of its fill deadlines, makes
    no more fills than the watchdog's limit and keeps clear of its beam's
    pulses, so that no unfired cluster decides whether the watchdog stops. A
    plan switch leaves pauses out, because it needs every beam idle before it.
    """
    kind = rng.choice([None, "pause", "pause", "two_pauses", "early"])
    beams = [beam for beam in range(4) if beam != faulty and beam not in idle]
    if kind is None or (switch and kind != "early") or len(beams) < 2:
        return
    period = case["period"]
    timeout = case["fe"]["timeout"]
    limit = max(8, decim * (w + 8))
    chosen = rng.sample(beams, 2 if kind == "two_pauses" else 1)
    if kind == "early":
        ahead = rng.randint(2, 15)
        at = rng.randint(first, last - ahead)
        case["beam"][chosen[0]]["errors"] = [{"at": at + ahead, "kind": "displace", "by": -ahead}]
        return
    fills = rng.choice([1, 2, rng.randint(1, min(limit, 16)), min(limit, 16)])
    reach = fills * decim
    pulses = [pulse for beam in chosen for pulse in case["beam"][beam]["pulses"]]
    for _ in range(20):
        at = rng.randint(first, last)
        if all(at > pulse["at"] + (w + 12) * decim or at + reach < pulse["at"] - (max_delay + 20) * decim
               for pulse in pulses):
            break
    else:
        return
    for beam in chosen:
        idle_cycles = timeout + (fills - 1) * period + rng.randint(period // 8, period - period // 8)
        sky = case["beam"][beam]
        sky.setdefault("timing", {}).setdefault("gaps", []).append({"at": at, "idle": idle_cycles})
