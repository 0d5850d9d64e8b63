// Normalizer: decimation, per-channel running statistics and 4-bit requantization.
module igz_norm
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // SPECTRUM STREAM
    input  logic                 i_spec_valid,
    output logic                 o_spec_ready,
    input  spec_t                i_spec,
    // PLAN
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, this unit reads a few fields
    input  plan_t                i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_plan_pending,
    output logic                 o_plan_taken,
    // SAMPLE STREAM
    output logic                 o_samp_valid,
    input  logic                 i_samp_ready,
    output samp_t                o_samp,
    // STATUS
    output logic     [NCHAN-1:0] o_dead,
    output norm_ev_t             o_ev
);

  localparam int unsigned CH_W = $clog2(NCHAN);
  localparam int unsigned STAGES = 12;  // RAM read in stage 0, write in stage 12
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned TAGS = 4;  // samples that can be in flight, FIFO included
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  // Input register, stage 0 and stages 1 to 12 can hold one channel each
  localparam int unsigned IN_FLIGHT = STAGES + 2;
  localparam int unsigned READY_LEVEL = FIFO_DEPTH - IN_FLIGHT - 2;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned DECIM_W = 4;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SHIFT_MAX = 12;
  localparam int unsigned WARM_W = 12;  // non-fill samples since a restart, saturating
  localparam int unsigned PARAM_W = 16;

  // Statistics formats
  localparam int unsigned MEAN_FRAC = 16;
  localparam int unsigned MEAN_W = DPOWER_W + MEAN_FRAC;
  localparam int unsigned VAR_FRAC = 20;
  localparam int unsigned VAR_W = 42;
  localparam int unsigned UNDER_W = 16;
  localparam int unsigned STATE_W = UNDER_W + VAR_W + MEAN_W;

  // Requantization formats
  localparam int unsigned DIFF_W = MEAN_W + 2;
  localparam int unsigned D4_DROP = 12;  // d keeps 4 fraction bits
  localparam int unsigned D4_W = 16;
  localparam int unsigned MAG_W = D4_W - 1;
  localparam int unsigned SQ_W = 2 * MAG_W;
  localparam int unsigned SQ_ALIGN = VAR_FRAC - 8;
  localparam int unsigned VDIFF_W = VAR_W + 1;
  localparam int unsigned MSB_W = 6;
  localparam int unsigned TABLE_FRAC = 7;
  localparam int unsigned INDEX_W = TABLE_FRAC + 1;
  localparam int unsigned RSQRT_W = 16;
  localparam int unsigned GFULL_W = PARAM_W + RSQRT_W;
  localparam int unsigned GAIN_DROP = 14;
  localparam int unsigned G_W = 18;
  localparam int unsigned Y_W = D4_W + G_W + 1;
  localparam int unsigned SLICE_W = 4;  // products are summed from 4-bit slices
  localparam int unsigned SQ_PARTS = (MAG_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned G_PARTS = (RSQRT_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned Y_PARTS = (G_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned SH_W = 5;
  localparam int unsigned SH_BASE = 8;
  localparam int signed Q_MAX = 7;
  localparam int signed Q_MIN = -8;

  typedef logic [MEAN_W-1:0] mean_t;
  typedef logic [VAR_W-1:0] var_t;
  typedef logic [UNDER_W-1:0] under_t;
  typedef logic [TAG_W-1:0] tag_idx_t;

  // Output FIFO entry, the per-sample fields stay in the tag slot
  typedef struct packed {
    q_t       q;
    dpower_t  power;
    logic     first;
    logic     last;
    tag_idx_t tag;
  } out_t;
  // Per-sample fields, written when the last spectrum of a group starts
  typedef struct packed {
    count_t             count;
    time_t              t;
    logic               epoch;
    logic               restart;
    logic               fill;
    logic               init;        // first non-fill sample after a restart
    logic               warm;        // a variance exists, q is computed
    logic [SHIFT_W-1:0] shift;
    logic [PARAM_W-1:0] gain;
    logic [PARAM_W-1:0] floor;
    logic               any_count;   // DEAD_SPECTRA is zero
    logic [PARAM_W-1:0] spectra_m1;  // DEAD_SPECTRA - 1
  } tag_t;

  // Plan fields as norm uses them
  typedef struct packed {
    logic [PHASE_W-1:0] last_phase;  // DECIM - 1
    logic [SHIFT_W-1:0] shift;
    logic [PARAM_W-1:0] gain;
    logic [PARAM_W-1:0] floor;
    logic               any_count;
    logic [PARAM_W-1:0] spectra_m1;
  } nplan_t;

  // ==========================================================================
  // FLOW CONTROL
  // ==========================================================================
  // The pipeline never stalls. Input is taken only while the output FIFO has
  // room for every channel that could be in flight, so its full flag is never
  // used and no enable fans out over the pipeline.
  logic ready_r;
  logic in_accept;
  logic fifo_push;
  logic fifo_ready;
  out_t fifo_data;
  out_t fifo_head;
  logic fifo_valid;
  logic out_ready;
  samp_t out_data;
  logic [FIFO_LEVEL_W-1:0] fifo_level;

  assign o_spec_ready = ready_r;
  assign in_accept = i_spec_valid && o_spec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= (fifo_level <= FIFO_LEVEL_W'(READY_LEVEL));
    end
  end

  // ==========================================================================
  // INPUT REGISTER AND PLAN INPUT
  // ==========================================================================
  logic  in_valid_r;
  spec_t in_spec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= in_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_accept) begin
      in_spec_r <= i_spec;
    end
  end

  // The shadow plan is frozen while it is pending, so a registered copy is
  // exact and keeps the port off the group decision path.
  nplan_t plan_in_r;
  nplan_t plan_in_nxt;
  logic   pending_r;

  always_comb begin
    plan_in_nxt.last_phase = (i_plan.decim == '0) ? '0 :
        (i_plan.decim > DECIM_W'(DECIM_MAX)) ? PHASE_W'(DECIM_MAX - 1) :
        PHASE_W'(i_plan.decim - 1'b1);
    plan_in_nxt.shift = (i_plan.norm_shift > SHIFT_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) :
        i_plan.norm_shift;
    plan_in_nxt.gain = i_plan.norm_gain;
    plan_in_nxt.floor = i_plan.dead_floor;
    plan_in_nxt.any_count = (i_plan.dead_spectra == '0);
    plan_in_nxt.spectra_m1 = i_plan.dead_spectra - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    plan_in_r <= plan_in_nxt;
  end

  // ==========================================================================
  // PLAN AND GROUP STATE
  // ==========================================================================
  logic plan_valid_r;
  logic taken_r;
  logic plan_taken_r;
  nplan_t plan_r;
  logic epoch_r;

  logic [PHASE_W-1:0] phase_r;
  logic grp_fill_r;
  logic grp_restart_r;
  count_t grp_count_r;
  time_t t_r;
  time_t t_plus_r;
  logic [WARM_W-1:0] warm_r;
  logic [SHIFT_W-1:0] warm_log_r;  // floor(log2(warm_r + 1))
  logic warm_zero_r;
  logic warm_two_r;
  logic rflag_r;
  tag_idx_t tag_wr_r;
  tag_t tag_r[TAGS];

  logic [CH_W-1:0] in_ch_r;
  logic spec_drop_r;
  logic spec_phase0_r;
  logic spec_out_r;
  tag_idx_t spec_tag_r;
  // Decisions at the first channel of an input spectrum
  logic in_fire;
  logic spec_start;
  logic group_start;
  logic take;
  logic drop_now;
  nplan_t plan_cur;
  logic epoch_cur;
  logic restart_now;
  logic [PHASE_W-1:0] phase_cur;
  logic group_last;
  logic grp_fill;
  logic grp_restart;
  count_t grp_count;
  logic write_tag;
  assign in_fire = in_valid_r;
  assign spec_start = in_fire && in_spec_r.first;
  assign group_start = (phase_r == '0) || in_spec_r.resync;
  assign take = group_start && pending_r && !taken_r && (t_r[1:0] == 2'b00);
  assign drop_now = !plan_valid_r && !take;
  assign plan_cur = take ? plan_in_r : plan_r;
  assign epoch_cur = take ? !epoch_r : epoch_r;

  assign restart_now = group_start &&
      (in_spec_r.resync || (take && (!plan_valid_r || (plan_in_r.last_phase != plan_r.last_phase))));
  assign phase_cur = group_start ? '0 : phase_r;
  assign group_last = (phase_cur == plan_cur.last_phase);
  assign grp_fill = (group_start ? 1'b0 : grp_fill_r) || in_spec_r.fill;
  assign grp_restart = group_start ? restart_now : grp_restart_r;
  assign grp_count = group_start ? in_spec_r.count : grp_count_r;
  // The next tag slot is free, so it is written at every spectrum of the group
  // and holds the final fields after the last one.
  assign write_tag = spec_start && !drop_now;

  // Sample tags
  logic [WARM_W-1:0] warm_sample;
  logic [WARM_W-1:0] warm_next;
  logic [WARM_W:0] warm_plus_one;
  logic [SHIFT_W-1:0] warm_log;
  logic rflag_sample;
  tag_t tag_new;

  assign warm_sample = grp_restart ? '0 : warm_r;
  assign warm_next = (grp_fill || (warm_sample == '1)) ? warm_sample : warm_sample + 1'b1;
  assign warm_plus_one = {1'b0, warm_r} + 1'b1;

  always_comb begin
    warm_log = '0;
    for (int unsigned b = 0; b <= WARM_W; b++) begin
      if (warm_plus_one[b]) begin
        warm_log = SHIFT_W'(b);
      end
    end
  end

  assign rflag_sample = ((t_r[1:0] == 2'b00) ? 1'b0 : rflag_r) || grp_restart;

  always_comb begin
    tag_new.count = grp_count;
    tag_new.t = t_r;
    tag_new.epoch = epoch_cur;
    tag_new.restart = rflag_sample;
    tag_new.fill = grp_fill;
    tag_new.init = grp_restart || warm_zero_r;
    tag_new.warm = !grp_restart && warm_two_r;
    tag_new.shift = grp_restart ? '0 : (warm_log_r < plan_cur.shift) ? warm_log_r : plan_cur.shift;
    tag_new.gain = plan_cur.gain;
    tag_new.floor = plan_cur.floor;
    tag_new.any_count = plan_cur.any_count;
    tag_new.spectra_m1 = plan_cur.spectra_m1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      plan_valid_r <= 1'b0;
      taken_r <= 1'b0;
      plan_taken_r <= 1'b0;
      epoch_r <= 1'b0;
      phase_r <= '0;
      grp_fill_r <= 1'b0;
      grp_restart_r <= 1'b0;
      t_r <= '0;
      warm_r <= '0;
      warm_log_r <= '0;
      warm_zero_r <= 1'b1;
      warm_two_r <= 1'b0;
      rflag_r <= 1'b0;
      tag_wr_r <= '0;
      in_ch_r <= '0;
      spec_drop_r <= 1'b1;
      spec_phase0_r <= 1'b0;
      spec_out_r <= 1'b0;
      spec_tag_r <= '0;
    end else begin
      pending_r <= i_plan_pending;
      plan_taken_r <= spec_start && take;
      if (!pending_r) begin
        taken_r <= 1'b0;
      end
      // Derived from warm_r a cycle late, long before the next group needs them
      warm_log_r  <= warm_log;
      warm_zero_r <= (warm_r == '0);
      warm_two_r  <= (warm_r >= WARM_W'(2));
      if (in_fire) begin
        in_ch_r <= (in_spec_r.first ? '0 : in_ch_r) + 1'b1;
      end
      if (spec_start) begin
        spec_drop_r <= drop_now;
        spec_phase0_r <= (phase_cur == '0);
        spec_out_r <= group_last;
        spec_tag_r <= tag_wr_r;
        if (take) begin
          plan_valid_r <= 1'b1;
          taken_r <= 1'b1;
          epoch_r <= !epoch_r;
        end
        if (!drop_now) begin
          phase_r <= group_last ? '0 : phase_cur + 1'b1;
          grp_fill_r <= grp_fill;
          grp_restart_r <= grp_restart;
        end
        if (!drop_now && group_last) begin
          tag_wr_r <= tag_wr_r + 1'b1;
          t_r <= t_plus_r;
          warm_r <= warm_next;
          rflag_r <= rflag_sample;
        end
      end
    end
  end

  // Plan fields and tags, qualified by plan_valid_r and the stage valids
  always_ff @(posedge i_clk) begin
    t_plus_r <= t_r + 1'b1;
    if (spec_start && take) begin
      plan_r <= plan_in_r;
    end
    if (spec_start && group_start) begin
      grp_count_r <= grp_count;
    end
    if (write_tag) begin
      tag_r[tag_wr_r] <= tag_new;
    end
  end

  // ==========================================================================
  // STAGE 0: CHANNEL
  // ==========================================================================
  logic cur_drop;
  logic cur_phase0;
  logic cur_out;
  tag_idx_t cur_tag;
  assign cur_drop = in_spec_r.first ? drop_now : spec_drop_r;
  assign cur_phase0 = in_spec_r.first ? (phase_cur == '0) : spec_phase0_r;
  assign cur_out = in_spec_r.first ? group_last : spec_out_r;
  assign cur_tag = in_spec_r.first ? tag_wr_r : spec_tag_r;

  logic s0_valid_r;
  logic [CH_W-1:0] s0_ch_r;
  power_t s0_power_r;
  logic s0_phase0_r;
  logic s0_out_r;
  tag_idx_t s0_tag_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= in_valid_r && !cur_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      s0_ch_r <= in_spec_r.first ? '0 : in_ch_r;
      s0_power_r <= in_spec_r.fill ? '0 : in_spec_r.power;
      s0_phase0_r <= cur_phase0;
      s0_out_r <= cur_out;
      s0_tag_r <= cur_tag;
    end
  end

  // ==========================================================================
  // STAGE 0 TO 1: DECIMATION AND STATE READ
  // ==========================================================================
  dpower_t acc_r[NCHAN];  // partial sums, channel order, head first
  dpower_t acc_sum;
  logic acc_shift;
  logic ram_rd_en;
  logic [STATE_W-1:0] ram_rd_data;

  // Channels always arrive whole and in order, so the partial sums circulate
  // through a shift register and the head is always the current channel. This
  // keeps a 256-way read mux and write decode off the input path. A spectrum
  // that starts and ends its group needs no partial sum and does not shift.
  assign acc_sum   = (s0_phase0_r ? '0 : acc_r[0]) + DPOWER_W'(s0_power_r);
  assign acc_shift = s0_valid_r && !(s0_phase0_r && s0_out_r);
  assign ram_rd_en = s0_valid_r && s0_out_r && !tag_r[s0_tag_r].fill && !tag_r[s0_tag_r].init;

  always_ff @(posedge i_clk) begin
    if (acc_shift) begin
      for (int unsigned c = 0; c < NCHAN - 1; c++) begin
        acc_r[c] <= acc_r[c+1];
      end
      acc_r[NCHAN-1] <= acc_sum;
    end
  end

  // Sideband of every stage
  logic [STAGES:1] st_valid_r;
  logic [CH_W-1:0] st_ch_r[1:STAGES];
  tag_idx_t st_tag_r[1:STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_valid_r <= '0;
    end else begin
      st_valid_r <= {st_valid_r[STAGES-1:1], s0_valid_r && s0_out_r};
    end
  end
  always_ff @(posedge i_clk) begin
    st_ch_r[1]  <= s0_ch_r;
    st_tag_r[1] <= s0_tag_r;
    for (int unsigned k = 2; k <= STAGES; k++) begin
      st_ch_r[k]  <= st_ch_r[k-1];
      st_tag_r[k] <= st_tag_r[k-1];
    end
  end

  // ==========================================================================
  // STAGES 1 TO 12: STATISTICS AND REQUANTIZATION
  // ==========================================================================
  // Values that ride along until they are replaced
  dpower_t p_r[1:STAGES];
  mean_t mean_r[2:STAGES];
  var_t var_r[2:STAGES];
  under_t under_r[2:STAGES];
  logic signed [D4_W-1:0] d4_r[4:7];
  logic [SH_W-1:0] sh_r[4:10];

  // Tag fields, read from the slot one stage before their use
  logic [SHIFT_W-1:0] shift_r[3:8];
  logic [SHIFT_MAX-1:0] half_r[3:7];  // 2^(shift-1), the rounding offset
  logic init_r[5:11];
  logic [PARAM_W-1:0] s5_gain_r;
  logic [PARAM_W-1:0] s10_floor_r;
  logic s11_any_count_r;
  logic [PARAM_W-1:0] s11_spectra_m1_r;

  // Working values, by stage
  logic signed [DIFF_W-1:0] s3_diff_r;
  logic [MSB_W-1:0] s3_msb_r;
  logic signed [DIFF_W-1:0] s4_mean_pre_r;
  logic [INDEX_W-1:0] s4_index_r;
  mean_t s5_mean_step_r;  // modulo 2^MEAN_W, where the updated mean lies
  logic [MAG_W-1:0] s5_mag_r;
  logic [RSQRT_W-1:0] s5_rsqrt_r;
  logic [SQ_W-1:0] s6_sq_part_r[SQ_PARTS];
  logic [GFULL_W-1:0] s6_gain_part_r[G_PARTS];
  logic [SQ_W-1:0] s7_sq_r;
  logic [G_W-1:0] s7_g_r;
  logic signed [VDIFF_W-1:0] s8_vdiff_pre_r;
  logic signed [Y_W-1:0] s8_y_part_r[Y_PARTS];
  var_t s9_var_step_r;  // modulo 2^VAR_W, where the updated variance lies
  logic signed [Y_W-1:0] s9_y_r;
  logic [Y_W-1:0] s9_round_r;  // 2^(sh-1)
  logic signed [Y_W-1:0] s10_y_round_r;
  logic s11_below_r;
  logic signed [Y_W-1:0] s11_qr_r;
  logic s12_dead_r;
  q_t s12_q_r;
  logic s12_clip_r;

  // Stage logic
  logic signed [DIFF_W-1:0] s2_diff;
  logic [MSB_W-1:0] s2_msb;
  logic signed [DIFF_W-1:0] s3_diff_round;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bits below the leading one index the table
  var_t s3_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RSQRT_W-1:0] s4_rsqrt;
  logic [SQ_W-1:0] s6_sq;
  logic [GFULL_W-1:0] s6_gain_full;
  logic signed [Y_W-1:0] s8_y;
  logic s10_below;
  logic signed [Y_W-1:0] s10_qr;
  under_t s11_under_new;
  logic s11_dead;
  logic s11_high;
  logic s11_low;

  // Rounding offset 2^(s-1), zero for s = 0
  function automatic logic [SHIFT_MAX-1:0] half_of(logic [SHIFT_W-1:0] shift);
    half_of = (shift == '0) ? '0 : SHIFT_MAX'(1) << (shift - 1'b1);
  endfunction

  // Stage 2: difference from the mean, variance exponent
  assign s2_diff = $signed({2'b00, p_r[2], MEAN_FRAC'(0)}) - $signed({2'b00, mean_r[2]});

  always_comb begin
    s2_msb = '0;
    for (int unsigned b = 0; b < VAR_W; b++) begin
      if (var_r[2][b]) begin
        s2_msb = MSB_W'(b);
      end
    end
  end

  // Stage 3: rounded difference, table index
  assign s3_diff_round = s3_diff_r + DIFF_W'(2 ** (D4_DROP - 1));
  assign s3_norm = var_r[3] << (MSB_W'(VAR_W - 1) - s3_msb_r);

  // Stage 4: table
  igz_rsqrt_table u_rsqrt_table (
      .i_index(s4_index_r),
      .o_value(s4_rsqrt)
  );

  // Stages 6 and 8: the products are formed from slices a stage earlier
  always_comb begin
    s6_sq = '0;
    for (int unsigned k = 0; k < SQ_PARTS; k++) begin
      s6_sq += s6_sq_part_r[k] << (SLICE_W * k);
    end
    s6_gain_full = GFULL_W'(2 ** (GAIN_DROP - 1));
    for (int unsigned k = 0; k < G_PARTS; k++) begin
      s6_gain_full += s6_gain_part_r[k] << (SLICE_W * k);
    end
    s8_y = '0;
    for (int unsigned k = 0; k < Y_PARTS; k++) begin
      s8_y += s8_y_part_r[k] <<< (SLICE_W * k);
    end
  end

  // Stage 10: floor compare, shift of q
  assign s10_below = (var_r[10] < VAR_W'({s10_floor_r, VAR_FRAC'(0)}));
  assign s10_qr = s10_y_round_r >>> sh_r[10];

  // Stage 11: under-floor count, clip
  assign s11_under_new = !s11_below_r ? '0 : (under_r[11] == '1) ? under_r[11] : under_r[11] + 1'b1;
  assign s11_dead = !init_r[11] && s11_below_r &&
      (s11_any_count_r || (under_r[11] >= s11_spectra_m1_r));
  assign s11_high = (s11_qr_r > Y_W'(Q_MAX));
  assign s11_low = (s11_qr_r < Y_W'(Q_MIN));
  always_ff @(posedge i_clk) begin
    // Ride-along values and tag fields
    p_r[1] <= acc_sum;
    for (int unsigned k = 2; k <= STAGES; k++) begin
      p_r[k] <= p_r[k-1];
    end
    {under_r[2], var_r[2], mean_r[2]} <= ram_rd_data;
    for (int unsigned k = 3; k <= STAGES; k++) begin
      mean_r[k]  <= mean_r[k-1];
      var_r[k]   <= var_r[k-1];
      under_r[k] <= under_r[k-1];
    end
    for (int unsigned k = 5; k <= 7; k++) begin
      d4_r[k] <= d4_r[k-1];
    end
    for (int unsigned k = 5; k <= 10; k++) begin
      sh_r[k] <= sh_r[k-1];
    end
    shift_r[3] <= tag_r[st_tag_r[2]].shift;
    half_r[3]  <= half_of(tag_r[st_tag_r[2]].shift);
    for (int unsigned k = 4; k <= 7; k++) begin
      half_r[k] <= half_r[k-1];
    end
    for (int unsigned k = 4; k <= 8; k++) begin
      shift_r[k] <= shift_r[k-1];
    end
    init_r[5] <= tag_r[st_tag_r[4]].init;
    for (int unsigned k = 6; k <= 11; k++) begin
      init_r[k] <= init_r[k-1];
    end
    s5_gain_r <= tag_r[st_tag_r[4]].gain;
    s10_floor_r <= tag_r[st_tag_r[9]].floor;
    s11_any_count_r <= tag_r[st_tag_r[10]].any_count;
    s11_spectra_m1_r <= tag_r[st_tag_r[10]].spectra_m1;

    // Stage 2 to 3
    s3_diff_r <= s2_diff;
    s3_msb_r <= s2_msb;

    // Stage 3 to 4
    d4_r[4] <= D4_W'(s3_diff_round >>> D4_DROP);
    s4_mean_pre_r <= s3_diff_r + $signed(DIFF_W'(half_r[3]));
    s4_index_r <= {s3_msb_r[0], s3_norm[VAR_W-2-:TABLE_FRAC]};
    sh_r[4] <= SH_W'(SH_BASE) + SH_W'(s3_msb_r >> 1);

    // Stage 4 to 5
    s5_mean_step_r <= MEAN_W'(s4_mean_pre_r >>> shift_r[4]);
    s5_mag_r <= (d4_r[4] < 0) ? MAG_W'(-d4_r[4]) : MAG_W'(d4_r[4]);
    s5_rsqrt_r <= s4_rsqrt;

    // Stage 5 to 6
    mean_r[6] <= init_r[5] ? {p_r[5], MEAN_FRAC'(0)} : mean_r[5] + s5_mean_step_r;
    for (int unsigned k = 0; k < SQ_PARTS; k++) begin
      s6_sq_part_r[k] <= s5_mag_r * SLICE_W'(s5_mag_r >> (SLICE_W * k));
    end
    for (int unsigned k = 0; k < G_PARTS; k++) begin
      s6_gain_part_r[k] <= s5_gain_r * SLICE_W'(s5_rsqrt_r >> (SLICE_W * k));
    end

    // Stage 6 to 7
    s7_sq_r <= s6_sq;
    s7_g_r <= G_W'(s6_gain_full >> GAIN_DROP);

    // Stage 7 to 8
    s8_vdiff_pre_r <= $signed(
        {1'b0, s7_sq_r, SQ_ALIGN'(0)}
    ) - $signed(
        {1'b0, var_r[7]}
    ) + $signed(
        VDIFF_W'(half_r[7])
    );
    for (int unsigned k = 0; k < Y_PARTS; k++) begin
      s8_y_part_r[k] <= Y_W'(d4_r[7] * $signed({1'b0, SLICE_W'(s7_g_r >> (SLICE_W * k))}));
    end

    // Stage 8 to 9
    s9_var_step_r <= VAR_W'(s8_vdiff_pre_r >>> shift_r[8]);
    s9_y_r <= s8_y;
    s9_round_r <= Y_W'(1) << (sh_r[8] - 1'b1);

    // Stage 9 to 10
    var_r[10] <= init_r[9] ? '0 : var_r[9] + s9_var_step_r;
    s10_y_round_r <= s9_y_r + $signed(s9_round_r);

    // Stage 10 to 11
    s11_below_r <= s10_below;
    s11_qr_r <= s10_qr;

    // Stage 11 to 12
    under_r[12] <= init_r[11] ? '0 : s11_under_new;
    s12_dead_r <= s11_dead;
    s12_q_r <= s11_high ? Q_W'(Q_MAX) : s11_low ? Q_W'(Q_MIN) : Q_W'(s11_qr_r);
    s12_clip_r <= s11_high || s11_low;
  end

  // ==========================================================================
  // STATE RAM
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // the output reads the sample fields
  tag_t out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ram_wr_en;

  assign out_tag   = tag_r[st_tag_r[STAGES]];
  assign ram_wr_en = st_valid_r[STAGES] && !out_tag.fill;

  igz_ram_2p #(
      .DEPTH(NCHAN),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(st_ch_r[STAGES]),
      .i_wr_data({under_r[STAGES], var_r[STAGES], mean_r[STAGES]}),
      .i_wr_mask('1),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(s0_ch_r),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic out_live;
  logic out_clip;
  logic out_newly_dead;
  logic [NCHAN-1:0] dead_r;

  assign out_live = !out_tag.fill && !s12_dead_r;
  assign out_clip = out_live && out_tag.warm && s12_clip_r;
  assign out_newly_dead = !out_tag.fill && s12_dead_r && !dead_r[st_ch_r[STAGES]];

  assign fifo_push = st_valid_r[STAGES];

  always_comb begin
    fifo_data.q = (out_live && out_tag.warm) ? s12_q_r : '0;
    fifo_data.power = out_live ? p_r[STAGES] : '0;
    fifo_data.first = (st_ch_r[STAGES] == '0);
    fifo_data.last = (st_ch_r[STAGES] == CH_W'(NCHAN - 1));
    fifo_data.tag = st_tag_r[STAGES];
  end

  igz_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_data),
      .o_valid(fifo_valid),
      .i_ready(out_ready),
      .o_data (fifo_head),
      .o_level(fifo_level)
  );
  always_comb begin
    out_data.q = fifo_head.q;
    out_data.power = fifo_head.power;
    out_data.first = fifo_head.first;
    out_data.last = fifo_head.last;
    out_data.fill = tag_r[fifo_head.tag].fill;
    out_data.restart = tag_r[fifo_head.tag].restart;
    out_data.epoch = tag_r[fifo_head.tag].epoch;
    out_data.count = tag_r[fifo_head.tag].count;
    out_data.t = tag_r[fifo_head.tag].t;
  end

  // The FIFO read mux and the tag lookup end in a register before the port
  igz_skid #(
      .WIDTH($bits(samp_t))
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(out_ready),
      .i_data (out_data),
      .o_valid(o_samp_valid),
      .i_ready(i_samp_ready),
      .o_data (o_samp)
  );

  norm_ev_t ev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= '0;
      ev_r   <= '0;
    end else begin
      if (st_valid_r[STAGES] && !out_tag.fill) begin
        dead_r[st_ch_r[STAGES]] <= s12_dead_r;
      end
      ev_r.spectra <= fifo_push && fifo_data.first;
      ev_r.clip <= fifo_push && out_clip;
      ev_r.dead <= fifo_push && out_newly_dead;
      ev_r.idle_drop <= spec_start && drop_now;
    end
  end

  assign o_dead = dead_r;
  assign o_ev = ev_r;
  assign o_plan_taken = plan_taken_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_spec_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !in_accept);
  a_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire && !in_spec_r.first |->
      (in_ch_r != '0) && (in_spec_r.last == (in_ch_r == CH_W'(NCHAN - 1))));
  a_first_is_channel_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire && in_spec_r.first |-> (in_ch_r == '0) && !in_spec_r.last);
  a_fill_powers_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire && in_spec_r.fill |-> (in_spec_r.power == '0));
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);
  a_plan_taken_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_taken |=> !o_plan_taken);
  a_d4_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_valid_r[4] && !tag_r[st_tag_r[4]].fill && !tag_r[st_tag_r[4]].init |->
      (d4_r[4] != 16'sh8000));

  // The same channel never comes back while its write is pending, and a
  // sample's tags are never overwritten while its channels are in flight
  for (genvar k = 1; k <= STAGES; k++) begin : g_hazard
    a_no_rmw_hazard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_rd_en && st_valid_r[k] |-> (st_ch_r[k] != s0_ch_r));
    a_tag_not_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_tag && st_valid_r[k] |-> (st_tag_r[k] != tag_wr_r));
  end

  // Slots are used in turn, so the oldest sample in flight guards them all
  a_tag_not_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)      write_tag && fifo_valid |-> (fifo_head.tag != tag_wr_r));

  // Partial sums stay aligned with the channel index
  logic [CH_W-1:0] acc_head_ch;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_head_ch <= '0;
    end else if (acc_shift) begin
      acc_head_ch <= acc_head_ch + 1'b1;
    end
  end
  a_acc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_shift |-> (acc_head_ch == s0_ch_r));

  if (NCHAN < 2 * (STAGES + 2)) begin : g_bad_nchan
    $error("igz_norm: NCHAN too small for the state RAM pipeline");
  end
`endif

endmodule
