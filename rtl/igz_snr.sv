// Noise statistics, threshold, S/N and best-width hits per trial DM.
module igz_snr
  import igz_pkg::*;
#(
    parameter  int unsigned NDM_MAX  = 1024,
    parameter  int unsigned BEAMS    = 1,
    parameter  int unsigned TIERS    = 1,
    localparam int unsigned CONTEXTS = BEAMS * TIERS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_box_valid,
    input  box_beat_t                i_box,
    input  plan_t                    i_plan,
    output logic                     o_ready,
    output logic                     o_hit_valid,
    output hit_t                     o_hit,
    output logic                     o_batch_valid,
    output batch_ev_t                o_batch,
    output logic      [CONTEXTS-1:0] o_blank,
    output snr_ev_t                  o_ev
);

  // ==========================================================================
  // PARAMETERS AND TYPES
  // ==========================================================================
  localparam int unsigned NGROUP = NDM_MAX / DM_PER_GROUP;
  localparam int unsigned GROUP_W = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int unsigned BEAM_BITS = (BEAMS > 1) ? $clog2(BEAMS) : 0;
  localparam int unsigned BEAM_NGROUP = NGROUP / BEAMS;  // groups of one beam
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
  localparam int unsigned AGE_W = 11;  // updates since the statistics restart
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ISSUE_FIRST = 2;  // slot of width 0
  localparam int unsigned WIDTH_LAST = WIDTHS - 1;

  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic [DEV_W-1:0] dev_t;
  typedef logic [THRS_W-1:0] thrs_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [AGE_W-1:0] age_t;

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
  // Group entries of a beam sit in its own block, above the group bits
  function automatic group_t group_of(dm_t dm, beam_t beam);
    if (BEAMS > 1) begin
      group_of = (group_t'(beam) << (GROUP_W - BEAM_BITS)) |
                 (group_t'(dm >> POS_W) & group_t'(BEAM_NGROUP - 1));
    end else begin
      group_of = group_t'(dm >> POS_W);
    end
  endfunction

  group_t tier_first;  // groups of the arriving beat's tier, TIERS > 1
  group_t tier_last;
  group_t group_in;

  if (TIERS > 1) begin : g_tier_groups
    // The shadow plan may already hold the next plan while old-epoch batches
    // are still swept, so the tier layout is copied at the first beat of an
    // epoch and that beat takes it straight from the plan.
    logic       started_r;
    logic       epoch_r;
    logic       new_epoch;
    group_t     first_r                            [TIERS];
    group_t     last_r                             [TIERS];
    /* verilator lint_off UNUSEDSIGNAL */
    tier_plan_t tier_plan;  // of the arriving beat
    /* verilator lint_on UNUSEDSIGNAL */

    function automatic group_t last_of(logic [NDM_W-1:0] row_base, logic [NDM_W-1:0] ndm);
      last_of = group_t'((row_base + ndm - NDM_W'(DM_PER_GROUP)) >> POS_W);
    endfunction

    assign new_epoch = !started_r || (i_box.tags.epoch != epoch_r);
    assign tier_plan = i_plan.tier[i_box.tags.tier];
    assign tier_first = new_epoch ? group_t'(tier_plan.row_base >> POS_W) :
                                    first_r[i_box.tags.tier];
    assign tier_last = new_epoch ? last_of(
        tier_plan.row_base, tier_plan.ndm
    ) : last_r[i_box.tags.tier];
    assign group_in = tier_first + group_t'(i_box.dm >> POS_W);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        started_r <= 1'b0;
        epoch_r   <= 1'b0;
      end else if (i_box_valid) begin
        started_r <= 1'b1;
        epoch_r   <= i_box.tags.epoch;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_box_valid && new_epoch) begin
        for (int k = 0; k < TIERS; k++) begin
          first_r[k] <= group_t'(i_plan.tier[k].row_base >> POS_W);
          last_r[k]  <= last_of(i_plan.tier[k].row_base, i_plan.tier[k].ndm);
        end
      end
    end
  end else begin : g_groups
    assign tier_first = '0;
    assign tier_last  = '0;
    assign group_in   = group_of(i_box.dm, i_box.tags.beam);
  end

  box_beat_t              beat_r;
  logic      [ POS_W-1:0] pos_r;
  logic      [ POS_W-1:0] pos;
  logic                   group_first;
  logic                   group_last;
  group_t                 group_r;
  logic                   group_first_r;
  logic                   group_last_r;
  logic      [SLOT_W-1:0] slot_r;
  logic                   sweep_start;

  assign pos         = i_box.first_dm ? '0 : pos_r;
  assign group_first = (pos == '0);
  assign group_last  = (pos == '1);
  assign sweep_start = i_box_valid && i_box.first_dm;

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
  logic             stats_clear;
  logic             sweep_blank;
  logic [SNR_W-1:0] snr_thr;
  logic [     15:0] dev_floor;
  logic [      3:0] snr_rate;

  igz_snr_plan #(
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_start(sweep_start),
      .i_ctx        ((TIERS > 1) ? i_box.tags.tier : i_box.tags.beam),
      .i_epoch      (i_box.tags.epoch),
      .i_restart    (i_box.tags.restart),
      .i_time       (i_box.tags.t),
      .i_plan       (i_plan),
      .o_clear      (stats_clear),
      .o_sweep_blank(sweep_blank),
      .o_blank      (o_blank),
      .o_thr        (snr_thr),
      .o_floor      (dev_floor),
      .o_rate       (snr_rate)
  );

  // ==========================================================================
  // NOISE ENTRIES
  // ==========================================================================
  logic                                  last3_r;  // width 1 of a group's last DM is summed
  logic signed [ SUM_W-1:0]              acc_sum_r;
  logic        [ ABS_W-1:0]              acc_abs_r;
  logic        [OVER_W-1:0]              acc_cut_r;
  logic        [OVER_W-1:0]              acc_far_r;
  age_t                                  age_cur;  // of the group being scored
  logic        [WIDTHS-1:0][ MEAN_W-1:0] entry_mean;
  logic        [WIDTHS-1:0][  DEV_W-1:0] entry_dev;
  logic        [WIDTHS-1:0][ THRS_W-1:0] entry_thr_sigma;
  logic        [WIDTHS-1:0][RECIP_W-1:0] entry_recip;
  logic        [WIDTHS-1:0][SHIFT_W-1:0] entry_shift;

  igz_snr_stats #(
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS),
      .MEAN_W (MEAN_W),
      .DEV_W  (DEV_W),
      .THRS_W (THRS_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(SHIFT_W),
      .SUM_W  (SUM_W),
      .ABS_W  (ABS_W),
      .OVER_W (OVER_W),
      .AGE_W  (AGE_W),
      .SLOT_W (SLOT_W)
  ) u_stats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_box_valid  (i_box_valid),
      .i_first_dm   (i_box.first_dm),
      .i_last_dm    (i_box.last_dm),
      .i_group_first(group_first),
      .i_group_last (group_last),
      .i_group_in   (group_in),
      .i_beam       (i_box.tags.beam),
      .i_tier_first (tier_first),
      .i_tier_last  (tier_last),
      .i_group      (group_r),
      .i_slot       (slot_r),
      .i_clear      (stats_clear),
      .i_thr        (snr_thr),
      .i_floor      (dev_floor),
      .i_rate       (snr_rate),
      .i_update     (last3_r),
      .i_sum        (acc_sum_r),
      .i_abs        (acc_abs_r),
      .i_cut        (acc_cut_r),
      .i_far        (acc_far_r),
      .o_age        (age_cur),
      .o_mean       (entry_mean),
      .o_dev        (entry_dev),
      .o_thr_sigma  (entry_thr_sigma),
      .o_recip      (entry_recip),
      .o_shift      (entry_shift),
      .o_ready      (o_ready)
  );

  // ==========================================================================
  // SCORING ISSUE (S0)
  // ==========================================================================
  stage_t                         stage0_nxt;
  stage_t                         stage0_r;
  logic signed [       BOX_W-1:0] box0_r                                           [LANES];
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
  mean_t                          sel_mean;
  dev_t                           sel_dev;
  thrs_t                          sel_thr_sigma;
  logic        [     RECIP_W-1:0] sel_recip;
  logic        [     SHIFT_W-1:0] sel_shift;
  logic        [WIDTH_CODE_W-1:0] issue_width;
  logic                           group_ready;
  logic                           group_empty;
  logic                           issue_valid;

  assign issue_valid = (slot_r >= SLOT_W'(ISSUE_FIRST)) &&
                       (slot_r <= SLOT_W'(ISSUE_FIRST + WIDTH_LAST));
  assign issue_width = issue_valid ? WIDTH_CODE_W'(slot_r - SLOT_W'(ISSUE_FIRST)) : '0;

  // Selects by comparison, so a code past the last width reads nothing
  logic signed [BOX_W-1:0] box_sel[LANES];

  always_comb begin
    sel_mean      = entry_mean[0];
    sel_dev       = entry_dev[0];
    sel_thr_sigma = entry_thr_sigma[0];
    sel_recip     = entry_recip[0];
    sel_shift     = entry_shift[0];
    for (int k = 0; k < LANES; k++) box_sel[k] = beat_r.boxcar[k][0];
    for (int w = 1; w < WIDTHS; w++) begin
      if (issue_width == WIDTH_CODE_W'(w)) begin
        sel_mean      = entry_mean[w];
        sel_dev       = entry_dev[w];
        sel_thr_sigma = entry_thr_sigma[w];
        sel_recip     = entry_recip[w];
        sel_shift     = entry_shift[w];
        for (int k = 0; k < LANES; k++) box_sel[k] = beat_r.boxcar[k][w];
      end
    end
  end
  assign group_ready = (age_cur >= age_t'(2));
  assign group_empty = (age_cur == '0);

  // Only width-1 values feed the update, so the levels come from the width-1 entry
  assign cut_en = group_ready && (entry_dev[0] >= {dev_floor, STAT_FRAC'(0)});
  assign dev3 = (THRS_W + 1)'(entry_dev[0]) + ((THRS_W + 1)'(entry_dev[0]) << 1);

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
    ref0_r     <= group_empty ? '0 : sel_mean;
    thr0_r     <= sel_thr_sigma;
    cut_lim0_r <= {entry_dev[0], 1'b0};
    far_lim0_r <= dev3[THRS_W] ? '1 : dev3[THRS_W-1:0];
    recip0_r   <= sel_recip;
    shift0_r   <= sel_shift;
    cut_en0_r  <= cut_en;
    ok0_r      <= group_ready && !sweep_blank && (sel_dev >= {dev_floor, STAT_FRAC'(0)});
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
  logic                     final4_r;
  logic                     best_final_r;  // the best of every lane is complete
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
      .i_blanked    (sweep_blank),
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

  a_group_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && i_box.last_dm) |-> group_last)
  else $error("igz_snr: sweep ended inside a group");

  a_group_dm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && !group_first) |-> (group_in == group_r))
  else $error("igz_snr: DM %0d left its group early", i_box.dm);

  a_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_box_valid |-> (32'(i_box.tags.beam) < BEAMS) && (32'(i_box.dm) < NDM_MAX / BEAMS))
  else $error("igz_snr: DM %0d of beam %0d beyond the beam's trials", i_box.dm, i_box.tags.beam);

  if (TIERS > 1) begin : g_tier_checks
    a_tier_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_box_valid |-> (32'(i_box.tags.tier) < TIERS) &&
                        (group_in <= tier_last) && (tier_first <= tier_last))
    else $error("igz_snr: trial %0d beyond the groups of tier %0d", i_box.dm, i_box.tags.tier);

    a_sweep_one_tier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_box_valid && !i_box.first_dm) |-> (i_box.tags.tier == beat_r.tags.tier))
    else $error("igz_snr: tier changed inside a sweep");
  end

  a_sweep_one_beam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && !i_box.first_dm) |-> (i_box.tags.beam == beat_r.tags.beam))
  else $error("igz_snr: beam changed inside a sweep");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_ready, o_hit_valid, o_batch_valid, o_blank, o_ev}
  ));
`endif

endmodule
