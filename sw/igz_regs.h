#ifndef IGZ_REGS_H
#define IGZ_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS (bytes from the block base) */
#define IGZ_ID              0x000u
#define IGZ_BUILD           0x004u
#define IGZ_CTRL            0x008u
#define IGZ_STATUS          0x00Cu
#define IGZ_IRQ_STATUS      0x010u
#define IGZ_IRQ_ENABLE      0x014u
#define IGZ_MAX_DELAY       0x018u

#define IGZ_PLAN_NDM        0x040u
#define IGZ_PLAN_DM0        0x044u
#define IGZ_PLAN_DECIM      0x048u
#define IGZ_PLAN_NORM       0x04Cu
#define IGZ_PLAN_DEAD       0x050u
#define IGZ_PLAN_SK         0x054u
#define IGZ_PLAN_SK_BOUNDS  0x058u
#define IGZ_PLAN_RFI        0x05Cu
#define IGZ_PLAN_SNR        0x060u
#define IGZ_PLAN_SNR_FLOOR  0x064u
#define IGZ_PLAN_CLUS       0x068u
#define IGZ_PLAN_SPAN       0x06Cu
#define IGZ_PLAN_STORM      0x070u
#define IGZ_MASK(k)         (0x080u + 4u * (uint32_t)(k))   /* k = 0..7 */

#define IGZ_FE_GAP          0x0A0u
#define IGZ_FE_PERIOD       0x0A4u
#define IGZ_FE_TIMEOUT      0x0A8u
#define IGZ_FE_DST_IP       0x0ACu
#define IGZ_FE_DST_PORT     0x0B0u

#define IGZ_DEAD(k)         (0x0C0u + 4u * (uint32_t)(k))   /* k = 0..7 */
#define IGZ_SKFLAG(k)       (0x0E0u + 4u * (uint32_t)(k))   /* k = 0..7 */
#define IGZ_CNT(i)          (0x100u + 4u * (uint32_t)(i))   /* i = 0..63 */
#define IGZ_COEF(c)         (0x400u + 4u * (uint32_t)(c))   /* c = 0..255 */

#define IGZ_NUM_MASK_WORDS  8u
#define IGZ_NUM_COUNTERS    64u
#define IGZ_NUM_COEF        256u

/* AXI4-LITE RESPONSES */
#define IGZ_RESP_OKAY       0u
#define IGZ_RESP_SLVERR     2u   /* shadow plan write or APPLY while busy */
#define IGZ_RESP_DECERR     3u   /* address outside the map */

/* ID AND BUILD */
#define IGZ_ID_VALUE            0x49475A46u   /* "IGZF" */
#define IGZ_BUILD_NCHAN_SHIFT   0u
#define IGZ_BUILD_NCHAN_MASK    0x0000FFFFu
#define IGZ_BUILD_NDM_MAX_SHIFT 16u
#define IGZ_BUILD_NDM_MAX_MASK  0xFFFF0000u

/* CTRL (write only, reads zero) */
#define IGZ_CTRL_APPLY      (1u << 0)
#define IGZ_CTRL_CNT_CLEAR  (1u << 1)

/* STATUS */
#define IGZ_STATUS_BUSY         (1u << 0)
#define IGZ_STATUS_PENDING      (1u << 1)
#define IGZ_STATUS_PLAN_ERR     (1u << 2)
#define IGZ_STATUS_ACTIVE       (1u << 3)
#define IGZ_STATUS_CAUSE_SHIFT  4u
#define IGZ_STATUS_CAUSE_MASK   0x000000F0u
#define IGZ_STATUS_EPOCH        (1u << 8)
#define IGZ_STATUS_STORM        (1u << 9)
#define IGZ_STATUS_BLANK        (1u << 10)

/* Causes of a refused plan, in STATUS.CAUSE, checked in the order
   DECIM, TIERS, NDM, ROWS, REGION, NORM, SK, WINDOW, RATE, DELAY */
#define IGZ_CAUSE_NONE      0u
#define IGZ_CAUSE_DELAY     1u
#define IGZ_CAUSE_DECIM     2u
#define IGZ_CAUSE_NDM       3u
#define IGZ_CAUSE_SK        4u
#define IGZ_CAUSE_NORM      5u
#define IGZ_CAUSE_WINDOW    6u
#define IGZ_CAUSE_RATE      7u
#define IGZ_CAUSE_ROWS      8u   /* tiered build: NDM_k of the planned tiers over NDM_MAX */
#define IGZ_CAUSE_REGION    9u   /* tiered build: a region size or the regions' sum */
#define IGZ_CAUSE_TIERS     10u  /* PLAN_TIERS outside 1..TIERS */

/* INTERRUPTS (IRQ_STATUS is write-one-to-clear, IRQ_ENABLE read-write) */
#define IGZ_IRQ_PLAN_APPLIED    (1u << 0)
#define IGZ_IRQ_PLAN_ERROR      (1u << 1)
#define IGZ_IRQ_STORM_START     (1u << 2)
#define IGZ_IRQ_STORM_END       (1u << 3)
#define IGZ_IRQ_CAND_OVERFLOW   (1u << 4)
#define IGZ_IRQ_RESYNC          (1u << 5)
#define IGZ_IRQ_CAND_AVAIL      (1u << 6)
#define IGZ_IRQ_ALL             0x0000007Fu

/* MAX_DELAY */
#define IGZ_MAX_DELAY_MASK      0x0000FFFFu   /* saturates at 0xFFFF */

/* PLAN FIELDS */
#define IGZ_PLAN_NDM_MASK               0x000007FFu
#define IGZ_PLAN_DM0_MASK               0x0000FFFFu
#define IGZ_PLAN_DECIM_MASK             0x0000000Fu

#define IGZ_PLAN_NORM_SHIFT_SHIFT       0u
#define IGZ_PLAN_NORM_SHIFT_MASK        0x0000000Fu
#define IGZ_PLAN_NORM_GAIN_SHIFT        16u           /* unsigned 4.12 */
#define IGZ_PLAN_NORM_GAIN_MASK         0xFFFF0000u

#define IGZ_PLAN_DEAD_FLOOR_SHIFT       0u
#define IGZ_PLAN_DEAD_FLOOR_MASK        0x0000FFFFu
#define IGZ_PLAN_DEAD_SPECTRA_SHIFT     16u
#define IGZ_PLAN_DEAD_SPECTRA_MASK      0xFFFF0000u

#define IGZ_PLAN_SK_LOG2M_SHIFT         0u
#define IGZ_PLAN_SK_LOG2M_MASK          0x0000000Fu
#define IGZ_PLAN_SK_EN                  (1u << 8)

#define IGZ_PLAN_SK_LO_SHIFT            0u            /* unsigned 4.12 */
#define IGZ_PLAN_SK_LO_MASK             0x0000FFFFu
#define IGZ_PLAN_SK_HI_SHIFT            16u           /* unsigned 4.12 */
#define IGZ_PLAN_SK_HI_MASK             0xFFFF0000u

#define IGZ_PLAN_RFI_ZERODM_EN          (1u << 0)
#define IGZ_PLAN_RFI_IMPULSE_EN         (1u << 1)
#define IGZ_PLAN_RFI_IMPULSE_THRESH_SHIFT 8u          /* unsigned 4.4 */
#define IGZ_PLAN_RFI_IMPULSE_THRESH_MASK  0x0000FF00u

#define IGZ_PLAN_SNR_THR_SHIFT          0u            /* unsigned 8.8 */
#define IGZ_PLAN_SNR_THR_MASK           0x0000FFFFu
#define IGZ_PLAN_SNR_WARM_SHIFT         16u           /* batches */
#define IGZ_PLAN_SNR_WARM_MASK          0x00FF0000u
#define IGZ_PLAN_SNR_RATE_SHIFT         24u           /* weight 2^-rate, 6..10 */
#define IGZ_PLAN_SNR_RATE_MASK          0x0F000000u

#define IGZ_PLAN_SNR_FLOOR_MASK         0x0000FFFFu

#define IGZ_PLAN_CLUS_W_SHIFT           0u            /* samples */
#define IGZ_PLAN_CLUS_W_MASK            0x000000FFu
#define IGZ_PLAN_CLUS_DMWIN_SHIFT       16u           /* trials */
#define IGZ_PLAN_CLUS_DMWIN_MASK        0x03FF0000u

#define IGZ_PLAN_SPAN_MAX_MASK          0x0000FFFFu   /* samples */

#define IGZ_PLAN_STORM_HITS_SHIFT       0u
#define IGZ_PLAN_STORM_HITS_MASK        0x0000FFFFu
#define IGZ_PLAN_STORM_BATCHES_SHIFT    16u
#define IGZ_PLAN_STORM_BATCHES_MASK     0x00FF0000u

/* Limits checked on APPLY */
#define IGZ_DECIM_MIN           1u
#define IGZ_DECIM_MAX           8u
#define IGZ_NDM_STEP            16u
#define IGZ_NORM_SHIFT_MIN      1u
#define IGZ_NORM_SHIFT_MAX      12u
#define IGZ_SK_LOG2M_MIN        4u
#define IGZ_SK_LOG2M_MAX        8u
#define IGZ_DELAY_LINE          2048u
#define IGZ_DELAY_MARGIN        8u

/* COEF, unsigned 8.16 samples per DM step */
#define IGZ_COEF_MASK           0x00FFFFFFu
#define IGZ_COEF_FRAC_BITS      16u

/* FRONT-END SETTINGS (act at once) */
#define IGZ_FE_GAP_FILL_MAX_SHIFT   0u    /* values above 8 act as 8 */
#define IGZ_FE_GAP_FILL_MAX_MASK    0x0000000Fu
#define IGZ_FE_RESYNC_RUN_SHIFT     8u    /* 0 acts as 1 */
#define IGZ_FE_RESYNC_RUN_MASK      0x00000F00u
#define IGZ_FE_PERIOD_MASK          0x00FFFFFFu   /* cycles, 0 turns the watchdog off */
#define IGZ_FE_TIMEOUT_MASK         0x00FFFFFFu   /* cycles */
#define IGZ_FE_DST_PORT_MASK        0x0000FFFFu

/* RESET VALUES */
#define IGZ_RESET_PLAN_NDM          0x00000000u
#define IGZ_RESET_PLAN_DM0          0x00000000u
#define IGZ_RESET_PLAN_DECIM        0x00000001u
#define IGZ_RESET_PLAN_NORM         0x30000006u
#define IGZ_RESET_PLAN_DEAD         0x01000000u
#define IGZ_RESET_PLAN_SK           0x00000008u
#define IGZ_RESET_PLAN_SK_BOUNDS    0xFFFF0000u
#define IGZ_RESET_PLAN_RFI          0x00000000u
#define IGZ_RESET_PLAN_SNR          0x06040800u
#define IGZ_RESET_PLAN_SNR_FLOOR    0x00000001u
#define IGZ_RESET_PLAN_CLUS         0x00040008u
#define IGZ_RESET_PLAN_SPAN         0x00000100u
#define IGZ_RESET_PLAN_STORM        0x00040040u
#define IGZ_RESET_FE_GAP            0x00000108u

/* COUNTER INDICES (read at IGZ_CNT(i), 32 bits, saturating) */
enum igz_counter {
    IGZ_CNT_FE_SPECTRA      = 0,
    IGZ_CNT_FE_SHORT        = 1,
    IGZ_CNT_FE_LONG         = 2,
    IGZ_CNT_FE_LATE         = 3,
    IGZ_CNT_FE_GAP_FILL     = 4,
    IGZ_CNT_FE_TIMEOUT_FILL = 5,
    IGZ_CNT_FE_RESYNC       = 6,
    IGZ_CNT_FE_STRAY        = 7,
    IGZ_CNT_PKT_FRAMES      = 8,
    IGZ_CNT_PKT_MAC_ERR     = 9,
    IGZ_CNT_PKT_ETHERTYPE   = 10,
    IGZ_CNT_PKT_IP_HDR      = 11,
    IGZ_CNT_PKT_FRAGMENT    = 12,
    IGZ_CNT_PKT_IP_CSUM     = 13,
    IGZ_CNT_PKT_PROTO       = 14,
    IGZ_CNT_PKT_DST         = 15,
    IGZ_CNT_PKT_LENGTH      = 16,
    IGZ_CNT_PKT_PAYLOAD     = 17,
    IGZ_CNT_PKT_FULL        = 18,
    IGZ_CNT_NORM_SPECTRA    = 20,
    IGZ_CNT_NORM_CLIP       = 21,
    IGZ_CNT_NORM_DEAD       = 22,
    IGZ_CNT_NORM_IDLE_DROP  = 23,
    IGZ_CNT_RFI_SK_FLAG     = 24,
    IGZ_CNT_RFI_IMPULSE     = 25,
    IGZ_CNT_DD_SWEEPS       = 28,
    IGZ_CNT_DD_BUSY         = 29,
    IGZ_CNT_DD_STALL        = 30,
    IGZ_CNT_CYCLES          = 31,
    IGZ_CNT_SNR_HITS        = 32,
    IGZ_CNT_SNR_BLANKED     = 33,
    IGZ_CNT_CL_CLUSTERS     = 36,
    IGZ_CNT_CL_TRIGGERS     = 37,
    IGZ_CNT_CL_RECORDS      = 38,
    IGZ_CNT_CL_TRUNCATED    = 39,
    IGZ_CNT_CL_QUEUE_DROP   = 40,
    IGZ_CNT_CL_FIFO_DROP    = 41,
    IGZ_CNT_CL_STORMS       = 42,
    IGZ_CNT_CL_STORM_HITS   = 43,
    IGZ_CNT_REG_REFUSED     = 44,
    IGZ_CNT_PLAN_APPLIED    = 45,
    IGZ_CNT_PLAN_REFUSED    = 46
};

/* FOUR-BEAM BUILD (BUILD[13:12] = 3); define IGZ_BEAMS as 4 to use it.
   These offsets answer DECERR in the single-beam build. */
#if defined(IGZ_BEAMS) && (IGZ_BEAMS > 1)

#define IGZ_IRQ_BEAM        0x01Cu
#define IGZ_BEAM_SEL        0x020u   /* beam shown in DEAD and SKFLAG */
#define IGZ_BEAM_CNT(b, i)  (0x200u + 0x80u * (uint32_t)(b) + 4u * (uint32_t)(i))

#define IGZ_NUM_BEAMS           4u
#define IGZ_NUM_BEAM_COUNTERS   32u   /* index space per beam, 17 used */

#define IGZ_BUILD_BEAMS_SHIFT   12u   /* BEAMS - 1 */
#define IGZ_BUILD_BEAMS_MASK    0x00003000u
#undef  IGZ_BUILD_NCHAN_MASK          /* NCHAN keeps bits 11:0 beside the beam count */
#define IGZ_BUILD_NCHAN_MASK    0x00000FFFu

/* STATUS.STORM and STATUS.BLANK are the OR of these */
#define IGZ_STATUS_BEAM_STORM_SHIFT 16u
#define IGZ_STATUS_BEAM_STORM_MASK  0x000F0000u
#define IGZ_STATUS_BEAM_BLANK_SHIFT 20u
#define IGZ_STATUS_BEAM_BLANK_MASK  0x00F00000u

/* Beam of the latest event of each per-beam interrupt source; of two
   beams in one cycle the lower is kept */
#define IGZ_IRQ_BEAM_STORM_START_SHIFT      0u
#define IGZ_IRQ_BEAM_STORM_START_MASK       0x00000003u
#define IGZ_IRQ_BEAM_STORM_END_SHIFT        2u
#define IGZ_IRQ_BEAM_STORM_END_MASK         0x0000000Cu
#define IGZ_IRQ_BEAM_CAND_OVERFLOW_SHIFT    4u
#define IGZ_IRQ_BEAM_CAND_OVERFLOW_MASK     0x00000030u
#define IGZ_IRQ_BEAM_RESYNC_SHIFT           6u
#define IGZ_IRQ_BEAM_RESYNC_MASK            0x000000C0u
#define IGZ_IRQ_BEAM_CAND_AVAIL_SHIFT       8u
#define IGZ_IRQ_BEAM_CAND_AVAIL_MASK        0x00000300u

#define IGZ_BEAM_SEL_MASK       0x00000003u

/* Global counters of the four-beam build, zero in the single-beam build */
#define IGZ_CNT_PKT_BEAM        19u   /* payload beam id of 4 or more */
#define IGZ_CNT_FE_SLOT_DROP    26u   /* spectra or payloads dropped, beam's input slots full */

/* Per-beam counter indices, read at IGZ_BEAM_CNT(b, i) */
enum igz_beam_counter {
    IGZ_BCNT_FE_SPECTRA      = 0,
    IGZ_BCNT_FE_SHORT        = 1,
    IGZ_BCNT_FE_LONG         = 2,
    IGZ_BCNT_FE_LATE         = 3,
    IGZ_BCNT_FE_GAP_FILL     = 4,
    IGZ_BCNT_FE_TIMEOUT_FILL = 5,
    IGZ_BCNT_FE_RESYNC       = 6,
    IGZ_BCNT_FE_STRAY        = 7,
    IGZ_BCNT_FE_SLOT_DROP    = 8,
    IGZ_BCNT_CL_CLUSTERS     = 16,
    IGZ_BCNT_CL_TRIGGERS     = 17,
    IGZ_BCNT_CL_RECORDS      = 18,
    IGZ_BCNT_CL_TRUNCATED    = 19,
    IGZ_BCNT_CL_QUEUE_DROP   = 20,
    IGZ_BCNT_CL_FIFO_DROP    = 21,
    IGZ_BCNT_CL_STORMS       = 22,
    IGZ_BCNT_CL_STORM_HITS   = 23
};

/* Candidate record beat 0 carries the beam in bits 62:61 */
#define IGZ_REC0_BEAM_SHIFT     61u
#define IGZ_REC0_BEAM_MASK      0x6000000000000000ull

/* UDP payload header byte 5 selects the beam; an id of 4 or more is
   dropped and counted in IGZ_CNT_PKT_BEAM */
#define IGZ_PAYLOAD_BEAM_ID_BYTE 5u

/* Limits checked on APPLY: NDM up to NDM_MAX / 4, largest delay + 8 up to
   2048 / 4 */
#define IGZ_BEAM_DELAY_LINE     (IGZ_DELAY_LINE / IGZ_NUM_BEAMS)

#endif /* IGZ_BEAMS */

/* TIERED BUILD (BUILD[15:14] = 3); define IGZ_TIERS as 4 to use it.
   These offsets answer DECERR in the builds without tiers. */
#if defined(IGZ_TIERS) && (IGZ_TIERS > 1)

#if defined(IGZ_BEAMS) && (IGZ_BEAMS > 1)
#error "the tiered build has one beam"
#endif

/* Tier 0's trials are IGZ_PLAN_NDM and IGZ_PLAN_DM0, which the two tier
   macros give for k = 0, and 0x804 reads zero.
   NDM_k and DM0_k take the masks of PLAN_NDM and PLAN_DM0. */
#define IGZ_PLAN_TIERS          0x800u
#define IGZ_PLAN_TIER_NDM(k)    ((k) == 0 ? IGZ_PLAN_NDM : 0x800u + 0x10u * (uint32_t)(k))
#define IGZ_PLAN_TIER_DM0(k)    ((k) == 0 ? IGZ_PLAN_DM0 : 0x804u + 0x10u * (uint32_t)(k))   /* tier's DM steps */
#define IGZ_PLAN_REGION(k)      (0x808u + 0x10u * (uint32_t)(k))   /* k = 0..3, samples */
#define IGZ_TIER_MAX_DELAY(k)   (0x80Cu + 0x10u * (uint32_t)(k))   /* k = 0..3, read only */

#define IGZ_NUM_TIERS           4u
#define IGZ_PLAN_TIERS_MASK     0x00000007u
#define IGZ_PLAN_REGION_MASK    0x00000FFFu
#define IGZ_TIER_MAX_DELAY_MASK 0x0000FFFFu   /* saturates, zero for tiers at or above PLAN_TIERS */

#define IGZ_RESET_PLAN_TIERS    0x00000001u
#define IGZ_RESET_PLAN_REGION_0 0x00000800u

#define IGZ_BUILD_TIERS_SHIFT   14u   /* TIERS - 1 */
#define IGZ_BUILD_TIERS_MASK    0x0000C000u
#undef  IGZ_BUILD_NCHAN_MASK          /* NCHAN keeps bits 11:0 beside the tier count */
#define IGZ_BUILD_NCHAN_MASK    0x00000FFFu

/* Blanking of each tier; STATUS.BLANK is their OR */
#define IGZ_STATUS_TIER_BLANK_SHIFT 20u
#define IGZ_STATUS_TIER_BLANK_MASK  0x00F00000u

/* Limits checked on APPLY: regions of 256 to 2048 samples and a power of two,
   at most 2048 in all, NDM_k at most NDM_MAX in all, and each tier's largest
   delay + 8 within its region */
#define IGZ_REGION_MIN          256u

/* No plan reaches past (1024 - 8) x 8 = 8128 decimated samples. Regions of
   256, 256, 512 and 1024, trials 160, 80, 240 and 480, DM0 of 0, 80, 80 and
   160 and a largest COEF of 102220 give largest delays of 248, 248, 498 and
   997 tier samples, so tier 3 reaches 7976 decimated samples. */

/* A switch with more than one tier in the old or the new plan comes at a
   multiple of 4 x 2^(T-1) decimated samples, T the larger tier count. */

/* Candidate record. Beat 0 carries the best member's tier, and its DM index
   and width are that tier's trial and samples. The trigger comes within
   W + 8 sample periods (2^k decimated periods) of the tier the cluster
   waits on. The lowest and highest positions of beat 1 are one-tier
   trials, 2^k (DM0_k + d) - DM0_0, clipped to 0..8191, each split into
   bits 9:0 and 12:10. */
#define IGZ_REC0_TIER_SHIFT         61u
#define IGZ_REC0_TIER_MASK          0x6000000000000000ull
#define IGZ_REC1_LOW_POS_SHIFT      40u   /* bits 9:0 */
#define IGZ_REC1_LOW_POS_MASK       0x0003FF0000000000ull
#define IGZ_REC1_LOW_POS_TOP_SHIFT  37u   /* bits 12:10 */
#define IGZ_REC1_LOW_POS_TOP_MASK   0x000000E000000000ull
#define IGZ_REC1_HIGH_POS_SHIFT     50u   /* bits 9:0 */
#define IGZ_REC1_HIGH_POS_MASK      0x0FFC000000000000ull
#define IGZ_REC1_HIGH_POS_TOP_SHIFT 60u   /* bits 12:10 */
#define IGZ_REC1_HIGH_POS_TOP_MASK  0x7000000000000000ull

static inline uint32_t igz_rec_tier(uint64_t beat0)
{
    return (uint32_t)((beat0 & IGZ_REC0_TIER_MASK) >> IGZ_REC0_TIER_SHIFT);
}

static inline uint32_t igz_rec_low_position(uint64_t beat1)
{
    uint64_t top = (beat1 & IGZ_REC1_LOW_POS_TOP_MASK) >> IGZ_REC1_LOW_POS_TOP_SHIFT;
    return (uint32_t)(((beat1 & IGZ_REC1_LOW_POS_MASK) >> IGZ_REC1_LOW_POS_SHIFT) | (top << 10));
}

static inline uint32_t igz_rec_high_position(uint64_t beat1)
{
    uint64_t top = (beat1 & IGZ_REC1_HIGH_POS_TOP_MASK) >> IGZ_REC1_HIGH_POS_TOP_SHIFT;
    return (uint32_t)(((beat1 & IGZ_REC1_HIGH_POS_MASK) >> IGZ_REC1_HIGH_POS_SHIFT) | (top << 10));
}

/* First trial of tier k that continues tier k - 1 without a gap in position.
   The host sets it; the block neither needs nor checks it. */
static inline uint32_t igz_tier_next_dm0(uint32_t dm0_below, uint32_t ndm_below)
{
    return (dm0_below + ndm_below) / 2u;
}

#endif /* IGZ_TIERS */

/* HELPERS */
#define IGZ_FIELD_GET(reg, name)  (((reg) & name##_MASK) >> name##_SHIFT)
#define IGZ_FIELD_PREP(name, val) (((uint32_t)(val) << name##_SHIFT) & name##_MASK)

/* Largest delay of a plan as validation forms it, for a host-side check. In
   the tiered build it gives tier k's from DM0_k and NDM_k, in its samples. */
static inline uint32_t igz_largest_delay(uint32_t coef_max, uint32_t dm0, uint32_t ndm)
{
    uint64_t last = (dm0 + ndm == 0u) ? 0u : (uint64_t)dm0 + ndm - 1u;
    return (uint32_t)(((uint64_t)coef_max * last + (1u << 15)) >> IGZ_COEF_FRAC_BITS);
}

/* Largest FE_TIMEOUT that keeps the trigger latency bound, (DECIM + 1) x
   FE_PERIOD with DECIM of the plan, at one beam and at four. The block does
   not check it. The result is clipped to the field. */
static inline uint32_t igz_fe_timeout_max(uint32_t decim, uint32_t fe_period)
{
    uint64_t limit = ((uint64_t)decim + 1u) * (fe_period & IGZ_FE_PERIOD_MASK);
    return (limit > IGZ_FE_TIMEOUT_MASK) ? IGZ_FE_TIMEOUT_MASK : (uint32_t)limit;
}

#endif /* IGZ_REGS_H */
