// Plan switch, decimation groups, sample tags, partial sums and beam credits of the normalizer.
module igz_norm_decim
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN = 256,
    parameter  int unsigned BEAMS = 1,
    parameter  int unsigned TIERS = 1,
    parameter  int unsigned TAGS  = 4,
    localparam int unsigned CH_W  = $clog2(NCHAN),
    localparam int unsigned TAG_W = $clog2(TAGS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // SPECTRUM STREAM
    input  logic                  i_accept,
    input  spec_t                 i_spec,
    output logic                  o_in_room,       // BEAMS > 1: room for another pair, registered
    // PLAN
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, this unit reads a few fields
    input  plan_t                 i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_plan_pending,
    output logic                  o_plan_taken,
    output logic                  o_idle_drop,     // spectrum discarded before the first plan
    // CREDITS
    output logic      [BEAMS-1:0] o_beam_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // credits and the serializer serve several beams
    input  logic      [BEAMS-1:0] i_slot_free,
    /* verilator lint_on UNUSEDSIGNAL */
    // SAMPLE TAGS
    output logic                  o_tag_wr_en,
    output logic      [TAG_W-1:0] o_tag_wr_index,
    output norm_tag_t             o_tag_wr_data,
    // DECIMATED POWERS
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  i_issue_ok,      // BEAMS > 1: room behind the statistics
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_sum_valid,     // channel of the last spectrum of its group
    output logic      [ CH_W-1:0] o_sum_ch,
    output logic      [TAG_W-1:0] o_sum_tag,
    output dpower_t               o_sum
);

  localparam int unsigned PHASE_W = 3;
  localparam int unsigned DECIM_W = 4;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SHIFT_MAX = 12;
  localparam int unsigned WARM_W = 12;  // non-fill samples since a restart, saturating
  localparam int unsigned PARAM_W = 16;
  localparam int unsigned BEAM_IDX_W = (BEAMS > 1) ? $clog2(BEAMS) : 1;
  localparam int unsigned XFERS = (BEAMS > 1) ? NCHAN / 2 : NCHAN;  // transfers per spectrum
  localparam int unsigned CREDIT_W = $clog2(STAGE_SLOTS + 1);

  typedef logic [TAG_W-1:0] tag_idx_t;
  typedef logic [BEAM_IDX_W-1:0] beam_idx_t;

  // Plan fields as norm uses them
  typedef struct packed {
    logic [PHASE_W-1:0] last_phase;  // DECIM - 1
    logic [SHIFT_W-1:0] shift;
    logic [PARAM_W-1:0] gain;
    logic [PARAM_W-1:0] floor;
    logic               any_count;
    logic [PARAM_W-1:0] spectra_m1;
  } nplan_t;

  // Index of the per-beam state, a constant zero with one beam
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beam_idx_t beam_index(beam_t beam);
    beam_index = (BEAMS > 1) ? beam[BEAM_IDX_W-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // floor(log2(warm + 1))
  function automatic logic [SHIFT_W-1:0] log_of(logic [WARM_W-1:0] warm);
    logic [WARM_W:0] plus_one;
    plus_one = {1'b0, warm} + 1'b1;
    log_of   = '0;
    for (int unsigned bit_index = 0; bit_index <= WARM_W; bit_index++) begin
      if (plus_one[bit_index]) begin
        log_of = SHIFT_W'(bit_index);
      end
    end
  endfunction

  // ==========================================================================
  // INPUT REGISTER AND PLAN INPUT
  // ==========================================================================
  logic  in_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  spec_t in_spec_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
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
  // Group, time and warm-up state is kept per beam; the plan and epoch are
  // shared, so every beam switches at the spectrum that takes the plan.
  logic plan_valid_r;
  logic taken_r;
  logic plan_taken_r;
  nplan_t plan_r;
  logic epoch_r;
  tag_idx_t tag_wr_r;

  logic [PHASE_W-1:0] phase_r[BEAMS];
  logic grp_fill_r[BEAMS];
  logic grp_restart_r[BEAMS];
  count_t grp_count_r[BEAMS];
  time_t t_r[BEAMS];
  time_t t_plus_r[BEAMS];
  logic [WARM_W-1:0] warm_r[BEAMS];
  logic [SHIFT_W-1:0] warm_log_r[BEAMS];  // floor(log2(warm_r + 1))
  logic warm_zero_r[BEAMS];
  logic warm_two_r[BEAMS];
  logic rflag_r[BEAMS];
  logic regroup_r[BEAMS];  // a plan switch changed DECIM while the beam was away

  logic [CH_W-1:0] in_ch_r;  // transfer index, a channel pair at BEAMS > 1
  logic spec_drop_r;
  logic spec_phase0_r;
  logic spec_out_r;
  tag_idx_t spec_tag_r;

  // State of the beam in the input register
  beam_idx_t cur;
  logic [PHASE_W-1:0] phase_b;
  logic grp_fill_b;
  logic grp_restart_b;
  count_t grp_count_b;
  time_t t_b;
  time_t t_plus_b;
  logic [WARM_W-1:0] warm_b;
  logic [SHIFT_W-1:0] warm_log_b;
  logic warm_zero_b;
  logic warm_two_b;
  logic rflag_b;
  logic regroup_b;

  // Reads index through the function so that one beam reads a constant entry
  assign cur = beam_index(in_spec_r.beam);
  assign phase_b = phase_r[beam_index(in_spec_r.beam)];
  assign grp_fill_b = grp_fill_r[beam_index(in_spec_r.beam)];
  assign grp_restart_b = grp_restart_r[beam_index(in_spec_r.beam)];
  assign grp_count_b = grp_count_r[beam_index(in_spec_r.beam)];
  assign t_b = t_r[beam_index(in_spec_r.beam)];
  assign t_plus_b = t_plus_r[beam_index(in_spec_r.beam)];
  assign warm_b = warm_r[beam_index(in_spec_r.beam)];
  assign warm_log_b = warm_log_r[beam_index(in_spec_r.beam)];
  assign warm_zero_b = warm_zero_r[beam_index(in_spec_r.beam)];
  assign warm_two_b = warm_two_r[beam_index(in_spec_r.beam)];
  assign rflag_b = rflag_r[beam_index(in_spec_r.beam)];
  assign regroup_b = regroup_r[beam_index(in_spec_r.beam)];

  // Decisions at the first channel of an input spectrum
  logic in_fire;
  logic spec_start;
  logic group_start;
  logic take;
  logic drop_now;
  nplan_t plan_cur;
  logic epoch_cur;
  logic decim_change;
  logic restart_now;
  logic [PHASE_W-1:0] phase_cur;
  logic group_last;
  logic grp_fill;
  logic grp_restart;
  count_t grp_count;
  logic write_tag;

  // TIER ALIGNMENT
  // With tiers the switch waits for a multiple of 4 x 2^(T-1), T the larger
  // tier count of the plan in force and the pending one, so that no tier
  // batch straddles it. Before the first plan t is zero and always aligned.
  logic switch_time;

  if (TIERS > 1) begin : g_tier_align
    localparam int unsigned ALIGN_W = TIERS_LIMIT + 1;  // time bits of 4 x 2^(T-1) at T = 4

    logic [TIERS_W-1:0] force_tiers_r;
    logic [TIERS_W-1:0] pending_tiers_r;
    logic [TIERS_W-1:0] larger_tiers;
    logic [ALIGN_W-1:0] low_mask;

    assign larger_tiers = (pending_tiers_r > force_tiers_r) ? pending_tiers_r : force_tiers_r;

    always_comb begin
      case (larger_tiers)
        TIERS_W'(0), TIERS_W'(1): low_mask = ALIGN_W'(3);
        TIERS_W'(2): low_mask = ALIGN_W'(7);
        TIERS_W'(3): low_mask = ALIGN_W'(15);
        default: low_mask = '1;
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        force_tiers_r   <= TIERS_W'(1);
        pending_tiers_r <= TIERS_W'(1);
      end else begin
        pending_tiers_r <= i_plan.tiers;
        if (spec_start && take) begin
          force_tiers_r <= pending_tiers_r;
        end
      end
    end

    assign switch_time = ((t_b[ALIGN_W-1:0] & low_mask) == '0);
  end else begin : g_plain_align
    assign switch_time = (t_b[1:0] == 2'b00);
  end

  assign in_fire = in_valid_r;
  assign spec_start = in_fire && in_spec_r.first;
  assign group_start = (phase_b == '0) || in_spec_r.resync || regroup_b;
  assign take = group_start && pending_r && !taken_r && switch_time;
  assign drop_now = !plan_valid_r && !take;
  assign plan_cur = take ? plan_in_r : plan_r;
  assign epoch_cur = take ? !epoch_r : epoch_r;
  assign decim_change = !plan_valid_r || (plan_in_r.last_phase != plan_r.last_phase);

  assign restart_now = group_start && (in_spec_r.resync || regroup_b || (take && decim_change));
  assign phase_cur = group_start ? '0 : phase_b;
  assign group_last = (phase_cur == plan_cur.last_phase);
  assign grp_fill = (group_start ? 1'b0 : grp_fill_b) || in_spec_r.fill;
  assign grp_restart = group_start ? restart_now : grp_restart_b;
  assign grp_count = group_start ? in_spec_r.count : grp_count_b;
  // With one beam the next tag slot is free, so it is written at every
  // spectrum of the group and holds the final fields after the last one.
  // Beams interleave their groups, so there the last spectrum alone writes it.
  assign write_tag = spec_start && !drop_now && ((BEAMS == 1) || group_last);

  // Sample tags
  logic [WARM_W-1:0] warm_sample;
  logic [WARM_W-1:0] warm_next;
  logic rflag_sample;
  norm_tag_t tag_new;

  assign warm_sample = grp_restart ? '0 : warm_b;
  assign warm_next = (grp_fill || (warm_sample == '1)) ? warm_sample : warm_sample + 1'b1;
  assign rflag_sample = ((t_b[1:0] == 2'b00) ? 1'b0 : rflag_b) || grp_restart;

  always_comb begin
    tag_new.count = grp_count;
    tag_new.t = t_b;
    tag_new.epoch = epoch_cur;
    tag_new.restart = rflag_sample;
    tag_new.fill = grp_fill;
    tag_new.init = grp_restart || warm_zero_b;
    tag_new.warm = !grp_restart && warm_two_b;
    tag_new.shift = grp_restart ? '0 : (warm_log_b < plan_cur.shift) ? warm_log_b : plan_cur.shift;
    tag_new.gain = plan_cur.gain;
    tag_new.floor = plan_cur.floor;
    tag_new.any_count = plan_cur.any_count;
    tag_new.spectra_m1 = plan_cur.spectra_m1;
    tag_new.beam = (BEAMS > 1) ? in_spec_r.beam : '0;
  end

  // A plan switch reaches every beam at once. A beam that has already sent
  // samples of its current batch finishes that batch under the new epoch with
  // restart set. Samples already sent keep their old epoch and are not marked
  // again, so the batch is swept with the epoch of lane 3 and blanked through
  // the restart of its later lanes. If DECIM changes, the next spectrum of
  // each other beam drops its partial sum and restarts the statistics, as the
  // taking beam does at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      plan_valid_r <= 1'b0;
      taken_r <= 1'b0;
      plan_taken_r <= 1'b0;
      epoch_r <= 1'b0;
      tag_wr_r <= '0;
      in_ch_r <= '0;
      spec_drop_r <= 1'b1;
      spec_phase0_r <= 1'b0;
      spec_out_r <= 1'b0;
      spec_tag_r <= '0;
      for (int unsigned b = 0; b < BEAMS; b++) begin
        phase_r[b] <= '0;
        grp_fill_r[b] <= 1'b0;
        grp_restart_r[b] <= 1'b0;
        t_r[b] <= '0;
        warm_r[b] <= '0;
        warm_log_r[b] <= '0;
        warm_zero_r[b] <= 1'b1;
        warm_two_r[b] <= 1'b0;
        rflag_r[b] <= 1'b0;
        regroup_r[b] <= 1'b0;
      end
    end else begin
      pending_r <= i_plan_pending;
      plan_taken_r <= spec_start && take;
      if (!pending_r) begin
        taken_r <= 1'b0;
      end
      // Derived from warm_r a cycle late, long before the next group needs them
      for (int unsigned b = 0; b < BEAMS; b++) begin
        warm_log_r[b]  <= log_of(warm_r[b]);
        warm_zero_r[b] <= (warm_r[b] == '0);
        warm_two_r[b]  <= (warm_r[b] >= WARM_W'(2));
      end
      if (in_fire) begin
        if ((BEAMS > 1) && in_spec_r.last) begin
          in_ch_r <= '0;
        end else begin
          in_ch_r <= (in_spec_r.first ? '0 : in_ch_r) + 1'b1;
        end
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
          for (int unsigned b = 0; b < BEAMS; b++) begin
            if (beam_idx_t'(b) != cur) begin
              if (decim_change) begin
                regroup_r[b] <= 1'b1;
              end
              if (t_r[b][1:0] != 2'b00) begin
                rflag_r[b] <= 1'b1;
              end
            end
          end
        end
        if (!drop_now) begin
          phase_r[cur] <= group_last ? '0 : phase_cur + 1'b1;
          grp_fill_r[cur] <= grp_fill;
          grp_restart_r[cur] <= grp_restart;
          regroup_r[cur] <= 1'b0;
        end
        if (!drop_now && group_last) begin
          tag_wr_r <= tag_wr_r + 1'b1;
          t_r[cur] <= t_plus_b;
          warm_r[cur] <= warm_next;
          rflag_r[cur] <= rflag_sample;
        end
      end
    end
  end

  // Plan and group fields, qualified by plan_valid_r and the group state
  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < BEAMS; b++) begin
      t_plus_r[b] <= t_r[b] + 1'b1;
    end
    if (spec_start && take) begin
      plan_r <= plan_in_r;
    end
    if (spec_start && group_start) begin
      grp_count_r[cur] <= grp_count;
    end
  end

  assign o_plan_taken = plan_taken_r;
  assign o_idle_drop = spec_start && drop_now;
  assign o_tag_wr_en = write_tag;
  assign o_tag_wr_index = tag_wr_r;
  assign o_tag_wr_data = tag_new;

  // ==========================================================================
  // STAGE 0: TRANSFER
  // ==========================================================================
  logic cur_drop;
  logic cur_phase0;
  logic cur_out;
  tag_idx_t cur_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // pairs leave the top bit unused
  logic [CH_W-1:0] cur_index;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cur_drop = in_spec_r.first ? drop_now : spec_drop_r;
  assign cur_phase0 = in_spec_r.first ? (phase_cur == '0) : spec_phase0_r;
  assign cur_out = in_spec_r.first ? group_last : spec_out_r;
  assign cur_tag = in_spec_r.first ? tag_wr_r : spec_tag_r;
  assign cur_index = in_spec_r.first ? '0 : in_ch_r;

  if (BEAMS == 1) begin : g_single
    // ========================================================================
    // DECIMATION SUMS, ONE CHANNEL PER TRANSFER
    // ========================================================================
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
        s0_ch_r <= cur_index;
        s0_power_r <= in_spec_r.fill ? '0 : in_spec_r.power;
        s0_phase0_r <= cur_phase0;
        s0_out_r <= cur_out;
        s0_tag_r <= cur_tag;
      end
    end

    dpower_t acc_r[NCHAN];  // partial sums, channel order, head first
    dpower_t acc_sum;
    logic acc_shift;

    // Channels always arrive whole and in order, so the partial sums circulate
    // through a shift register and the head is always the current channel. This
    // keeps a 256-way read mux and write decode off the input path. A spectrum
    // that starts and ends its group needs no partial sum and does not shift.
    assign acc_sum   = (s0_phase0_r ? '0 : acc_r[0]) + DPOWER_W'(s0_power_r);
    assign acc_shift = s0_valid_r && !(s0_phase0_r && s0_out_r);

    always_ff @(posedge i_clk) begin
      if (acc_shift) begin
        for (int unsigned c = 0; c < NCHAN - 1; c++) begin
          acc_r[c] <= acc_r[c+1];
        end
        acc_r[NCHAN-1] <= acc_sum;
      end
    end

    assign o_sum_valid = s0_valid_r && s0_out_r;
    assign o_sum_ch = s0_ch_r;
    assign o_sum_tag = s0_tag_r;
    assign o_sum = acc_sum;
    assign o_in_room = 1'b1;
    assign o_beam_ready = '1;

`ifndef SYNTHESIS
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        acc_shift |-> (acc_head_ch == s0_ch_r));
`endif

  end else begin : g_multi
    // ========================================================================
    // DECIMATION SUMS, A CHANNEL PAIR PER TRANSFER
    // ========================================================================
    // The partial sums of a pair share one RAM word (even channel in the low
    // half), addressed by beam and pair. A word is read at stage 0 and written
    // back at stage 2; its next read comes a whole spectrum later.
    localparam int unsigned PAIR_W = CH_W - 1;
    localparam int unsigned SUM_ADDR_W = BEAM_IDX_W + PAIR_W;
    localparam int unsigned PAIR_DEPTH = 8;
    localparam int unsigned PAIR_LEVEL_W = $clog2(PAIR_DEPTH + 1);

    typedef struct packed {
      dpower_t hi;
      dpower_t lo;
    } sums_t;

    typedef struct packed {
      logic [PAIR_W-1:0] pair;
      tag_idx_t          tag;
      sums_t             sums;
    } pair_t;

    logic s0_valid_r;
    logic [PAIR_W-1:0] s0_pair_r;
    beam_idx_t s0_beam_r;
    power_t s0_lo_r;
    power_t s0_hi_r;
    logic s0_phase0_r;
    logic s0_out_r;
    tag_idx_t s0_tag_r;
    logic s1_valid_r;
    logic [PAIR_W-1:0] s1_pair_r;
    beam_idx_t s1_beam_r;
    power_t s1_lo_r;
    power_t s1_hi_r;
    logic s1_phase0_r;
    logic s1_out_r;
    tag_idx_t s1_tag_r;
    sums_t part_r;
    sums_t part_rd;
    sums_t sums_new;
    logic sum_rd_en;
    logic [SUM_ADDR_W-1:0] sum_rd_addr;
    logic sum_wr_en;
    logic [SUM_ADDR_W-1:0] sum_wr_addr;

    assign sum_rd_en   = in_valid_r && !cur_drop && !cur_phase0;
    assign sum_rd_addr = {cur, cur_index[PAIR_W-1:0]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s0_valid_r <= 1'b0;
        s1_valid_r <= 1'b0;
      end else begin
        s0_valid_r <= in_valid_r && !cur_drop;
        s1_valid_r <= s0_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (in_fire) begin
        s0_pair_r <= cur_index[PAIR_W-1:0];
        s0_beam_r <= cur;
        s0_lo_r <= in_spec_r.fill ? '0 : in_spec_r.power;
        s0_hi_r <= in_spec_r.fill ? '0 : in_spec_r.power_hi;
        s0_phase0_r <= cur_phase0;
        s0_out_r <= cur_out;
        s0_tag_r <= cur_tag;
      end
      s1_pair_r <= s0_pair_r;
      s1_beam_r <= s0_beam_r;
      s1_lo_r <= s0_lo_r;
      s1_hi_r <= s0_hi_r;
      s1_phase0_r <= s0_phase0_r;
      s1_out_r <= s0_out_r;
      s1_tag_r <= s0_tag_r;
    end

    igz_ram_2p #(
        .DEPTH(BEAMS * NCHAN / 2),
        .WIDTH($bits(sums_t))
    ) u_sum_ram (
        .i_clk    (i_clk),
        .i_wr_en  (sum_wr_en),
        .i_wr_addr(sum_wr_addr),
        .i_wr_data(sums_new),
        .i_wr_mask('1),
        .i_rd_en  (sum_rd_en),
        .i_rd_addr(sum_rd_addr),
        .o_rd_data(part_rd)
    );

    // Macro output goes straight into this register, with no enable in front
    always_ff @(posedge i_clk) begin
      part_r <= part_rd;
    end

    // Stage 2: sums. The last spectrum of a group sends them on, the others
    // write them back.
    assign sums_new.lo = (s1_phase0_r ? '0 : part_r.lo) + DPOWER_W'(s1_lo_r);
    assign sums_new.hi = (s1_phase0_r ? '0 : part_r.hi) + DPOWER_W'(s1_hi_r);
    assign sum_wr_en   = s1_valid_r && !s1_out_r;
    assign sum_wr_addr = {s1_beam_r, s1_pair_r};

    // ------------------------------------------------------------------------
    // PAIR FIFO AND SERIALIZER
    // ------------------------------------------------------------------------
    pair_t pair_push_data;
    pair_t pair_head;
    logic pair_push;
    logic pair_push_ready;
    logic pair_valid;
    logic pair_pop;
    logic [PAIR_LEVEL_W-1:0] pair_level;
    logic [PAIR_LEVEL_W+1:0] pair_reserved;
    logic in_room_r;

    assign pair_push = s1_valid_r && s1_out_r;
    assign pair_push_data = '{pair: s1_pair_r, tag: s1_tag_r, sums: sums_new};

    igz_fifo #(
        .WIDTH($bits(pair_t)),
        .DEPTH(PAIR_DEPTH)
    ) u_pair_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pair_push),
        .o_ready(pair_push_ready),
        .i_data (pair_push_data),
        .o_valid(pair_valid),
        .i_ready(pair_pop),
        .o_data (pair_head),
        .o_level(pair_level)
    );

    // Every pair accepted or in stages 0 to 2 may still be pushed, so input
    // is taken only while the FIFO has room for all of them and one more.
    assign pair_reserved = (PAIR_LEVEL_W + 2)'(pair_level) + (PAIR_LEVEL_W + 2)'(in_valid_r) +
        (PAIR_LEVEL_W + 2)'(s0_valid_r) + (PAIR_LEVEL_W + 2)'(s1_valid_r) +
        (PAIR_LEVEL_W + 2)'(i_accept);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_room_r <= 1'b0;
      end else begin
        in_room_r <= (pair_reserved < (PAIR_LEVEL_W + 2)'(PAIR_DEPTH));
      end
    end

    assign o_in_room = in_room_r;

    // One channel per cycle into the statistics, even channel first
    logic ser_odd_r;
    logic ser_valid_r;
    logic [CH_W-1:0] ser_ch_r;
    tag_idx_t ser_tag_r;
    dpower_t ser_sum_r;
    logic ser_issue;

    assign ser_issue = pair_valid && i_issue_ok;
    assign pair_pop  = ser_issue && ser_odd_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ser_odd_r   <= 1'b0;
        ser_valid_r <= 1'b0;
      end else begin
        ser_valid_r <= ser_issue;
        if (ser_issue) begin
          ser_odd_r <= !ser_odd_r;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (ser_issue) begin
        ser_ch_r  <= {pair_head.pair, ser_odd_r};
        ser_tag_r <= pair_head.tag;
        ser_sum_r <= ser_odd_r ? pair_head.sums.hi : pair_head.sums.lo;
      end
    end

    assign o_sum_valid = ser_valid_r;
    assign o_sum_ch = ser_ch_r;
    assign o_sum_tag = ser_tag_r;
    assign o_sum = ser_sum_r;

    // ========================================================================
    // CREDITS
    // ========================================================================
    // A credit is one staging slot of the beam in dbuf. The spectrum that
    // starts lane 0 of a new batch takes it, and the batch keeps it through
    // dropped partial sums, resynchronizations and plan switches, because
    // none of them moves the beam's sample time. dbuf returns it when the
    // batch has been copied into the delay lines.
    logic open_r[BEAMS];  // a credit is held for the current batch
    logic [CREDIT_W-1:0] credit_r[BEAMS];
    logic [BEAMS-1:0] ready_r;
    logic credit_take;
    logic batch_close;

    assign credit_take = spec_start && !drop_now && group_start && (t_b[1:0] == 2'b00) &&
        !open_r[cur];
    assign batch_close = spec_start && !drop_now && group_last && (t_b[1:0] == 2'b11);

    logic open_nxt[BEAMS];
    logic [CREDIT_W-1:0] credit_nxt[BEAMS];
    logic [BEAMS-1:0] first_taken;  // first transfer of a beam's spectrum taken now

    always_comb begin
      for (int unsigned b = 0; b < BEAMS; b++) begin
        first_taken[b] = i_accept && i_spec.first && (i_spec.beam == BEAM_W'(b));
        open_nxt[b] = open_r[b];
        credit_nxt[b] = credit_r[b] + CREDIT_W'(i_slot_free[b]);
        if (beam_idx_t'(b) == cur) begin
          if (credit_take) begin
            open_nxt[b]   = 1'b1;
            credit_nxt[b] = credit_nxt[b] - 1'b1;
          end else if (batch_close) begin
            open_nxt[b] = 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r <= '0;
        for (int unsigned b = 0; b < BEAMS; b++) begin
          open_r[b]   <= 1'b0;
          credit_r[b] <= CREDIT_W'(STAGE_SLOTS);
        end
      end else begin
        for (int unsigned b = 0; b < BEAMS; b++) begin
          open_r[b]   <= open_nxt[b];
          credit_r[b] <= credit_nxt[b];
          // A spectrum takes its credit a stage after its first transfer, and
          // the front end may choose the beam again in the cycle between. For
          // that cycle the beam is ready only if a credit is left either way.
          if (first_taken[b]) begin
            ready_r[b] <= (credit_nxt[b] >= CREDIT_W'(2));
          end else begin
            ready_r[b] <= open_nxt[b] || (credit_nxt[b] != '0);
          end
        end
      end
    end

    assign o_beam_ready = ready_r;

`ifndef SYNTHESIS
    logic live_r;
    logic [BEAMS-1:0] first_taken_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_r <= 1'b0;
        first_taken_r <= '0;
      end else begin
        live_r <= 1'b1;
        first_taken_r <= first_taken;
      end
    end

    // Credits stay within the beam's staging slots
    for (genvar b = 0; b < BEAMS; b++) begin : g_credit_check
      a_credit_not_negative :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          credit_take && (cur == beam_idx_t'(b)) |-> (credit_r[b] != '0))
      else $error("igz_norm: beam %0d opened a batch without a credit", b);
      a_credit_not_above :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_slot_free[b] && !(credit_take && (cur == beam_idx_t'(b))) |->
          (credit_r[b] < CREDIT_W'(STAGE_SLOTS)))
      else $error("igz_norm: beam %0d got back more slots than it has", b);
      a_credit_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          credit_r[b] <= CREDIT_W'(STAGE_SLOTS));
      a_ready_registered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          live_r && !first_taken_r[b] |-> (ready_r[b] == (open_r[b] || (credit_r[b] != '0))));
      a_ready_after_first :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          first_taken_r[b] |-> (ready_r[b] == (credit_r[b] >= CREDIT_W'(2))));
      a_start_with_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_accept && i_spec.first && (i_spec.beam == BEAM_W'(b)) |-> ready_r[b])
      else $error("igz_norm: spectrum of beam %0d started without room", b);
    end

    // Two channels per transfer, and one beam for the whole spectrum
    beam_t spec_beam_r;
    always_ff @(posedge i_clk) begin
      if (spec_start) begin
        spec_beam_r <= in_spec_r.beam;
      end
    end
    a_beam_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_accept |-> (32'(i_spec.beam) < BEAMS));
    a_beam_steady :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_fire && !in_spec_r.first |-> (in_spec_r.beam == spec_beam_r));
    a_fill_power_hi_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_fire && in_spec_r.fill |-> (in_spec_r.power_hi == '0));

    // Partial sums: no read meets a pending write of its own word, and the
    // FIFO always has room for what reaches it
    a_sum_no_rmw_hazard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sum_rd_en |-> !(s0_valid_r && !s0_out_r && ({s0_beam_r, s0_pair_r} == sum_rd_addr)) &&
        !(s1_valid_r && !s1_out_r && ({s1_beam_r, s1_pair_r} == sum_rd_addr)));
    a_pair_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_push |-> pair_push_ready);
    a_pair_tag_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_tag |-> !(pair_valid && (pair_head.tag == tag_wr_r)) &&
        !(ser_valid_r && (ser_tag_r == tag_wr_r)) &&
        !(s1_valid_r && s1_out_r && (s1_tag_r == tag_wr_r)) &&
        !(s0_valid_r && s0_out_r && (s0_tag_r == tag_wr_r)));
`endif
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire && !in_spec_r.first |->
      (in_ch_r != '0) && (in_spec_r.last == (in_ch_r == CH_W'(XFERS - 1))));
  a_first_is_channel_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire && in_spec_r.first |-> (in_ch_r == '0) && !in_spec_r.last);
  a_fill_powers_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire && in_spec_r.fill |-> (in_spec_r.power == '0));
  a_plan_taken_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_taken |=> !o_plan_taken);

  // The switch grid is chosen from a copy of the pending plan's tier count,
  // which is exact only while the shadow plan stays frozen
  if (TIERS > 1) begin : g_tier_check
    a_pending_tiers_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && $past(
        pending_r
    ) |-> $stable(
        g_tier_align.pending_tiers_r
    ))
    else $error("igz_norm: pending tier count changed while the plan was pending");
  end
`endif

endmodule
