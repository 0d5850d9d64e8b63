from dataclasses import dataclass, replace

import numpy as np

# FIXED GEOMETRY
DEPTH = 2048
LANES = 4
WIDTHS = 5
DM_PER_GROUP = 16
DELAY_MARGIN = 8
DECIM_MAX = 8
GAP_FILL_LIMIT = 8
CLUS_ENTRIES = 16
RELEASE_ENTRIES = 16
CAND_FIFO_DEPTH = 32
COUNT_MASK = (1 << 48) - 1
CNT_MAX = 0xFFFFFFFF
SNR_RATE_MIN = 6
SNR_RATE_MAX = 10

BUILDS = {
    "full": (256, 1024),
    "layout": (64, 256),
    "test": (32, 64),
    "full4": (256, 1024),
    "layout4": (64, 256),
    "test4": (32, 128),
    "fullt": (256, 1024),
    "layoutt": (64, 256),
    "testt": (32, 64),
}
BEAMS_OF_BUILD = {"full4": 4, "layout4": 4, "test4": 4}
TIERS_OF_BUILD = {"fullt": 4, "layoutt": 4, "testt": 4}
TIERS_LIMIT = 4
REGION_SIZES = (256, 512, 1024, 2048)
BEAM_SHIFT = 48  # beam index above the counter in the stream tuser
INPUT_SLOTS = 2  # stream spectrum slots per beam at four beams
STAGE_SLOTS = 4  # staging slots (batches) per beam

# REGISTER MAP
REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_MAX_DELAY = 0x018
REG_IRQ_BEAM = 0x01C
REG_BEAM_SEL = 0x020
REG_PLAN_NDM = 0x040
REG_PLAN_DM0 = 0x044
REG_PLAN_DECIM = 0x048
REG_PLAN_NORM = 0x04C
REG_PLAN_DEAD = 0x050
REG_PLAN_SK = 0x054
REG_PLAN_SK_BOUNDS = 0x058
REG_PLAN_RFI = 0x05C
REG_PLAN_SNR = 0x060
REG_PLAN_SNR_FLOOR = 0x064
REG_PLAN_CLUS = 0x068
REG_PLAN_SPAN = 0x06C
REG_PLAN_STORM = 0x070
REG_MASK_BASE = 0x080
REG_FE_GAP = 0x0A0
REG_FE_PERIOD = 0x0A4
REG_FE_TIMEOUT = 0x0A8
REG_FE_DST_IP = 0x0AC
REG_FE_DST_PORT = 0x0B0
REG_DEAD_BASE = 0x0C0
REG_SKFLAG_BASE = 0x0E0
REG_CNT_BASE = 0x100
REG_BEAM_CNT_BASE = 0x200
BEAM_CNT_STRIDE = 0x80
REG_COEF_BASE = 0x400
REG_TIER_BASE = 0x800
REG_PLAN_TIERS = 0x800
TIER_STRIDE = 16
TIER_NDM = 0
TIER_DM0 = 4
TIER_REGION = 8
TIER_MAX_DELAY = 12  # read only
BUILD_TIERS_LSB = 14

ID_VALUE = 0x49475A46

CTRL_APPLY = 1 << 0
CTRL_CNT_CLEAR = 1 << 1

PLAN_RESET = {
    REG_PLAN_NDM: 0,
    REG_PLAN_DM0: 0,
    REG_PLAN_DECIM: 1,
    REG_PLAN_NORM: 0x3000_0006,
    REG_PLAN_DEAD: 0x0100_0000,
    REG_PLAN_SK: 0x0000_0008,
    REG_PLAN_SK_BOUNDS: 0xFFFF_0000,
    REG_PLAN_RFI: 0,
    REG_PLAN_SNR: 0x0604_0800,
    REG_PLAN_SNR_FLOOR: 1,
    REG_PLAN_CLUS: 0x0004_0008,
    REG_PLAN_SPAN: 256,
    REG_PLAN_STORM: 0x0004_0040,
}
PLAN_FIELD_MASK = {
    REG_PLAN_NDM: 0x7FF,
    REG_PLAN_DM0: 0xFFFF,
    REG_PLAN_DECIM: 0xF,
    REG_PLAN_NORM: 0xFFFF_000F,
    REG_PLAN_DEAD: 0xFFFF_FFFF,
    REG_PLAN_SK: 0x10F,
    REG_PLAN_SK_BOUNDS: 0xFFFF_FFFF,
    REG_PLAN_RFI: 0xFF03,
    REG_PLAN_SNR: 0x0FFF_FFFF,
    REG_PLAN_SNR_FLOOR: 0xFFFF,
    REG_PLAN_CLUS: 0x03FF_00FF,
    REG_PLAN_SPAN: 0xFFFF,
    REG_PLAN_STORM: 0x00FF_FFFF,
}

# Tier block, TIERS = 4 only. Tier 0's NDM and DM0 are PLAN_NDM and PLAN_DM0.
def _tier_block():
    reset = {REG_PLAN_TIERS: 1, REG_TIER_BASE + TIER_REGION: DEPTH}
    masks = {REG_PLAN_TIERS: 0x7, REG_TIER_BASE + TIER_REGION: 0xFFF}
    for k in range(1, TIERS_LIMIT):
        base = REG_TIER_BASE + TIER_STRIDE * k
        reset.update({base + TIER_NDM: 0, base + TIER_DM0: 0, base + TIER_REGION: 0})
        masks.update({base + TIER_NDM: 0x7FF, base + TIER_DM0: 0xFFFF, base + TIER_REGION: 0xFFF})
    return reset, masks


TIER_RESET, TIER_FIELD_MASK = _tier_block()

# PLAN REFUSAL CAUSES
CAUSE_NONE = 0
CAUSE_DELAY = 1
CAUSE_DECIM = 2
CAUSE_NDM = 3
CAUSE_SK = 4
CAUSE_NORM = 5
CAUSE_WINDOW = 6
CAUSE_RATE = 7
CAUSE_ROWS = 8
CAUSE_REGION = 9
CAUSE_TIERS = 10

# COUNTERS
CNT = {
    "FE_SPECTRA": 0,
    "FE_SHORT": 1,
    "FE_LONG": 2,
    "FE_LATE": 3,
    "FE_GAP_FILL": 4,
    "FE_TIMEOUT_FILL": 5,
    "FE_RESYNC": 6,
    "FE_STRAY": 7,
    "PKT_FRAMES": 8,
    "PKT_MAC_ERR": 9,
    "PKT_ETHERTYPE": 10,
    "PKT_IP_HDR": 11,
    "PKT_FRAGMENT": 12,
    "PKT_IP_CSUM": 13,
    "PKT_PROTO": 14,
    "PKT_DST": 15,
    "PKT_LENGTH": 16,
    "PKT_PAYLOAD": 17,
    "PKT_FULL": 18,
    "NORM_SPECTRA": 20,
    "NORM_CLIP": 21,
    "NORM_DEAD": 22,
    "NORM_IDLE_DROP": 23,
    "RFI_SK_FLAG": 24,
    "RFI_IMPULSE": 25,
    "DD_SWEEPS": 28,
    "DD_BUSY": 29,
    "DD_STALL": 30,
    "CYCLES": 31,
    "SNR_HITS": 32,
    "SNR_BLANKED": 33,
    "CL_CLUSTERS": 36,
    "CL_TRIGGERS": 37,
    "CL_RECORDS": 38,
    "CL_TRUNCATED": 39,
    "CL_QUEUE_DROP": 40,
    "CL_FIFO_DROP": 41,
    "CL_STORMS": 42,
    "CL_STORM_HITS": 43,
    "REG_REFUSED": 44,
    "PLAN_APPLIED": 45,
    "PLAN_REFUSED": 46,
}

# Counters of the four-beam build: the single-beam set, never written by a
# single-beam bundle, plus the two causes that only four beams have
CNT4 = dict(CNT, PKT_BEAM=19, FE_SLOT_DROP=26)

# Counters of one beam (index i of beam b at REG_BEAM_CNT_BASE + BEAM_CNT_STRIDE b + 4 i)
BCNT = {
    "FE_SPECTRA": 0,
    "FE_SHORT": 1,
    "FE_LONG": 2,
    "FE_LATE": 3,
    "FE_GAP_FILL": 4,
    "FE_TIMEOUT_FILL": 5,
    "FE_RESYNC": 6,
    "FE_STRAY": 7,
    "FE_SLOT_DROP": 8,
    "CL_CLUSTERS": 16,
    "CL_TRIGGERS": 17,
    "CL_RECORDS": 18,
    "CL_TRUNCATED": 19,
    "CL_QUEUE_DROP": 20,
    "CL_FIFO_DROP": 21,
    "CL_STORMS": 22,
    "CL_STORM_HITS": 23,
}


def beam_counter_index(beam, name):
    """Counter index i of counters.txt, at REG_CNT_BASE + 4 i, of a counter of one beam."""
    return (REG_BEAM_CNT_BASE - REG_CNT_BASE + BEAM_CNT_STRIDE * beam) // 4 + BCNT[name]


# Timing-dependent counters, never predicted exactly
CNT_UNPREDICTED = {"DD_BUSY", "DD_STALL", "CYCLES"}


class Counters:
    """Saturating 32-bit event counters by name."""

    def __init__(self, names=CNT):
        self.value = {name: 0 for name in names}

    def add(self, name, amount=1):
        self.value[name] = min(CNT_MAX, self.value[name] + amount)

    def clear(self):
        for name in self.value:
            self.value[name] = 0

    def __getitem__(self, name):
        return self.value[name]


@dataclass
class FrontEndConfig:
    gap_fill_max: int = 8
    resync_run: int = 1
    period: int = 0
    timeout: int = 0
    dst_ip: int = 0
    dst_port: int = 0


@dataclass
class Plan:
    ndm: int
    dm0: int
    decim: int
    norm_shift: int
    norm_gain: int
    dead_floor: int
    dead_spectra: int
    sk_log2m: int
    sk_en: bool
    sk_lo: int
    sk_hi: int
    zerodm_en: bool
    impulse_en: bool
    impulse_thresh: int
    snr_thr: int
    snr_warm: int
    snr_rate: int
    snr_floor: int
    clus_w: int
    clus_dmwin: int
    span_max: int
    storm_hits: int
    storm_batches: int
    mask: np.ndarray  # bool per channel
    coef: np.ndarray  # int64 per channel, 8.16
    max_delay: int = 0
    epoch: int = 0
    tiers: int = 1
    tier: list = None  # TierPlan of every planned tier, filled by validation


@dataclass
class TierPlan:
    ndm: int
    dm0: int
    region: int
    max_delay: int = 0
    row_base: int = 0
    word_base: int = 0


def tier_plans(plan):
    """The plan's tiers, one tier of the whole delay line for a plan without them."""
    if getattr(plan, "tier", None):
        return plan.tier
    return [TierPlan(getattr(plan, "ndm", 0), getattr(plan, "dm0", 0), DEPTH, getattr(plan, "max_delay", 0))]


def delay_of(coef, trial):
    """Rounded delay in samples, half up, as the integer formula states."""
    return (np.asarray(coef, dtype=np.int64) * int(trial) + (1 << 15)) >> 16


def delay_table(plan, tier=0):
    """Delays [ndm, nchan] of a tier's trials dm0 .. dm0+ndm-1, in its samples."""
    own = tier_plans(plan)[tier]
    trials = own.dm0 + np.arange(own.ndm, dtype=np.int64)
    return (plan.coef[None, :] * trials[:, None] + (1 << 15)) >> 16


def max_delay(coef, dm0, ndm):
    if ndm <= 0:
        return 0
    return int((int(np.max(coef)) * (dm0 + ndm - 1) + (1 << 15)) >> 16)


class Registers:
    """Shadow plan, front-end settings and plan validation."""

    def __init__(self, nchan, ndm_max, beams=1, tiers=1):
        self.nchan = nchan
        self.ndm_max = ndm_max
        self.beams = beams
        self.tiers = tiers
        self.beam_sel = 0
        self.shadow = dict(PLAN_RESET)
        self.tier_masks = {}
        if tiers > 1:
            self.shadow.update(TIER_RESET)
            self.tier_masks = dict(TIER_FIELD_MASK)
        self.tier_max_delay = [0] * TIERS_LIMIT
        self.mask_words = [0] * 8
        self.coef = np.zeros(nchan, dtype=np.int64)
        self.fe = FrontEndConfig()
        self.epoch = 0
        self.status_plan_err = 0
        self.status_cause = 0
        self.max_delay = 0

    def write(self, addr, data, counters):
        """Write with every strobe set; returns the new plan on an accepted APPLY."""
        data &= 0xFFFFFFFF
        if addr in PLAN_FIELD_MASK:
            self.shadow[addr] = data & PLAN_FIELD_MASK[addr]
        elif addr in self.tier_masks:
            self.shadow[addr] = data & self.tier_masks[addr]
        elif REG_MASK_BASE <= addr < REG_MASK_BASE + 32:
            self.mask_words[(addr - REG_MASK_BASE) >> 2] = data
        elif REG_COEF_BASE <= addr < REG_COEF_BASE + 1024:
            channel = (addr - REG_COEF_BASE) >> 2
            if channel < self.nchan:
                self.coef[channel] = data & 0xFFFFFF
        elif addr == REG_FE_GAP:
            self.fe.gap_fill_max = min(GAP_FILL_LIMIT, data & 0xF)
            self.fe.resync_run = max(1, (data >> 8) & 0xF)
        elif addr == REG_FE_PERIOD:
            self.fe.period = data & 0xFFFFFF
        elif addr == REG_FE_TIMEOUT:
            self.fe.timeout = data & 0xFFFFFF
        elif addr == REG_FE_DST_IP:
            self.fe.dst_ip = data
        elif addr == REG_FE_DST_PORT:
            self.fe.dst_port = data & 0xFFFF
        elif addr == REG_BEAM_SEL and self.beams > 1:
            self.beam_sel = data & 3
        elif addr == REG_CTRL:
            if data & CTRL_CNT_CLEAR:
                counters.clear()
            if data & CTRL_APPLY:
                return self.validate(counters)
        return None

    def is_plan_address(self, addr, data):
        """True for a write that BUSY refuses: the shadow plan, COEF, MASK or an APPLY."""
        if addr in PLAN_FIELD_MASK or addr in self.tier_masks:
            return True
        if REG_MASK_BASE <= addr < REG_MASK_BASE + 32 or REG_COEF_BASE <= addr < REG_COEF_BASE + 1024:
            return True
        return addr == REG_CTRL and bool(data & CTRL_APPLY)

    def mask_array(self):
        bits = np.zeros(self.nchan, dtype=bool)
        for channel in range(self.nchan):
            bits[channel] = bool((self.mask_words[channel >> 5] >> (channel & 31)) & 1)
        return bits

    def decode(self):
        reg = self.shadow
        return Plan(
            ndm=reg[REG_PLAN_NDM] & 0x7FF,
            dm0=reg[REG_PLAN_DM0] & 0xFFFF,
            decim=reg[REG_PLAN_DECIM] & 0xF,
            norm_shift=reg[REG_PLAN_NORM] & 0xF,
            norm_gain=(reg[REG_PLAN_NORM] >> 16) & 0xFFFF,
            dead_floor=reg[REG_PLAN_DEAD] & 0xFFFF,
            dead_spectra=(reg[REG_PLAN_DEAD] >> 16) & 0xFFFF,
            sk_log2m=reg[REG_PLAN_SK] & 0xF,
            sk_en=bool((reg[REG_PLAN_SK] >> 8) & 1),
            sk_lo=reg[REG_PLAN_SK_BOUNDS] & 0xFFFF,
            sk_hi=(reg[REG_PLAN_SK_BOUNDS] >> 16) & 0xFFFF,
            zerodm_en=bool(reg[REG_PLAN_RFI] & 1),
            impulse_en=bool((reg[REG_PLAN_RFI] >> 1) & 1),
            impulse_thresh=(reg[REG_PLAN_RFI] >> 8) & 0xFF,
            snr_thr=reg[REG_PLAN_SNR] & 0xFFFF,
            snr_warm=(reg[REG_PLAN_SNR] >> 16) & 0xFF,
            snr_rate=(reg[REG_PLAN_SNR] >> 24) & 0xF,
            snr_floor=reg[REG_PLAN_SNR_FLOOR] & 0xFFFF,
            clus_w=reg[REG_PLAN_CLUS] & 0xFF,
            clus_dmwin=(reg[REG_PLAN_CLUS] >> 16) & 0x3FF,
            span_max=reg[REG_PLAN_SPAN] & 0xFFFF,
            storm_hits=reg[REG_PLAN_STORM] & 0xFFFF,
            storm_batches=(reg[REG_PLAN_STORM] >> 16) & 0xFF,
            mask=self.mask_array(),
            coef=self.coef.copy(),
            tiers=reg[REG_PLAN_TIERS] & 7 if self.tiers > 1 else 1,
        )

    def tier_fields(self, plan):
        """NDM, DM0 and region of every tier the build has, as the shadow plan holds them."""
        reg = self.shadow
        if self.tiers == 1:
            return [TierPlan(plan.ndm, plan.dm0, DEPTH // self.beams)]
        out = [TierPlan(plan.ndm, plan.dm0, reg[REG_TIER_BASE + TIER_REGION])]
        for k in range(1, self.tiers):
            base = REG_TIER_BASE + TIER_STRIDE * k
            out.append(TierPlan(reg[base + TIER_NDM], reg[base + TIER_DM0], reg[base + TIER_REGION]))
        return out

    def validate(self, counters):
        plan = self.decode()
        fields = self.tier_fields(plan)
        planned = fields[: max(1, min(plan.tiers, self.tiers))]
        row = 0
        word = 0
        for own in planned:
            own.max_delay = max_delay(plan.coef, own.dm0, own.ndm)
            own.row_base = row
            own.word_base = word
            row += own.ndm
            word += own.region // LANES
        plan.max_delay = planned[0].max_delay
        self.max_delay = min(0xFFFF, plan.max_delay)
        self.tier_max_delay = [min(0xFFFF, own.max_delay) for own in planned]
        self.tier_max_delay += [0] * (TIERS_LIMIT - len(planned))
        cause = CAUSE_NONE
        if not 1 <= plan.decim <= DECIM_MAX:
            cause = CAUSE_DECIM
        elif not 1 <= plan.tiers <= self.tiers:
            cause = CAUSE_TIERS
        elif any(own.ndm % 16 or not 16 <= own.ndm <= self.ndm_max // self.beams for own in planned):
            cause = CAUSE_NDM
        elif sum(own.ndm for own in planned) > self.ndm_max // self.beams:
            cause = CAUSE_ROWS
        elif any(own.region not in REGION_SIZES for own in planned) or sum(own.region for own in planned) > DEPTH:
            cause = CAUSE_REGION
        elif not 1 <= plan.norm_shift <= 12:
            cause = CAUSE_NORM
        elif not 4 <= plan.sk_log2m <= 8 or plan.sk_lo > plan.sk_hi:
            cause = CAUSE_SK
        elif plan.span_max == 0 or plan.span_max < plan.clus_w or plan.storm_batches == 0:
            cause = CAUSE_WINDOW
        elif not SNR_RATE_MIN <= plan.snr_rate <= SNR_RATE_MAX:
            cause = CAUSE_RATE
        elif any(own.max_delay + DELAY_MARGIN > own.region for own in planned):
            cause = CAUSE_DELAY
        self.status_cause = cause
        self.status_plan_err = int(cause != CAUSE_NONE)
        if cause != CAUSE_NONE:
            counters.add("PLAN_REFUSED")
            return None
        self.epoch ^= 1
        return replace(plan, epoch=self.epoch, tier=planned)

    def read_tier(self, addr):
        """A word of the tier block at TIERS = 4, or None for another address."""
        if self.tiers == 1 or not REG_TIER_BASE <= addr < REG_TIER_BASE + TIER_STRIDE * TIERS_LIMIT:
            return None
        k, offset = divmod(addr - REG_TIER_BASE, TIER_STRIDE)
        if offset == TIER_MAX_DELAY:
            return self.tier_max_delay[k]
        return self.shadow.get(addr, 0)
