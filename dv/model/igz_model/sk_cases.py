import json
from pathlib import Path

PERIOD = 1200
QUARTER = PERIOD // 4
BLOCK = 16  # SK_LOG2M 4
# The first plan marks t = 0 to 3 with restart and every marked spectrum
# starts a new block, so a beam's first block ends at t = 3 + 15.
FIRST_END = 3 + BLOCK - 1
WRITER = "python3 -m igz_model sk-cases"

BASE = {
    "beams": 4,
    "build": "test4",
    "period": PERIOD,
    "band": {"f_lo": 1200, "f_hi": 1500, "max_delay": 100},
    "plan": {"ndm": 32, "w": 4, "sk_en": True, "sk_log2m": 4, "sk_lo": 0.995, "sk_hi": 1.03},
}


def cw(channels, amplitude=4.0, period=16):
    return {"cw": {"channels": channels, "amplitude": amplitude, "period": period, "duty": 0.5}}


def pulse(at, trial, width=2):
    return {"at": at, "trial": trial, "width": width, "snr": 40}


def block_end(block):
    """Slot that ends SK block `block` of a beam with no fill and no restart after the first plan."""
    return FIRST_END + BLOCK * block


def skflag_reads(after, beams):
    accesses = []
    for beam in beams:
        accesses.append({"after": after, "kind": "W", "reg": "BEAM_SEL", "data": beam})
        accesses.append({"after": after, "kind": "R", "reg": "SKFLAG_BASE", "data": "model"})
    return accesses


def case(name, description, seed, slots, **keys):
    out = json.loads(json.dumps(BASE))
    out.update({"name": name, "description": f"{description} (written by {WRITER})", "seed": seed, "slots": slots})
    out.update(keys)
    return out


# PLAN SWITCH BEHIND A BLOCK END
def sk_plan_switch():
    """Beam 1's batch start takes a pending plan right behind beam 0's block-end spectrum.

    Beams 0, 2 and 3 get one gap fill at slot 100, so from then on their
    blocks end at t = 16k + 3 and their batches start at the next sample.
    Beam 1 runs two slots (one sample) ahead, so its t = 16k + 4 goes out
    in the round of beam 0's block end. Each round sends beams 2 and 3 a
    quarter period before the grid slot and then beams 0 and 1 a quarter
    after it, each pair back to back (packed). Beam 1's switching spectrum
    therefore follows beam 0's block end with no idle cycle at the input and
    reaches excision in the cycle after it, the tightest the input allows.
    The APPLY is written at grid slot s - 2 for beam 1's slot s, right after
    the last batch start of the old plan in beams 2 and 3, so beam 1's
    slot s is the first batch start after it and no beam is caught inside a
    batch. An access of grid slot g is made right after beam 3's spectrum
    a quarter period before it, 600 cycles after the pair, so beam 0's SKFLAG
    read at s + 1 shows the flags of the block that ended just before the
    switch.

    The first switch moves SK_HI above the CW in beam 0 and the second moves
    SK_LOG2M from 4 to 8. A test of beam 0's last old block run with the new
    plan gives no flag at the first and every channel at the second.
    """
    first = block_end(15) + 2  # beam 1 slot 260, beam 0 block end 258
    second = first + 2 * BLOCK
    phase = [2 * PERIOD + QUARTER, QUARTER, 2 * PERIOD - QUARTER, 2 * PERIOD - QUARTER]
    fill = {"at": 100, "kind": "skip", "count": 1}
    accesses = skflag_reads(first - 8, range(4))
    accesses += skflag_reads(first + 1, [0, 1])
    accesses += skflag_reads(second + 1, [0, 1])
    accesses += skflag_reads(second + 16, range(4))
    return case(
        "fb_sk_plan_switch",
        "Two plan switches taken by beam 1, one sample ahead, right behind beam 0's block-end spectrum with CW in "
        "8 channels; the first moves SK_HI, the second SK_LOG2M from 4 to 8; SKFLAG read before each beam-0 sample "
        "of the new epoch",
        451,
        320,
        interleave={"phase": phase, "packed": True},
        plans=[
            {"after": first - 2, "plan": {"sk_hi": 1.08}},
            {"after": second - 2, "plan": {"sk_log2m": 8}},
        ],
        beam=[
            {"rfi": cw([2, 6, 10, 14, 18, 22, 26, 30]), "errors": [fill], "pulses": [pulse(200, 6)]},
            {"pulses": [pulse(215, 14, 1)]},
            {"errors": [fill], "pulses": [pulse(205, 21)]},
            {"errors": [fill], "pulses": [pulse(210, 27, 3)]},
        ],
        accesses=accesses,
    )


# NEXT SPECTRUM RIGHT BEHIND ITS OWN BLOCK END
def late(slot):
    """Slot sent one period late, in the round of the next slot and just before it."""
    return {"gaps": [{"at": slot, "idle": PERIOD}], "bursts": [{"from": slot, "count": 1, "period": 0}]}


def sk_bunched():
    """A beam's next spectrum follows its own block-end spectrum at once, with the other beams behind it.

    Every round sends beams 0 to 3 back to back (packed). Beams 0 and 1
    send their block end of slot 210 a period late, just ahead of slot 211,
    so excision gets 0:210, 0:211, 1:210, 1:211 and then beams 2 and 3.
    Beam 2 sends its block end of slot 226 late and its next counter jumps
    by 3, so three gap fills follow it at once. Beam 3 sends slot 259 right
    after its block end of slot 258 and stays a slot ahead. FE_TIMEOUT of
    1.5 periods keeps the late spectra from being filled. CW of period 48
    changes the flags at each of these block ends (from set to clear at 210
    and 258, from clear to set at 226). SKFLAG reads sit in the middle of
    blocks. Every beam has a second pulse after these block ends, so a
    spectrum excluded with the wrong flags changes the S/N of its record
    through the noise estimate.
    """
    bunched = block_end(12)  # 210
    filled = block_end(13)  # 226
    early = block_end(15)  # 258
    accesses = []
    for block in range(11, 16):
        accesses += skflag_reads(block_end(block) + BLOCK // 2 + 1, range(4))
    return case(
        "fb_sk_bunched",
        "Block-end spectra of beams 0 and 1 sent a period late right ahead of their next, beam 2's followed by "
        "three gap fills, beam 3's next sent right after it, every round packed; SKFLAG read mid-block",
        452,
        310,
        interleave={"phase": [0, 0, 0, 0], "packed": True},
        fe={"timeout": PERIOD + PERIOD // 2},
        beam=[
            {
                "rfi": cw([1, 5, 9, 13, 17, 21, 25, 29], period=48),
                "timing": late(bunched),
                "pulses": [pulse(190, 7), pulse(276, 9)],
            },
            {
                "rfi": cw([0, 8, 16, 24], period=48),
                "timing": late(bunched),
                "pulses": [pulse(196, 13, 1), pulse(280, 17)],
            },
            {
                "rfi": cw([3, 11, 19, 27], period=48),
                "timing": late(filled),
                "errors": [{"at": filled + 1, "kind": "skip", "count": 3}],
                "pulses": [pulse(185, 20), pulse(272, 23, 1)],
            },
            {
                "rfi": cw([6, 7, 22, 23], period=48),
                "timing": {"bursts": [{"from": early, "count": 1, "period": 0}]},
                "pulses": [pulse(200, 26, 3), pulse(284, 30)],
            },
        ],
        accesses=accesses,
    )


# RESYNCHRONIZATION WHILE ANOTHER BEAM'S TEST IS PENDING
def sk_resync_pending():
    """A beam's resynchronized spectrum follows another beam's block-end spectrum at once.

    Beams 0 and 3 go back to back a quarter period into each round, beams 1
    and 2 three quarters in (packed). Beam 3's numbering restarts at slot
    209, which is dropped as stray, so its slot 210 is accepted with the
    resynchronized mark right behind beam 0's block end of slot 210. Two gap
    fills at slot 100 put that sample at t mod 4 = 3, so it alone carries
    restart and its clear is the only one of the new block. Beam 2 does the
    same behind beam 1's block end of slot 226 without the fills, so three
    samples in a row carry restart. CW in every beam keeps flags set, so the
    clear of the restarting beam shows in SKFLAG.
    An access of grid slot g is made right after beam 2's spectrum of round
    g - 1, 600 cycles after beams 0 and 3. Every beam has a second pulse
    after the restarts, those of beams 2 and 3 past the blanking that their
    resynchronization starts, so wrong flags show in the records too.
    """
    first = block_end(12)  # 210
    second = block_end(13)  # 226
    accesses = skflag_reads(first - 8, range(4))
    accesses += skflag_reads(first + 1, [0, 3])
    accesses += skflag_reads(first + 2, range(4))
    accesses += skflag_reads(second + 2, range(4))
    return case(
        "fb_sk_resync_pending",
        "Beam 3 resynchronizes right behind beam 0's block-end spectrum and beam 2 right behind beam 1's, CW in "
        "every beam; SKFLAG read before and after",
        453,
        470,
        interleave={"phase": [QUARTER, 3 * QUARTER, 3 * QUARTER, QUARTER], "packed": True},
        beam=[
            {"rfi": cw([1, 5, 9, 13, 17, 21, 25, 29]), "pulses": [pulse(190, 7), pulse(262, 10)]},
            {"rfi": cw([2, 10, 18, 26]), "pulses": [pulse(196, 13, 1), pulse(268, 16)]},
            {
                "rfi": cw([4, 12, 20, 28]),
                "errors": [{"at": second - 1, "kind": "restart", "count": 0}],
                "pulses": [pulse(185, 20), pulse(second + 200, 22)],
            },
            {
                "rfi": cw([0, 3, 6, 30]),
                "errors": [{"at": 100, "kind": "skip", "count": 2}, {"at": first - 1, "kind": "restart", "count": 0}],
                "pulses": [pulse(180, 26, 3), pulse(first + 200, 29)],
            },
        ],
        accesses=accesses,
    )


BUILDERS = (sk_plan_switch, sk_bunched, sk_resync_pending)


def write_cases(folder):
    folder = Path(folder)
    written = []
    for builder in BUILDERS:
        item = builder()
        path = folder / f"{item['name']}.json"
        with open(path, "w") as fh:
            json.dump(item, fh, indent=2)
            fh.write("\n")
        written.append(path)
    return written
