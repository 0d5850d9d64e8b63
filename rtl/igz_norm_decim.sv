// Plan switch, decimation groups, sample tags and partial sums of the normalizer.
module igz_norm_decim
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN = 256,
    parameter  int unsigned TAGS  = 4,
    localparam int unsigned CH_W  = $clog2(NCHAN),
    localparam int unsigned TAG_W = $clog2(TAGS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // SPECTRUM STREAM
    input  logic                  i_accept,
    input  spec_t                 i_spec,
    // PLAN
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, this unit reads a few fields
    input  plan_t                 i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_plan_pending,
    output logic                  o_plan_taken,
    output logic                  o_idle_drop,     // spectrum discarded before the first plan
    // SAMPLE TAGS
    output logic                  o_tag_wr_en,
    output logic      [TAG_W-1:0] o_tag_wr_index,
    output norm_tag_t             o_tag_wr_data,
    // DECIMATED POWERS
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

  typedef logic [TAG_W-1:0] tag_idx_t;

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
  norm_tag_t tag_new;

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

  // Plan and group fields, qualified by plan_valid_r and the group state
  always_ff @(posedge i_clk) begin
    t_plus_r <= t_r + 1'b1;
    if (spec_start && take) begin
      plan_r <= plan_in_r;
    end
    if (spec_start && group_start) begin
      grp_count_r <= grp_count;
    end
  end

  assign o_plan_taken = plan_taken_r;
  assign o_idle_drop = spec_start && drop_now;
  assign o_tag_wr_en = write_tag;
  assign o_tag_wr_index = tag_wr_r;
  assign o_tag_wr_data = tag_new;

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
  // DECIMATION SUMS
  // ==========================================================================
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

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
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
  a_plan_taken_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_taken |=> !o_plan_taken);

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
`endif

endmodule
