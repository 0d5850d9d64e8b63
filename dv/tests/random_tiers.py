"""Constrained-random cases of the tiered test build, drawn from one seed as JSON case descriptions."""

import random

NDM_MAX = 64  # testt
DEPTH = 2048
DELAY_MARGIN = 8
SNR_WARM = 4
SLOTS_MAX = 7000

# Region sets of four tiers, in samples, each summing to at most the depth
REGION_SETS = [
    [256, 256, 512, 1024],
    [512, 512, 512, 512],
    [1024, 256, 256, 512],
    [256, 512, 256, 1024],
]


def draw_plan(rng):
    """Tiers, rows, first trials and regions of a plan that validation accepts."""
    tiers = rng.choice([2, 3, 4, 4, 4])
    ndm = [16] * tiers
    if tiers < 4 and rng.random() < 0.5:
        ndm[0] = 32
    dm0 = [rng.choice([0, 0, 4, 10])]
    for k in range(1, tiers):
        dm0.append((dm0[k - 1] + ndm[k - 1]) // 2)
    region = list(rng.choice(REGION_SETS)[:tiers])
    return tiers, ndm, dm0, region


def largest_delays(coef_max, ndm, dm0):
    """Largest delay of each tier in its own samples, rounded as validation rounds."""
    word = round(coef_max * 65536)
    return [(word * (d + n - 1) + (1 << 15)) >> 16 for n, d in zip(ndm, dm0)]


def add_switch(rng, case, coef_max):
    """A switch to another tier count after the first plan's pulses, with pulses after its blanking."""
    plan = case["plan"]
    decim = plan["decim"]
    planned = plan["tiers"]
    region = next(layout for layout in REGION_SETS if layout[:planned] == plan["tier_region"])
    ndm = plan["tier_ndm"] + [16] * (4 - planned)
    dm0 = list(plan["tier_dm0"])
    for k in range(planned, 4):
        dm0.append((dm0[k - 1] + ndm[k - 1]) // 2)
    delays = largest_delays(coef_max, ndm, dm0)
    choices = [tiers for tiers in range(1, 5) if tiers != planned and sum(ndm[:tiers]) <= NDM_MAX
               and all(delays[k] + DELAY_MARGIN <= region[k] for k in range(tiers))]
    if not choices:
        return
    tiers = rng.choice(choices)
    top = tiers - 1

    # The switch waits for a whole batch of the coarser plan's top tier
    start = case["slots"] // decim + (4 << (max(tiers, planned) - 1))
    searched_from = start + max((delays[k] + 16 + 4 * SNR_WARM + 8) << k for k in range(tiers))
    span = 4 * rng.randint(4, 10) << top
    reach = (delays[top] + 8) << top
    samples = searched_from + span + reach + (64 << top)
    if samples * decim > 2 * SLOTS_MAX:
        return
    change = {"tiers": tiers, "tier_ndm": ndm, "tier_dm0": dm0, "tier_region": region}
    case["plans"] = [{"after": case["slots"], "plan": change}]
    case["slots"] = samples * decim
    for _ in range(rng.randint(1, 3)):
        tier = rng.randrange(tiers)
        case["pulses"].append({
            "time": rng.randint(searched_from, searched_from + span),
            "tier": tier,
            "trial": rng.randint(0, ndm[tier] - 1),
            "width": rng.choice([1, 2, 4]) << tier,
            "snr": rng.choice([25, 30, 40, 60]),
        })


def random_tier_case(seed, variant, attempt=0):
    """The tiered case of a seed. A later attempt draws afresh."""
    rng = random.Random(70_000 + 131 * seed + (1 if variant == "pkt" else 0) + 7_919 * attempt)
    decim = rng.choice([1, 1, 1, 2, 3, 4])
    tiers, ndm, dm0, region = draw_plan(rng)
    limit = min((r - DELAY_MARGIN - 0.5) / (d + n - 1) for r, n, d in zip(region, ndm, dm0))
    coef_max = round(limit * rng.uniform(0.15, 0.6), 4)
    pulse_span = rng.randint(6, 16)

    # Every tier searches once its own blanking has passed. A draw that runs
    # too long takes a lower DECIM first and then shorter delays.
    top = tiers - 1
    while True:
        delays = largest_delays(coef_max, ndm, dm0)
        searched_from = max((delays[k] + 16 + 4 * SNR_WARM + 8) << k for k in range(tiers))
        reach = (delays[top] + 8) << top
        samples = searched_from + (4 * pulse_span << top) + reach + (64 << top)
        if samples * decim <= SLOTS_MAX:
            break
        if decim > 1:
            decim //= 2
        else:
            coef_max = round(coef_max * 0.7, 4)
    slots = samples * decim
    last_time = samples - reach - (32 << top)

    w = rng.randint(1, 8)
    dmwin = rng.randint(1, 6)

    pulses = []
    for _ in range(rng.randint(2, 6)):
        tier = rng.randrange(tiers)
        pulses.append({
            "time": rng.randint(searched_from, last_time),
            "tier": tier,
            "trial": rng.randint(0, ndm[tier] - 1),
            "width": rng.choice([1, 1, 2, 4]) << tier,
            "snr": rng.choice([25, 30, 40, 60]),
        })
    pulses.sort(key=lambda pulse: pulse["time"])

    case = {
        "name": f"random_tiers_{seed}",
        "description": f"Tiered draw of seed {seed}, attempt {attempt}",
        "build": "testt",
        "seed": 5000 + seed,
        "slots": slots,
        "period": rng.choice([300, 400, 500]),
        "band": {"f_lo": 1200, "f_hi": 1500, "coef_max": coef_max},
        "plan": {
            "decim": decim,
            "w": w,
            "dmwin": dmwin,
            "tiers": tiers,
            "tier_ndm": ndm,
            "tier_dm0": dm0,
            "tier_region": region,
        },
        "pulses": pulses,
    }

    # At most one fault
    fault = rng.choice(["none", "none", "stall", "skip", "outage", "storm"])
    at = rng.randint(searched_from * decim, max(searched_from * decim, slots - 64 * decim))
    if fault == "stall":
        case["sink_stall"] = {"from_slot": at, "cycles": rng.randint(20_000, 200_000)}
    elif fault == "skip":
        case["errors"] = [{"at": at, "kind": "skip", "count": rng.randint(1, 8)}]
    elif fault == "outage":
        case["timing"] = {"outages": [{"at": at, "length": rng.randint(2, 8)}]}
    elif fault == "storm":
        case["flood"] = {"from": at, "length": rng.randint(8, 40) * decim, "amplitude": 8.0}

    # Drawn last, so that the rest of a seed's case is kept
    if rng.random() < 0.4:
        add_switch(rng, case, coef_max)
    return case
