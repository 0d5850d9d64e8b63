// Types, formats, register map and unit interfaces shared by every Iguazu-FRB unit.
package igz_pkg;

  // Build sets, payload constants and register offsets serve the bench, the
  // header and the packet variant, so one build never reads all of them.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // FIXED GEOMETRY
  // ==========================================================================
  localparam int unsigned NCHAN_LIMIT = 256;  // widest build
  localparam int unsigned NDM_LIMIT = 1024;
  localparam int unsigned CHAN_PER_BANK = 16;
  localparam int unsigned DEPTH = 2048;  // samples per channel delay line
  localparam int unsigned SAMP_PER_WORD = 4;
  localparam int unsigned WORDS = DEPTH / SAMP_PER_WORD;  // 512 words per channel
  localparam int unsigned ROUNDS = 16;
  localparam int unsigned LANES = 4;
  localparam int unsigned WIDTHS = 5;
  localparam int unsigned DM_PER_GROUP = 16;
  localparam int unsigned DELAY_MARGIN = 8;  // largest delay + 8 <= DEPTH
  localparam int unsigned DECIM_MAX = 8;
  localparam int unsigned GAP_FILL_LIMIT = 8;
  localparam int unsigned CLUS_ENTRIES = 16;
  localparam int unsigned RELEASE_ENTRIES = 16;
  localparam int unsigned CAND_FIFO_DEPTH = 32;
  localparam int unsigned BEAMS_LIMIT = 4;
  localparam int unsigned INPUT_SLOTS = 2;  // stream spectrum slots per beam at BEAMS > 1
  localparam int unsigned STAGE_SLOTS = 4;  // dbuf staging slots (batches) per beam or tier
  localparam int unsigned TIERS_LIMIT = 4;  // tiered build, one beam only
  localparam int unsigned REGION_MIN = 256;  // smallest delay-line region of a tier, samples

  // Parameter sets of the three builds
  localparam int unsigned FULL_NCHAN = 256;
  localparam int unsigned FULL_NDM = 1024;
  localparam int unsigned LAYOUT_NCHAN = 64;
  localparam int unsigned LAYOUT_NDM = 256;
  localparam int unsigned TEST_NCHAN = 32;
  localparam int unsigned TEST_NDM = 64;
  localparam int unsigned TEST4_NDM = 128;  // full4 and layout4 keep the single-beam sizes

  // ==========================================================================
  // NUMBER FORMATS
  // ==========================================================================
  localparam int unsigned COUNT_W = 48;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned CHAN_W = 8;
  localparam int unsigned DM_W = 10;
  localparam int unsigned NDM_W = 11;
  localparam int unsigned DELAY_W = 11;
  localparam int unsigned DELAY_SAT_W = 16;  // largest delay of a tier, saturating
  localparam logic [DELAY_SAT_W-1:0] DELAY_SAT_MAX = '1;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned ROUND_W = 4;
  localparam int unsigned POWER_W = 8;
  localparam int unsigned DPOWER_W = 11;
  localparam int unsigned Q_W = 4;
  localparam int unsigned DD_W = 12;
  localparam int unsigned BOX_W = 16;
  localparam int unsigned SNR_W = 16;
  localparam int unsigned COEF_W = 24;
  localparam int unsigned COEF_FRAC = 16;
  localparam int unsigned ACC_W = 28;
  localparam int unsigned DM0_W = 16;
  localparam int unsigned WIDTH_CODE_W = 3;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned BEAM_W = 2;
  localparam int unsigned TIER_W = 2;
  localparam int unsigned TIERS_W = 3;  // tier count 1..4
  localparam int unsigned TIER_REGION_W = 12;  // region size in samples, 256..2048
  localparam int unsigned TRIAL_POS_W = 21;  // signed one-tier trial position
  localparam int unsigned REC_DM_W = 13;  // DM range of a record in one-tier trials
  localparam logic [TRIAL_POS_W-1:0] POS_ZERO = TRIAL_POS_W'(1 << (TRIAL_POS_W - 1));  // offset binary

  typedef logic [BEAM_W-1:0] beam_t;  // zero at BEAMS = 1
  typedef logic [TIER_W-1:0] tier_t;  // zero at TIERS = 1
  typedef logic [COUNT_W-1:0] count_t;  // source numbering of input spectra
  typedef logic [TIME_W-1:0] time_t;  // decimated sample time, compared by signed difference
  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [DM_W-1:0] dm_t;
  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ROUND_W-1:0] round_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [DPOWER_W-1:0] dpower_t;
  typedef logic signed [Q_W-1:0] q_t;
  typedef logic signed [DD_W-1:0] dd_t;
  typedef logic signed [BOX_W-1:0] box_t;
  typedef logic [SNR_W-1:0] snr_t;  // unsigned 8.8, saturating
  typedef logic [COEF_W-1:0] coef_t;  // unsigned 8.16 samples per DM step
  typedef logic [ACC_W-1:0] acc_t;  // unsigned 12.16
  typedef logic [WIDTH_CODE_W-1:0] width_t;  // 0..4 for 1, 2, 4, 8, 16 samples

  // ==========================================================================
  // PLAN AND FRONT-END SETTINGS
  // ==========================================================================
  // Plan of one tier. Tier 0's ndm and dm0 are those of the plan, and the
  // fields formed by validation lay the tiers out in tier order.
  typedef struct packed {
    logic [NDM_W-1:0]    ndm;        // trials of the tier
    logic [DM0_W-1:0]    dm0;        // first trial, in DM steps of the tier
    logic [TIER_REGION_W-1:0] region;     // delay-line region, samples
    logic [DELAY_W-1:0]  max_delay;  // largest delay in tier samples, formed by validation
    logic [NDM_W-1:0]    row_base;   // first box and snr row, formed by validation
    logic [WORD_W-1:0]   word_base;  // first delay-line word, formed by validation
  } tier_plan_t;

  // Shadow plan as held by the registers. Units copy the fields they use when
  // the first data of a new epoch reaches them; the shadow is frozen until
  // the last unit has switched.
  typedef struct packed {
    logic [NDM_W-1:0]   ndm;             // 16..NDM_MAX, multiple of 16
    logic [DM0_W-1:0]   dm0;
    logic [3:0]         decim;           // 1..8
    logic [3:0]         norm_shift;      // running statistics weight 2^-norm_shift
    logic [15:0]        norm_gain;       // requantization scale, unsigned 4.12
    logic [15:0]        dead_floor;      // variance floor, integer power^2 units
    logic [15:0]        dead_spectra;    // decimated spectra under the floor
    logic [3:0]         sk_log2m;        // SK block of 2^sk_log2m spectra, 4..8
    logic               sk_en;
    logic [15:0]        sk_lo;           // unsigned 4.12
    logic [15:0]        sk_hi;           // unsigned 4.12
    logic               zerodm_en;
    logic               impulse_en;
    logic [7:0]         impulse_thresh;  // unsigned 4.4, sample units
    logic [15:0]        snr_thr;         // unsigned 8.8 sigma
    logic [7:0]         snr_warm;        // batches
    logic [15:0]        snr_floor;       // deviation floor, boxcar units
    logic [3:0]         snr_rate;        // noise estimate weight settles at 2^-snr_rate, 6..10
    logic [7:0]         clus_w;          // samples
    logic [DM_W-1:0]    clus_dmwin;      // DM steps
    logic [15:0]        span_max;        // samples
    logic [15:0]        storm_hits;      // hits per batch
    logic [7:0]         storm_batches;
    logic [DELAY_W-1:0] max_delay;       // largest delay, formed by validation
    logic [TIERS_W-1:0] tiers;           // PLAN_TIERS, one at TIERS = 1
    tier_plan_t [TIERS_LIMIT-1:0] tier;  // tiers at or above PLAN_TIERS are zero
  } plan_t;

  // Front-end settings act at once and are not part of the plan.
  typedef struct packed {
    logic [3:0]  gap_fill_max;  // 0..8
    logic [3:0]  resync_run;    // confirming run for a resynchronization, 1..15
    logic [23:0] period;        // nominal input spectrum period, cycles
    logic [23:0] timeout;       // grace after the due time, cycles
    logic [31:0] dst_ip;
    logic [15:0] dst_port;
  } fe_cfg_t;

  localparam int unsigned FILL_RUN_W = 13;  // timeout fills in a row, saturating

  // Hold-timeout settings of the packet windows, registered once for all beams
  localparam int unsigned HOLD_TIMER_W = 25;
  localparam int unsigned HOLD_GAP_W = 4;
  localparam int unsigned HOLD_RUN_LEN_W = 5;

  typedef struct packed {
    logic [HOLD_TIMER_W-1:0]   top;               // FE_PERIOD + FE_TIMEOUT
    logic [HOLD_TIMER_W-1:0]   top_less;          // FE_PERIOD + FE_TIMEOUT - 1
    logic [HOLD_TIMER_W-1:0]   period_less;       // FE_PERIOD - 1
    logic                      top_zero;
    logic                      top_less_zero;
    logic                      period_less_zero;
    logic                      on;                // FE_PERIOD nonzero, in step with the sums
    logic                      was_on;            // the same, a cycle later
    logic [HOLD_GAP_W-1:0]     gap_max;           // GAP_FILL_MAX within the window's limit
    logic [HOLD_RUN_LEN_W-1:0] run_needed;        // RESYNC_RUN, zero read as one
  } prx_cfg_t;

  // ==========================================================================
  // UNIT INTERFACES
  // ==========================================================================
  // Front end to norm, one channel per transfer, or at BEAMS > 1 a pair of
  // channels (2k in power, 2k+1 in power_hi)
  typedef struct packed {
    power_t power;
    power_t power_hi;  // zero at BEAMS = 1
    logic   first;   // channel 0 (pair 0)
    logic   last;    // channel NCHAN-1 (last pair)
    logic   fill;    // made by the front end, powers are zero
    logic   resync;  // first spectrum after a resynchronization
    beam_t  beam;
    count_t count;
  } spec_t;

  // Norm to rfi and rfi to dbuf, one channel per transfer
  typedef struct packed {
    q_t      q;
    dpower_t power;    // decimated power, for the SK estimator
    logic    first;
    logic    last;
    logic    fill;     // any input spectrum of the sample was a fill
    logic    restart;  // statistics restarted, search must blank
    logic    epoch;    // plan epoch
    beam_t   beam;
    tier_t   tier;     // set by time-scrunching, zero before it
    count_t  count;    // first input spectrum, of the last decimated sample in a tier sample
    time_t   t;        // sample time in samples of the tier, t[1:0] is the lane in its batch
  } samp_t;

  // Fields of one norm sample, held in a tag slot while its channels are in flight
  typedef struct packed {
    count_t      count;
    time_t       t;
    logic        epoch;
    logic        restart;
    logic        fill;
    logic        init;        // first non-fill sample after a restart
    logic        warm;        // a variance exists, q is computed
    logic [3:0]  shift;
    logic [15:0] gain;
    logic [15:0] floor;
    logic        any_count;   // DEAD_SPECTRA is zero
    logic [15:0] spectra_m1;  // DEAD_SPECTRA - 1
    beam_t       beam;
  } norm_tag_t;

  // Tags of a batch of four samples, staged with it in dbuf
  typedef struct packed {
    beam_t                        beam;
    tier_t                        tier;
    time_t                        t;        // time of lane 0 in tier samples, a multiple of 4
    logic [LANES-1:0][COUNT_W-1:0] count;
    logic [LANES-1:0]             fill;
    logic                         epoch;
    logic                         restart;  // any sample of the batch restarted
  } tags_t;

  // Sideband of one read cycle of a sweep, carried with the windows
  typedef struct packed {
    dm_t    dm;
    round_t round;
    logic   first_dm;  // first trial of the sweep
    logic   last_dm;   // last trial of the sweep
  } side_t;

  // Dedispersed samples of one trial, from sum to box
  typedef struct packed {
    dm_t                        dm;
    logic                       first_dm;
    logic                       last_dm;
    logic [LANES-1:0][DD_W-1:0] sample;  // signed, lane 0 oldest
    tags_t                      tags;
  } dd_beat_t;

  // Boxcars of one trial, from box to snr
  typedef struct packed {
    dm_t                                    dm;
    logic                                   first_dm;
    logic                                   last_dm;
    logic [LANES-1:0][WIDTHS-1:0][BOX_W-1:0] boxcar;  // signed, [lane][width code]
    tags_t                                  tags;
  } box_beat_t;

  // Hit from snr to clus
  typedef struct packed {
    beam_t  beam;
    tier_t  tier;
    time_t  t;  // in samples of the tier
    count_t count;
    dm_t    dm;
    width_t width;
    snr_t   snr;
    logic   fill;
    logic   epoch;
  } hit_t;

  // Batch boundary event from snr to clus, sent before the first and after
  // the last hit of each sweep
  typedef struct packed {
    logic  last;     // 0 at sweep start, 1 at sweep end
    logic  blanked;  // the search of this batch is blanked
    tags_t tags;
  } batch_ev_t;

  // ==========================================================================
  // CANDIDATE RECORD
  // ==========================================================================
  typedef struct packed {
    logic epoch;
    logic fill;
    logic overflow;
    logic truncated;
    logic storm;
  } rec_flags_t;

  // The high position bits are the top fields, so a one-tier FIFO leaves them out
  localparam int unsigned REC_TOP_W = REC_DM_W - DM_W;

  typedef struct packed {
    logic [REC_TOP_W-1:0] dm_lo_top;  // lowest position bits 12:10, TIERS > 1 only
    logic [REC_TOP_W-1:0] dm_hi_top;  // highest position bits 12:10, TIERS > 1 only
    beam_t      beam;   // or the best member's tier at TIERS > 1
    count_t     count;  // best member, or storm start
    dm_t        dm;
    width_t     width;
    snr_t       snr;
    logic [15:0] size;  // members, or storm length in batches
    dm_t        dm_lo;
    dm_t        dm_hi;
    rec_flags_t flags;
  } rec_t;

  localparam int unsigned REC_BEATS = 2;

  // Each beat takes only its own fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [63:0] rec_beat0(rec_t rec);
    rec_beat0 = {1'b0, rec.beam, rec.width, rec.dm, rec.count};
  endfunction

  function automatic logic [63:0] rec_beat1(rec_t rec);
    rec_beat1 = {
      1'b0, rec.dm_hi_top, rec.dm_hi, rec.dm_lo, rec.dm_lo_top, rec.flags, rec.size, rec.snr
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // REGISTER MAP (byte addresses)
  // ==========================================================================
  localparam int unsigned ADDR_W = 12;
  typedef logic [ADDR_W-1:0] addr_t;

  localparam addr_t REG_ID = 12'h000;
  localparam addr_t REG_BUILD = 12'h004;
  localparam addr_t REG_CTRL = 12'h008;
  localparam addr_t REG_STATUS = 12'h00C;
  localparam addr_t REG_IRQ_STATUS = 12'h010;
  localparam addr_t REG_IRQ_ENABLE = 12'h014;
  localparam addr_t REG_MAX_DELAY = 12'h018;
  localparam addr_t REG_IRQ_BEAM = 12'h01C;  // BEAMS > 1 only
  localparam addr_t REG_BEAM_SEL = 12'h020;  // BEAMS > 1 only

  localparam addr_t REG_PLAN_NDM = 12'h040;
  localparam addr_t REG_PLAN_DM0 = 12'h044;
  localparam addr_t REG_PLAN_DECIM = 12'h048;
  localparam addr_t REG_PLAN_NORM = 12'h04C;
  localparam addr_t REG_PLAN_DEAD = 12'h050;
  localparam addr_t REG_PLAN_SK = 12'h054;
  localparam addr_t REG_PLAN_SK_BOUNDS = 12'h058;
  localparam addr_t REG_PLAN_RFI = 12'h05C;
  localparam addr_t REG_PLAN_SNR = 12'h060;
  localparam addr_t REG_PLAN_SNR_FLOOR = 12'h064;
  localparam addr_t REG_PLAN_CLUS = 12'h068;
  localparam addr_t REG_PLAN_SPAN = 12'h06C;
  localparam addr_t REG_PLAN_STORM = 12'h070;
  localparam addr_t REG_MASK_BASE = 12'h080;  // 8 words, bit c masks channel c

  localparam addr_t REG_FE_GAP = 12'h0A0;
  localparam addr_t REG_FE_PERIOD = 12'h0A4;
  localparam addr_t REG_FE_TIMEOUT = 12'h0A8;
  localparam addr_t REG_FE_DST_IP = 12'h0AC;
  localparam addr_t REG_FE_DST_PORT = 12'h0B0;

  localparam addr_t REG_DEAD_BASE = 12'h0C0;  // 8 words, read only
  localparam addr_t REG_SKFLAG_BASE = 12'h0E0;  // 8 words, read only
  localparam addr_t REG_CNT_BASE = 12'h100;  // 64 counters, read only
  localparam addr_t REG_BEAM_CNT_BASE = 12'h200;  // 32 counters per beam, BEAMS > 1 only
  localparam int unsigned BEAM_CNT_STRIDE = 128;
  localparam addr_t REG_COEF_BASE = 12'h400;  // 256 words

  // Tier plan, TIERS > 1 only. Tier k's words sit at REG_TIER_BASE + TIER_STRIDE k;
  // tier 0's NDM and DM0 are PLAN_NDM and PLAN_DM0, so its first word is PLAN_TIERS.
  localparam addr_t REG_TIER_BASE = 12'h800;
  localparam addr_t REG_PLAN_TIERS = 12'h800;
  localparam int unsigned TIER_STRIDE = 16;
  localparam int unsigned TIER_NDM = 0;
  localparam int unsigned TIER_DM0 = 4;
  localparam int unsigned TIER_REGION = 8;
  localparam int unsigned TIER_MAX_DELAY = 12;  // read only
  localparam int unsigned TIER_WORD_W = $clog2(TIER_STRIDE);

  // Low address bits of a word in the tier block
  typedef struct packed {
    tier_t                  tier;
    logic [TIER_WORD_W-1:0] word;  // TIER_NDM to TIER_MAX_DELAY
  } tier_offset_t;

  localparam int unsigned TIER_OFFSET_W = $bits(tier_offset_t);

  localparam logic [31:0] ID_VALUE = 32'h4947_5A46;  // "IGZF"

  // CTRL
  localparam int unsigned CTRL_APPLY = 0;
  localparam int unsigned CTRL_CNT_CLEAR = 1;

  // STATUS
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_PENDING = 1;
  localparam int unsigned STATUS_PLAN_ERR = 2;
  localparam int unsigned STATUS_ACTIVE = 3;
  localparam int unsigned STATUS_CAUSE_LSB = 4;  // 4-bit cause
  localparam int unsigned STATUS_EPOCH = 8;
  localparam int unsigned STATUS_STORM = 9;
  localparam int unsigned STATUS_BLANK = 10;
  localparam int unsigned STATUS_BEAM_STORM_LSB = 16;  // BEAMS > 1 only, bit per beam
  localparam int unsigned STATUS_BEAM_BLANK_LSB = 20;  // BEAMS > 1 only, bit per beam
  localparam int unsigned STATUS_TIER_BLANK_LSB = 20;  // TIERS > 1 only, bit per tier

  // BUILD
  localparam int unsigned BUILD_BEAMS_LSB = 12;  // BEAMS - 1, two bits
  localparam int unsigned BUILD_TIERS_LSB = 14;  // TIERS - 1, two bits

  // IRQ_BEAM, beam of the latest event of each per-beam source
  localparam int unsigned IRQ_BEAM_STORM_START = 0;
  localparam int unsigned IRQ_BEAM_STORM_END = 2;
  localparam int unsigned IRQ_BEAM_CAND_OVERFLOW = 4;
  localparam int unsigned IRQ_BEAM_RESYNC = 6;
  localparam int unsigned IRQ_BEAM_CAND_AVAIL = 8;

  typedef enum logic [3:0] {
    CAUSE_NONE   = 4'd0,
    CAUSE_DELAY  = 4'd1,  // largest delay + 8 > 2048 / BEAMS
    CAUSE_DECIM  = 4'd2,  // DECIM outside 1..8
    CAUSE_NDM    = 4'd3,  // NDM not a multiple of 16 in 16..NDM_MAX / BEAMS
    CAUSE_SK     = 4'd4,  // SK block outside 16..256 or SK_LO > SK_HI
    CAUSE_NORM   = 4'd5,  // NORM_SHIFT outside 1..12
    CAUSE_WINDOW = 4'd6,  // W, DMWIN, SPAN_MAX or storm limits out of range
    CAUSE_RATE   = 4'd7,  // SNR_RATE outside 6..10
    CAUSE_ROWS   = 4'd8,  // NDM_k sum above NDM_MAX
    CAUSE_REGION = 4'd9,  // REGION_k not a power of two in 256..2048, or sum above 2048
    CAUSE_TIERS  = 4'd10  // PLAN_TIERS outside 1..TIERS
  } cause_e;

  // Interrupt sources
  typedef enum int unsigned {
    IRQ_PLAN_APPLIED  = 0,
    IRQ_PLAN_ERROR    = 1,
    IRQ_STORM_START   = 2,
    IRQ_STORM_END     = 3,
    IRQ_CAND_OVERFLOW = 4,
    IRQ_RESYNC        = 5,
    IRQ_CAND_AVAIL    = 6
  } irq_e;
  localparam int unsigned NIRQ = 7;

  // ==========================================================================
  // COUNTERS (index i sits at REG_CNT_BASE + 4 i)
  // ==========================================================================
  typedef enum int unsigned {
    CNT_FE_SPECTRA      = 0,   // spectra accepted in sequence
    CNT_FE_SHORT        = 1,
    CNT_FE_LONG         = 2,
    CNT_FE_LATE         = 3,   // out of sequence, late or duplicate
    CNT_FE_GAP_FILL     = 4,
    CNT_FE_TIMEOUT_FILL = 5,
    CNT_FE_RESYNC       = 6,
    CNT_FE_STRAY        = 7,   // resynchronization candidates dropped
    CNT_PKT_FRAMES      = 8,
    CNT_PKT_MAC_ERR     = 9,
    CNT_PKT_ETHERTYPE   = 10,
    CNT_PKT_IP_HDR      = 11,
    CNT_PKT_FRAGMENT    = 12,
    CNT_PKT_IP_CSUM     = 13,
    CNT_PKT_PROTO       = 14,
    CNT_PKT_DST         = 15,
    CNT_PKT_LENGTH      = 16,
    CNT_PKT_PAYLOAD     = 17,
    CNT_PKT_FULL        = 18,
    CNT_PKT_BEAM        = 19,  // beam id of BEAMS or more
    CNT_NORM_SPECTRA    = 20,  // decimated spectra sent on
    CNT_NORM_CLIP       = 21,
    CNT_NORM_DEAD       = 22,  // channels newly marked dead
    CNT_NORM_IDLE_DROP  = 23,  // spectra discarded before the first plan
    CNT_RFI_SK_FLAG     = 24,  // channel blocks flagged by SK
    CNT_RFI_IMPULSE     = 25,  // spectra blanked as impulses
    CNT_FE_SLOT_DROP    = 26,  // BEAMS > 1: spectra or payloads dropped, beam's input slots full
    CNT_DD_SWEEPS       = 28,
    CNT_DD_BUSY         = 29,  // cycles with the engines in a sweep
    CNT_DD_STALL        = 30,  // cycles rfi waited on full staging
    CNT_CYCLES          = 31,
    CNT_SNR_HITS        = 32,
    CNT_SNR_BLANKED     = 33,  // batches searched while blanked
    CNT_CL_CLUSTERS     = 36,
    CNT_CL_TRIGGERS     = 37,
    CNT_CL_RECORDS      = 38,
    CNT_CL_TRUNCATED    = 39,
    CNT_CL_QUEUE_DROP   = 40,
    CNT_CL_FIFO_DROP    = 41,
    CNT_CL_STORMS       = 42,
    CNT_CL_STORM_HITS   = 43,  // hits dropped during storms
    CNT_REG_REFUSED     = 44,  // writes refused while BUSY
    CNT_PLAN_APPLIED    = 45,
    CNT_PLAN_REFUSED    = 46
  } cnt_e;
  localparam int unsigned NCNT = 64;

  // Counters of one beam at BEAMS > 1 (index i of beam b sits at
  // REG_BEAM_CNT_BASE + BEAM_CNT_STRIDE b + 4 i)
  typedef enum int unsigned {
    BCNT_FE_SPECTRA      = 0,
    BCNT_FE_SHORT        = 1,
    BCNT_FE_LONG         = 2,
    BCNT_FE_LATE         = 3,
    BCNT_FE_GAP_FILL     = 4,
    BCNT_FE_TIMEOUT_FILL = 5,
    BCNT_FE_RESYNC       = 6,
    BCNT_FE_STRAY        = 7,
    BCNT_FE_SLOT_DROP    = 8,
    BCNT_CL_CLUSTERS     = 16,
    BCNT_CL_TRIGGERS     = 17,
    BCNT_CL_RECORDS      = 18,
    BCNT_CL_TRUNCATED    = 19,
    BCNT_CL_QUEUE_DROP   = 20,
    BCNT_CL_FIFO_DROP    = 21,
    BCNT_CL_STORMS       = 22,
    BCNT_CL_STORM_HITS   = 23
  } bcnt_e;
  localparam int unsigned NBCNT = 32;

  // Counter events of each unit, one pulse per event
  typedef struct packed {
    logic spectra;
    logic short_spec;
    logic long_spec;
    logic late;
    logic gap_fill;
    logic timeout_fill;
    logic resync;
    logic stray;
    logic slot_drop;  // BEAMS > 1: the beam's input slots were full
  } fe_ev_t;

  typedef struct packed {
    logic frames;
    logic mac_err;
    logic ethertype;
    logic ip_hdr;
    logic fragment;
    logic ip_csum;
    logic proto;
    logic dst;
    logic length;
    logic payload;
    logic full;
    logic beam_id;  // beam id of BEAMS or more
  } pkt_ev_t;

  typedef struct packed {
    logic spectra;
    logic clip;
    logic dead;
    logic idle_drop;
  } norm_ev_t;

  typedef struct packed {
    logic sk_flag;
    logic impulse;
  } rfi_ev_t;

  typedef struct packed {
    logic sweep;
    logic busy;
    logic stall;
  } dd_ev_t;

  typedef struct packed {
    logic hit;
    logic blanked;
  } snr_ev_t;

  typedef struct packed {
    logic cluster;
    logic trigger;
    logic record;
    logic truncated;
    logic queue_drop;
    logic fifo_drop;
    logic storm;
    logic storm_hit;
    logic storm_start;
    logic storm_end;
    logic cand_avail;
  } clus_ev_t;

  // ==========================================================================
  // UDP PAYLOAD
  // ==========================================================================
  localparam logic [31:0] PAYLOAD_MAGIC = 32'h4947_5A50;  // "IGZP"
  localparam logic [7:0] PAYLOAD_VERSION = 8'd1;
  localparam int unsigned PAYLOAD_HDR_BYTES = 16;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // Sample time a is before b, safe across the wrap
  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    time_before = diff[TIME_W-1];
  endfunction

  function automatic int unsigned width_samples(width_t code);
    width_samples = 1 << code;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // SEQUENCE NUMBER ARITHMETIC
  // ==========================================================================
  // Wide increments take their carries from flags of all-ones groups of
  // LOW_W bits, which the caller registers a cycle ahead. Synthesis turns a
  // plain 48-bit increment into a ripple chain that misses the clock.
  /* verilator lint_off DECLFILENAME */  // a class of functions in the package
  virtual class seq_ops #(
      parameter int unsigned W = COUNT_W,
      parameter int unsigned LOW_W = 8
  );
    localparam int unsigned GROUPS = (W + LOW_W - 1) / LOW_W;

    static function automatic logic [GROUPS-1:0] group_ones(logic [W-1:0] value);
      group_ones = '1;
      for (int unsigned i = 0; i < W; i++) begin
        if (value[i] == 1'b0) group_ones[i/LOW_W] = 1'b0;
      end
    endfunction

    static function automatic logic [W-1:0] increment(logic [W-1:0] value, logic [GROUPS-1:0] ones);
      logic carry;
      for (int unsigned i = 0; i < W; i++) begin
        carry = 1'b1;
        for (int unsigned group = 0; group < i / LOW_W; group++) begin
          carry = carry & ones[group];
        end
        for (int unsigned j = (i / LOW_W) * LOW_W; j < i; j++) begin
          carry = carry & value[j];
        end
        increment[i] = value[i] ^ carry;
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
