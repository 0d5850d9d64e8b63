// Noise statistics, threshold, S/N and best-width hits per trial DM.
module igz_snr
  import igz_pkg::*;
#(
    parameter int unsigned NDM_MAX = 1024
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_box_valid,
    input  box_beat_t i_box,
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t     i_plan,         // only the S/N fields and max_delay are used
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_ready,
    output logic      o_hit_valid,
    output hit_t      o_hit,
    output logic      o_batch_valid,
    output batch_ev_t o_batch,
    output logic      o_blank,
    output snr_ev_t   o_ev
);

  // ==========================================================================
  // PARAMETERS AND TYPES
  // ==========================================================================
  localparam int unsigned NGROUP = NDM_MAX / DM_PER_GROUP;
  localparam int unsigned GROUP_W = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int unsigned POS_W = $clog2(DM_PER_GROUP);
  localparam int unsigned STAT_FRAC = 6;  // Q.6 for mean, deviation and threshold
  localparam int unsigned MEAN_W = BOX_W + STAT_FRAC;
  localparam int unsigned DEV_W = BOX_W + STAT_FRAC;
  localparam int unsigned THRS_W = BOX_W + STAT_FRAC + 1;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DIFF_W = MEAN_W + 2;
  localparam int unsigned SUM_W = DIFF_W + 6;  // 64 values
  localparam int unsigned ABS_W = DIFF_W + 5;
  localparam int unsigned GROUP_VALUES = DM_PER_GROUP * LANES;
  localparam int unsigned OVER_W = $clog2(GROUP_VALUES + 1);
  localparam int unsigned LOW_W = 10;  // width-1 mean and deviation bits below Q.6
  localparam int unsigned ROW_W = MEAN_W + DEV_W + THRS_W + RECIP_W + SHIFT_W + 2 * LOW_W;
  localparam int unsigned STAT_ADDR_W = WIDTH_CODE_W + GROUP_W;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ISSUE_FIRST = 2;  // slot of width 0
  localparam int unsigned WIDTH_LAST = WIDTHS - 1;

  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic [DEV_W-1:0] dev_t;
  typedef logic [THRS_W-1:0] thrs_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [GROUP_W-1:0] group_t;

  // Rows of width codes 1 to 4 leave the two fraction fields at zero
  typedef struct packed {
    logic [LOW_W-1:0]   dev_low;
    logic [LOW_W-1:0]   mean_low;
    logic [SHIFT_W-1:0] shift;
    logic [RECIP_W-1:0] recip;
    thrs_t              thr_sigma;
    dev_t               dev;
    mean_t              mean;
  } entry_t;

  localparam int unsigned AGE_W = 11;  // updates since the statistics restart
  localparam int unsigned RUN_W = 2;  // held updates in a row
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [RUN_W-1:0] run_t;

  typedef enum logic [1:0] {
    PH_STALE = 2'd0,
    PH_WARM  = 2'd1,
    PH_LIVE  = 2'd2
  } phase_e;

  // Control that travels down the scoring pipeline with each width
  typedef struct packed {
    logic                    valid;
    logic [WIDTH_CODE_W-1:0] width;
    logic                    group_first;
    logic                    group_last;
  } stage_t;

  // ==========================================================================
  // BEAT INTAKE
  // ==========================================================================
  box_beat_t              beat_r;
  logic      [ POS_W-1:0] pos_r;
  logic      [ POS_W-1:0] pos;
  logic                   group_first;
  logic                   group_last;
  group_t                 group_in;
  group_t                 group_r;
  logic                   group_first_r;
  logic                   group_last_r;
  logic      [SLOT_W-1:0] slot_r;

  assign pos         = i_box.first_dm ? '0 : pos_r;
  assign group_first = (pos == '0);
  assign group_last  = (pos == '1);
  assign group_in    = group_t'(i_box.dm >> POS_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r  <= '0;
      slot_r <= '0;
    end else begin
      if (i_box_valid) begin
        pos_r <= pos + 1'b1;
      end
      if (i_box_valid) begin
        slot_r <= SLOT_W'(1);
      end else if (slot_r != '0) begin
        slot_r <= slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_box_valid) begin
      beat_r        <= i_box;
      group_r       <= group_in;
      group_first_r <= group_first;
      group_last_r  <= group_last;
    end
  end

  // ==========================================================================
  // PLAN AND BLANKING
  // ==========================================================================
  logic               started_r;
  logic               epoch_r;
  phase_e             phase_r;
  phase_e             phase_nxt;
  time_t              restart_t_r;
  logic   [      7:0] warm_left_r;
  logic   [      7:0] warm_left_nxt;
  logic   [SNR_W-1:0] thr_r;
  logic   [      7:0] warm_r;
  logic   [     15:0] floor_r;
  logic   [      3:0] rate_r;
  logic   [DELAY_W:0] stale_len_r;
  logic               sweep_start;
  logic               new_epoch;
  logic               restart;
  logic               stale_done;
  logic               stats_clear;
  logic               blanked;
  logic               sweep_blank_r;
  logic               blank_r;
  time_t              since_restart;

  assign sweep_start   = i_box_valid && i_box.first_dm;
  assign new_epoch     = !started_r || (i_box.tags.epoch != epoch_r);
  assign restart       = new_epoch || i_box.tags.restart;
  assign since_restart = i_box.tags.t - restart_t_r;
  assign stale_done    = (phase_r == PH_STALE) && (since_restart >= TIME_W'(stale_len_r));

  always_comb begin
    phase_nxt     = phase_r;
    warm_left_nxt = warm_left_r;
    stats_clear   = 1'b0;
    if (restart) begin
      phase_nxt   = PH_STALE;
      stats_clear = 1'b1;
    end else if (stale_done) begin
      phase_nxt     = PH_WARM;
      warm_left_nxt = warm_r;
      stats_clear   = 1'b1;
    end
    if (phase_nxt == PH_WARM && warm_left_nxt == '0) begin
      phase_nxt = PH_LIVE;
    end
    blanked = (phase_nxt != PH_LIVE);
    if (phase_nxt == PH_WARM) begin
      warm_left_nxt = warm_left_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r     <= 1'b0;
      epoch_r       <= 1'b0;
      phase_r       <= PH_STALE;
      warm_left_r   <= '0;
      sweep_blank_r <= 1'b1;
      blank_r       <= 1'b1;
    end else if (sweep_start) begin
      started_r     <= 1'b1;
      epoch_r       <= i_box.tags.epoch;
      phase_r       <= phase_nxt;
      warm_left_r   <= warm_left_nxt;
      sweep_blank_r <= blanked;
      blank_r       <= blanked;
    end
  end

  // Plan fields and the restart time are data, loaded only at a sweep start
  always_ff @(posedge i_clk) begin
    if (sweep_start && new_epoch) begin
      thr_r       <= i_plan.snr_thr;
      warm_r      <= i_plan.snr_warm;
      floor_r     <= i_plan.snr_floor;
      rate_r      <= i_plan.snr_rate;
      stale_len_r <= (DELAY_W + 1)'(i_plan.max_delay) + (DELAY_W + 1)'(16);
    end
    if (sweep_start && restart) begin
      restart_t_r <= i_box.tags.t;
    end
  end

  assign o_blank = blank_r;

  // ==========================================================================
  // GROUP STATES
  // ==========================================================================
  age_t group_age_r[NGROUP];
  run_t group_run_r[NGROUP];
  age_t age_cur_r;  // state of the group being scored
  run_t run_cur_r;
  age_t age_upd;
  run_t run_upd;
  logic group_empty;
  logic upd_start;
  group_t upd_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned g = 0; g < NGROUP; g++) begin
        group_age_r[g] <= '0;
        group_run_r[g] <= '0;
      end
    end else if (sweep_start && stats_clear) begin
      for (int unsigned g = 0; g < NGROUP; g++) begin
        group_age_r[g] <= '0;
        group_run_r[g] <= '0;
      end
    end else if (upd_start) begin
      group_age_r[group_r] <= age_upd;
      group_run_r[group_r] <= run_upd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_cur_r <= '0;
      run_cur_r <= '0;
    end else if (i_box_valid && group_first) begin
      age_cur_r <= (sweep_start && stats_clear) ? '0 : group_age_r[group_in];
      run_cur_r <= (sweep_start && stats_clear) ? '0 : group_run_r[group_in];
    end
  end

  // ==========================================================================
  // STATS RAM
  // ==========================================================================
  logic                      rd_pending_r;  // reads of widths 1..4 still to issue
  logic                      rd_valid_r;
  logic   [WIDTH_CODE_W-1:0] rd_width_r;
  logic                      rd_en;
  logic   [WIDTH_CODE_W-1:0] rd_width;
  logic   [      WIDTHS-1:0] wb_pending_r;
  logic   [WIDTH_CODE_W-1:0] wb_width;
  logic                      wb_en;
  group_t                    wb_group_r;
  entry_t                    wb_entry                                             [WIDTHS];
  logic                      ram_en;
  logic   [ STAT_ADDR_W-1:0] ram_addr;
  entry_t                    ram_wdata;
  logic   [       ROW_W-1:0] ram_rdata;
  entry_t                    entry_r                                              [WIDTHS];

  // Width 0 is read on arrival, widths 1..4 in the next four cycles
  always_comb begin
    rd_en    = 1'b0;
    rd_width = '0;
    if (i_box_valid && group_first) begin
      rd_en = 1'b1;
    end else if (rd_pending_r) begin
      rd_en    = 1'b1;
      rd_width = WIDTH_CODE_W'(slot_r);
    end
  end

  // Write-back takes the cycles the reads leave free, widest code last
  always_comb begin
    wb_width  = '0;
    ram_wdata = wb_entry[0];
    for (int w = WIDTHS - 1; w >= 0; w--) begin
      if (wb_pending_r[w]) begin
        wb_width  = WIDTH_CODE_W'(w);
        ram_wdata = wb_entry[w];
      end
    end
  end
  assign wb_en = (wb_pending_r != '0) && !rd_en;

  always_comb begin
    ram_en = rd_en || wb_en;
    if (rd_en) begin
      ram_addr = {rd_width, (i_box_valid ? group_in : group_r)};
    end else begin
      ram_addr = {wb_width, wb_group_r};
    end
  end

  igz_ram_1p #(
      .DEPTH((1 << WIDTH_CODE_W) * NGROUP),
      .WIDTH(ROW_W)
  ) u_stats_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (!rd_en),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask({ROW_W{1'b1}}),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      rd_valid_r   <= 1'b0;
    end else begin
      if (i_box_valid && group_first) begin
        rd_pending_r <= 1'b1;
      end else if (slot_r == SLOT_W'(WIDTH_LAST)) begin
        rd_pending_r <= 1'b0;
      end
      rd_valid_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_width_r <= rd_width;
    if (rd_valid_r) begin
      entry_r[rd_width_r] <= ram_rdata;
    end
  end

  // ==========================================================================
  // SCORING ISSUE (S0)
  // ==========================================================================
  stage_t                         stage0_nxt;
  stage_t                         stage0_r;
  logic signed [       BOX_W-1:0] box0_r                                                  [LANES];
  mean_t                          ref0_r;
  thrs_t                          thr0_r;
  thrs_t                          cut_lim0_r;  // censoring, two width-1 deviations
  thrs_t                          far_lim0_r;  // hold, three width-1 deviations
  logic        [        THRS_W:0] dev3;
  logic        [     RECIP_W-1:0] recip0_r;
  logic        [     SHIFT_W-1:0] shift0_r;
  logic                           cut_en;
  logic                           cut_en0_r;
  logic                           ok0_r;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                         entry_sel;  // the fraction fields go to the update only
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [WIDTH_CODE_W-1:0] issue_width;
  logic                           group_ready;
  logic                           issue_valid;

  assign issue_valid = (slot_r >= SLOT_W'(ISSUE_FIRST)) &&
                       (slot_r <= SLOT_W'(ISSUE_FIRST + WIDTH_LAST));
  assign issue_width = issue_valid ? WIDTH_CODE_W'(slot_r - SLOT_W'(ISSUE_FIRST)) : '0;

  // Selects by comparison, so a code past the last width reads nothing
  logic signed [BOX_W-1:0] box_sel[LANES];

  always_comb begin
    entry_sel = entry_r[0];
    for (int k = 0; k < LANES; k++) box_sel[k] = beat_r.boxcar[k][0];
    for (int w = 1; w < WIDTHS; w++) begin
      if (issue_width == WIDTH_CODE_W'(w)) begin
        entry_sel = entry_r[w];
        for (int k = 0; k < LANES; k++) box_sel[k] = beat_r.boxcar[k][w];
      end
    end
  end
  assign group_ready = (age_cur_r >= age_t'(2));
  assign group_empty = (age_cur_r == '0);

  // Only width-1 values feed the update, so the levels come from the width-1 entry
  assign cut_en = group_ready && (entry_r[0].dev >= {floor_r, STAT_FRAC'(0)});
  assign dev3 = (THRS_W + 1)'(entry_r[0].dev) + ((THRS_W + 1)'(entry_r[0].dev) << 1);

  always_comb begin
    stage0_nxt             = '0;
    stage0_nxt.valid       = issue_valid;
    stage0_nxt.width       = issue_width;
    stage0_nxt.group_first = group_first_r;
    stage0_nxt.group_last  = group_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage0_r <= '0;
    end else begin
      stage0_r <= stage0_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      box0_r[k] <= box_sel[k];
    end
    ref0_r     <= group_empty ? '0 : entry_sel.mean;
    thr0_r     <= entry_sel.thr_sigma;
    cut_lim0_r <= {entry_r[0].dev, 1'b0};
    far_lim0_r <= dev3[THRS_W] ? '1 : dev3[THRS_W-1:0];
    recip0_r   <= entry_sel.recip;
    shift0_r   <= entry_sel.shift;
    cut_en0_r  <= cut_en;
    ok0_r      <= group_ready && !sweep_blank_r && (entry_sel.dev >= {floor_r, STAT_FRAC'(0)});
  end

  // A censored value adds (13073 * dev + 2^13) >> 14, sqrt(2 / pi) of the width-1
  // deviation, to the absolute sum. The entry is read 16 beats before the
  // update needs it, so the product has two free-running stages.
  localparam int unsigned CUT_PROD_W = DEV_W + 14;

  logic [CUT_PROD_W-1:0] cut_hi_r;
  logic [CUT_PROD_W-1:0] cut_lo_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CUT_PROD_W-1:0] cut_round;  // under 2^22 because 13073 < 2^14
  /* verilator lint_on UNUSEDSIGNAL */
  dev_t                  cut_mag_r;

  always_ff @(posedge i_clk) begin
    cut_hi_r <= (CUT_PROD_W'(entry_r[0].dev) << 13) + (CUT_PROD_W'(entry_r[0].dev) << 12) +
                (CUT_PROD_W'(entry_r[0].dev) << 9);
    cut_lo_r <= (CUT_PROD_W'(entry_r[0].dev) << 8) + (CUT_PROD_W'(entry_r[0].dev) << 4) +
                CUT_PROD_W'(entry_r[0].dev);
  end

  assign cut_round = (cut_hi_r + cut_lo_r + CUT_PROD_W'(1 << 13)) >> 14;

  always_ff @(posedge i_clk) begin
    cut_mag_r <= DEV_W'(cut_round);
  end

  // ==========================================================================
  // LANES
  // ==========================================================================
  diff_t                    keep2     [LANES];
  logic  [      DIFF_W-1:0] mag2      [LANES];
  logic  [       LANES-1:0] cut2;
  logic  [       LANES-1:0] far2;
  logic                     best_valid[LANES];
  logic  [WIDTH_CODE_W-1:0] best_width[LANES];
  logic  [       SNR_W-1:0] best_snr  [LANES];

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    igz_snr_lane #(
        .MEAN_W (MEAN_W),
        .THRS_W (THRS_W),
        .RECIP_W(RECIP_W),
        .SHIFT_W(SHIFT_W)
    ) u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (stage0_r.valid),
        .i_width     (stage0_r.width),
        .i_box       (box0_r[k]),
        .i_ref       (ref0_r),
        .i_thr_sigma (thr0_r),
        .i_cut_lim   (cut_lim0_r),
        .i_far_lim   (far_lim0_r),
        .i_recip     (recip0_r),
        .i_shift     (shift0_r),
        .i_cut_en    (cut_en0_r),
        .i_hit_en    (ok0_r),
        .o_keep      (keep2[k]),
        .o_mag       (mag2[k]),
        .o_cut       (cut2[k]),
        .o_far       (far2[k]),
        .o_best_valid(best_valid[k]),
        .o_best_width(best_width[k]),
        .o_best_snr  (best_snr[k])
    );
  end

  // ==========================================================================
  // ACCUMULATE
  // ==========================================================================
  stage_t                   stage1_r;
  stage_t                   stage2_r;
  logic                     final3_r;  // last width of a DM
  logic                     last3_r;  // width 1 of a group's last DM is summed
  logic                     final4_r;
  logic                     best_final_r;  // the best of every lane is complete
  logic signed [ SUM_W-1:0] acc_sum_r;
  logic        [ ABS_W-1:0] acc_abs_r;
  logic        [OVER_W-1:0] acc_cut_r;
  logic        [OVER_W-1:0] acc_far_r;
  logic signed [ SUM_W-1:0] lane_sum;
  logic        [ ABS_W-1:0] lane_abs;
  logic        [OVER_W-1:0] lane_cut;
  logic        [OVER_W-1:0] lane_far;
  logic                     acc_take;
  logic                     acc_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r     <= '0;
      stage2_r     <= '0;
      final3_r     <= 1'b0;
      last3_r      <= 1'b0;
      final4_r     <= 1'b0;
      best_final_r <= 1'b0;
    end else begin
      stage1_r     <= stage0_r;
      stage2_r     <= stage1_r;
      final3_r     <= stage2_r.valid && (stage2_r.width == WIDTH_CODE_W'(WIDTH_LAST));
      last3_r      <= acc_take && stage2_r.group_last;
      final4_r     <= final3_r;
      best_final_r <= final4_r;
    end
  end

  always_comb begin
    lane_sum = '0;
    lane_abs = '0;
    lane_cut = '0;
    lane_far = '0;
    for (int k = 0; k < LANES; k++) begin
      lane_sum = lane_sum + SUM_W'(keep2[k]);
      lane_abs = lane_abs + ABS_W'(mag2[k]);
      lane_cut = lane_cut + OVER_W'(cut2[k]);
      lane_far = lane_far + OVER_W'(far2[k]);
    end
  end

  // Only width-1 values feed the statistics
  assign acc_take  = stage2_r.valid && (stage2_r.width == '0);
  assign acc_first = stage2_r.group_first;

  always_ff @(posedge i_clk) begin
    if (acc_take) begin
      acc_sum_r <= (acc_first ? '0 : acc_sum_r) + lane_sum;
      acc_abs_r <= (acc_first ? '0 : acc_abs_r) + lane_abs;
      acc_cut_r <= (acc_first ? '0 : acc_cut_r) + lane_cut;
      acc_far_r <= (acc_first ? '0 : acc_far_r) + lane_far;
    end
  end

  // ==========================================================================
  // GROUP UPDATE
  // ==========================================================================
  logic                          stats_busy;
  logic                          stats_done;
  logic [WIDTHS-1:0][MEAN_W-1:0] upd_ref;
  logic [WIDTHS-1:0][ DEV_W-1:0] upd_dev;
  logic [ LOW_W-1:0]             upd_mean_low;
  logic [ LOW_W-1:0]             upd_dev_low;
  logic [WIDTHS-1:0]             scale_busy;
  logic [WIDTHS-1:0]             upd_done;
  logic                          upd_busy;

  assign upd_start = last3_r;

  always_ff @(posedge i_clk) begin
    if (upd_start) begin
      upd_group_r <= group_r;
    end
  end

  igz_snr_upd #(
      .SUM_W  (SUM_W),
      .ABS_W  (ABS_W),
      .MEAN_W (MEAN_W),
      .DEV_W  (DEV_W),
      .LOW_W  (LOW_W),
      .AGE_W  (AGE_W),
      .RUN_W  (RUN_W),
      .OVER_W (OVER_W),
      .FAR_MAX(GROUP_VALUES / 2)
  ) u_upd (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (upd_start),
      .i_age     (age_cur_r),
      .i_run     (run_cur_r),
      .i_rate    (rate_r),
      .i_floor   (floor_r),
      .i_mean    (entry_r[0].mean),
      .i_mean_low(entry_r[0].mean_low),
      .i_dev     (entry_r[0].dev),
      .i_dev_low (entry_r[0].dev_low),
      .i_cut_mag (cut_mag_r),
      .i_sum     (acc_sum_r),
      .i_abs     (acc_abs_r),
      .i_cut     (acc_cut_r),
      .i_far     (acc_far_r),
      .o_age     (age_upd),
      .o_run     (run_upd),
      .o_busy    (stats_busy),
      .o_done    (stats_done),
      .o_mean_low(upd_mean_low),
      .o_dev_low (upd_dev_low),
      .o_ref     (upd_ref),
      .o_dev     (upd_dev)
  );

  for (genvar w = 0; w < WIDTHS; w++) begin : g_scale
    igz_snr_scale #(
        .DEV_W  (DEV_W),
        .THRS_W (THRS_W),
        .RECIP_W(RECIP_W),
        .SHIFT_W(SHIFT_W)
    ) u_scale (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (stats_done),
        .i_dev      (upd_dev[w]),
        .i_thr      (thr_r),
        .o_busy     (scale_busy[w]),
        .o_done     (upd_done[w]),
        .o_thr_sigma(wb_entry[w].thr_sigma),
        .o_recip    (wb_entry[w].recip),
        .o_shift    (wb_entry[w].shift)
    );

    assign wb_entry[w].mean     = upd_ref[w];
    assign wb_entry[w].dev      = upd_dev[w];
    assign wb_entry[w].mean_low = (w == 0) ? upd_mean_low : '0;
    assign wb_entry[w].dev_low  = (w == 0) ? upd_dev_low : '0;
  end

  assign upd_busy = stats_busy || (scale_busy != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_pending_r <= '0;
    end else begin
      for (int w = 0; w < WIDTHS; w++) begin
        if (upd_done[w]) begin
          wb_pending_r[w] <= 1'b1;
        end else if (wb_en && wb_width == WIDTH_CODE_W'(w)) begin
          wb_pending_r[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd_done[0]) begin
      wb_group_r <= upd_group_r;
    end
  end

  // Ready is low from the first beat of a sweep until its last group is
  // written back. Falling at the first beat, not the last, lets the sequencer
  // sample it as soon as its own last read has gone, whatever the latency of
  // the pipeline between them.
  logic ready_r;
  logic update_open_r;
  logic sweep_open_r;
  logic sweep_close;
  logic wb_finish;

  assign wb_finish   = wb_en && ((wb_pending_r & ~(WIDTHS'(1) << wb_width)) == '0);
  assign sweep_close = i_box_valid && i_box.last_dm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_open_r <= 1'b0;
      sweep_open_r  <= 1'b0;
      ready_r       <= 1'b0;
    end else begin
      if (i_box_valid && group_last) begin
        update_open_r <= 1'b1;
      end else if (wb_finish) begin
        update_open_r <= 1'b0;
      end
      if (sweep_close) begin
        sweep_open_r <= 1'b0;
      end else if (sweep_start) begin
        sweep_open_r <= 1'b1;
      end
      ready_r <= !(i_box_valid && (group_last || i_box.first_dm))
                 && !(sweep_open_r && !sweep_close)
                 && !(update_open_r && !wb_finish);
    end
  end

  assign o_ready = ready_r;

  // ==========================================================================
  // OUTPUT ORDER
  // ==========================================================================
  logic [LANES-1:0]                   best_valid_bits;
  logic [LANES-1:0][WIDTH_CODE_W-1:0] best_width_bits;
  logic [LANES-1:0][       SNR_W-1:0] best_snr_bits;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      best_valid_bits[k] = best_valid[k];
      best_width_bits[k] = best_width[k];
      best_snr_bits[k]   = best_snr[k];
    end
  end

  igz_snr_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (best_final_r),
      .i_first_dm   (beat_r.first_dm),
      .i_last_dm    (beat_r.last_dm),
      .i_dm         (beat_r.dm),
      .i_tags       (beat_r.tags),
      .i_blanked    (sweep_blank_r),
      .i_best_valid (best_valid_bits),
      .i_best_width (best_width_bits),
      .i_best_snr   (best_snr_bits),
      .o_hit_valid  (o_hit_valid),
      .o_hit        (o_hit),
      .o_batch_valid(o_batch_valid),
      .o_batch      (o_batch),
      .o_ev         (o_ev)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_box_valid |=> !i_box_valid [* 15])
  else $error("igz_snr: beats closer than 16 cycles");

  a_sweep_waits_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_start |-> o_ready)
  else $error("igz_snr: sweep started while a group update is in progress");

  a_no_read_before_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && group_first) |->
      !(((wb_pending_r != '0) || upd_busy || (upd_done != '0)) && (group_in == upd_group_r)))
  else $error("igz_snr: group %0d read before its write-back", group_in);

  a_group_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && i_box.last_dm) |-> group_last)
  else $error("igz_snr: sweep ended inside a group");

  a_group_dm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && !group_first) |-> (group_in == group_r))
  else $error("igz_snr: DM %0d left its group early", i_box.dm);

  a_writeback_40 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && group_last) |-> ##[1:40] !update_open_r)
  else $error("igz_snr: group write-back took over 40 cycles");

  a_ready_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_close |-> ##[1:41] o_ready)
  else $error("igz_snr: ready not back within 41 cycles of a sweep's last beat");

  // The five widths of a group finish together, so one group register serves them
  a_scales_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upd_done == '0) || (upd_done == '1));

  a_no_restart_in_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sweep_start && stats_clear) |-> (!upd_busy && (wb_pending_r == '0)));

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_ready, o_hit_valid, o_batch_valid, o_blank, o_ev}
  ));
`endif

endmodule
