// Time-scrunching of the cleaned samples into tiers 1 to 3.
module igz_scr
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned TIERS = 1,
    localparam int unsigned CHAN_BITS = $clog2(NCHAN)
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    // CLEANED SAMPLES
    input  logic  i_samp_valid,
    output logic  o_samp_ready,
    input  samp_t i_samp,
    // PLAN
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, this unit reads the tier count
    input  plan_t i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    // TIER SAMPLES
    output logic  o_samp_valid,
    input  logic  i_samp_ready,
    output samp_t o_samp
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WRAP_W = 3;
  localparam int unsigned SUM1_W = 5;
  localparam int unsigned SUM2_W = 6;
  localparam int unsigned SUM3_W = 7;
  localparam int unsigned SUMS_W = SUM1_W + SUM2_W + SUM3_W;
  localparam int unsigned SCALED_W = 16;
  localparam int unsigned TOP_TIER = (TIERS > TIERS_LIMIT) ? TIERS_LIMIT - 1 : TIERS - 1;
  localparam int Q_MAX = 2 ** (int'(Q_W) - 1) - 1;
  localparam int Q_MIN = -(2 ** (int'(Q_W) - 1));

  typedef logic [CHAN_BITS-1:0] chan_idx_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  // Running sums of one channel
  typedef struct packed {
    logic signed [SUM3_W-1:0] sum3;
    logic signed [SUM2_W-1:0] sum2;
    logic signed [SUM1_W-1:0] sum1;
  } sums_t;

  // One channel in flight, of tier 0 or of a pass
  typedef struct packed {
    logic [3:1] start;  // tier 0 channel opens a sample of tier k
    chan_idx_t  chan;
    samp_t      samp;
  } entry_t;

  // S x 181 by shift and add
  function automatic scaled_t times_181(scaled_t value);
    times_181 = (value <<< 7) + (value <<< 5) + (value <<< 4) + (value <<< 2) + value;
  endfunction

  // ==========================================================================
  // INPUT AND TIER STATE
  // ==========================================================================
  logic                          live_r;
  logic      [     CREDIT_W-1:0] credit_r;
  logic                          pass_busy_r;
  tier_t                         pass_tier_r;
  tier_t                         pass_top_r;  // last tier of this run of passes
  chan_idx_t                     pass_chan_r;
  chan_idx_t                     in_chan_r;
  logic                          seen_r;
  logic                          epoch_r;
  logic      [      TIERS_W-1:0] tiers_r;
  logic      [       WRAP_W-1:0] wrap_r;
  logic                          msb_r;
  logic      [              3:1] fill_acc_r;
  logic      [              3:1] restart_acc_r;
  count_t                        header_count_r;
  logic                          header_epoch_r;
  logic      [TIME_W+WRAP_W-1:0] header_t_ext_r;
  tier_t                         due_top_r;  // passes due after the sample now entering
  logic      [              3:1] start_r;

  logic                          in_accept;
  logic                          pass_issue;
  logic                          issue;
  logic                          has_credit;
  logic                          pop;
  logic                          in_first;
  logic                          in_last;

  assign has_credit = (credit_r != '0);
  assign o_samp_ready = live_r && !pass_busy_r && has_credit;
  assign in_accept = i_samp_valid && o_samp_ready;
  assign pass_issue = pass_busy_r && has_credit;
  assign issue = in_accept || pass_issue;
  assign in_first = (in_chan_r == '0);
  assign in_last = (in_chan_r == chan_idx_t'(NCHAN - 1));

  // Tier state at the first channel of a sample
  logic                new_epoch;
  logic  [TIERS_W-1:0] tiers_cur;
  logic  [ WRAP_W-1:0] wrap_cur;
  logic  [        3:1] start_cur;
  tier_t               done_top;  // highest tier that this sample completes
  tier_t               plan_top;  // highest tier planned
  tier_t               due_top;

  assign new_epoch = !seen_r || (i_samp.epoch != epoch_r);
  assign tiers_cur = new_epoch ? i_plan.tiers : tiers_r;
  assign wrap_cur  = (seen_r && msb_r && !i_samp.t[TIME_W-1]) ? wrap_r + 1'b1 : wrap_r;

  always_comb begin
    start_cur[1] = !i_samp.t[0];
    start_cur[2] = (i_samp.t[1:0] == 2'b00);
    start_cur[3] = (i_samp.t[2:0] == 3'b000);
    if (!i_samp.t[0]) begin
      done_top = 2'd0;
    end else if (!i_samp.t[1]) begin
      done_top = 2'd1;
    end else if (!i_samp.t[2]) begin
      done_top = 2'd2;
    end else begin
      done_top = 2'd3;
    end
    if (tiers_cur <= TIERS_W'(1)) begin
      plan_top = 2'd0;
    end else if (tiers_cur >= TIERS_W'(TOP_TIER + 1)) begin
      plan_top = tier_t'(TOP_TIER);
    end else begin
      plan_top = tier_t'(tiers_cur - 1'b1);
    end
    due_top = (done_top < plan_top) ? done_top : plan_top;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      in_chan_r <= '0;
      seen_r <= 1'b0;
      epoch_r <= 1'b0;
      tiers_r <= TIERS_W'(1);
      wrap_r <= '0;
      msb_r <= 1'b0;
      fill_acc_r <= '0;
      restart_acc_r <= '0;
      due_top_r <= '0;
      start_r <= '0;
    end else begin
      live_r <= 1'b1;
      if (in_accept) begin
        in_chan_r <= in_last ? '0 : in_chan_r + 1'b1;
      end
      if (in_accept && in_first) begin
        seen_r <= 1'b1;
        epoch_r <= i_samp.epoch;
        tiers_r <= tiers_cur;
        wrap_r <= wrap_cur;
        msb_r <= i_samp.t[TIME_W-1];
        due_top_r <= due_top;
        start_r <= start_cur;
        for (int unsigned k = 1; k <= 3; k++) begin
          fill_acc_r[k] <= (!start_cur[k] && fill_acc_r[k]) || i_samp.fill;
          restart_acc_r[k] <= (!start_cur[k] && restart_acc_r[k]) || i_samp.restart;
        end
      end
    end
  end

  // Header of the passes, held until the last of them is issued
  always_ff @(posedge i_clk) begin
    if (in_accept && in_first) begin
      header_count_r <= i_samp.count;
      header_epoch_r <= i_samp.epoch;
      header_t_ext_r <= {wrap_cur, i_samp.t};
    end
  end

  // ==========================================================================
  // PASSES
  // ==========================================================================
  // A pass reads the sums of its tier, one channel per cycle, while rfi is
  // held. The sums of the last channels are written two cycles after their
  // read, which is long before the pass reaches them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_busy_r <= 1'b0;
      pass_tier_r <= '0;
      pass_top_r  <= '0;
      pass_chan_r <= '0;
    end else begin
      if (in_accept && in_last && (due_top_r != '0)) begin
        pass_busy_r <= 1'b1;
        pass_tier_r <= 2'd1;
        pass_top_r  <= due_top_r;
        pass_chan_r <= '0;
      end else if (pass_issue) begin
        if (pass_chan_r == chan_idx_t'(NCHAN - 1)) begin
          pass_chan_r <= '0;
          if (pass_tier_r == pass_top_r) begin
            pass_busy_r <= 1'b0;
          end else begin
            pass_tier_r <= pass_tier_r + 1'b1;
          end
        end else begin
          pass_chan_r <= pass_chan_r + 1'b1;
        end
      end
    end
  end

  // Entry entering the pipeline
  entry_t s1_nxt;
  logic   pass_fill;
  logic   pass_restart;
  time_t  pass_time;

  always_comb begin
    pass_fill = fill_acc_r[1];
    pass_restart = restart_acc_r[1];
    pass_time = header_t_ext_r[TIME_W:1];
    case (pass_tier_r)
      2'd2: begin
        pass_fill = fill_acc_r[2];
        pass_restart = restart_acc_r[2];
        pass_time = header_t_ext_r[TIME_W+1:2];
      end
      2'd3: begin
        pass_fill = fill_acc_r[3];
        pass_restart = restart_acc_r[3];
        pass_time = header_t_ext_r[TIME_W+2:3];
      end
      default: ;
    endcase
  end

  always_comb begin
    if (pass_busy_r) begin
      s1_nxt.start = '0;
      s1_nxt.chan = pass_chan_r;
      s1_nxt.samp.q = '0;
      s1_nxt.samp.power = '0;
      s1_nxt.samp.first = (pass_chan_r == '0);
      s1_nxt.samp.last = (pass_chan_r == chan_idx_t'(NCHAN - 1));
      s1_nxt.samp.fill = pass_fill;
      s1_nxt.samp.restart = pass_restart;
      s1_nxt.samp.epoch = header_epoch_r;
      s1_nxt.samp.beam = '0;
      s1_nxt.samp.tier = pass_tier_r;
      s1_nxt.samp.count = header_count_r;
      s1_nxt.samp.t = pass_time;
    end else begin
      s1_nxt.start = in_first ? start_cur : start_r;
      s1_nxt.chan = in_chan_r;
      s1_nxt.samp = i_samp;
      s1_nxt.samp.tier = '0;
    end
  end

  // ==========================================================================
  // SUM RAM
  // ==========================================================================
  logic      ram_wr_en;
  chan_idx_t ram_wr_addr;
  sums_t     ram_wr_data;
  sums_t     ram_rd_data;

  igz_ram_2p #(
      .DEPTH(NCHAN),
      .WIDTH(SUMS_W)
  ) u_sums (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask({SUMS_W{1'b1}}),
      .i_rd_en  (issue),
      .i_rd_addr(s1_nxt.chan),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // PIPELINE
  // ==========================================================================
  logic    s1_valid_r;
  logic    s2_valid_r;
  logic    s3_valid_r;
  entry_t  s1_r;
  entry_t  s2_r;
  samp_t   s3_r;  // tier in s3_r.tier
  sums_t   word_r;
  scaled_t scaled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r <= s1_nxt;
    s2_r <= s1_r;
    s3_r <= s2_r.samp;
  end

  // Macro output goes straight into this register, with no enable in front
  always_ff @(posedge i_clk) begin
    word_r <= ram_rd_data;
  end

  // Stage 2 sums and scaling
  sums_t   sums_new;
  scaled_t picked;
  scaled_t scaled_nxt;

  always_comb begin
    sums_new.sum1 = (s2_r.start[1] ? '0 : word_r.sum1) + SUM1_W'(s2_r.samp.q);
    sums_new.sum2 = (s2_r.start[2] ? '0 : word_r.sum2) + SUM2_W'(s2_r.samp.q);
    sums_new.sum3 = (s2_r.start[3] ? '0 : word_r.sum3) + SUM3_W'(s2_r.samp.q);
  end

  assign ram_wr_en   = s2_valid_r && (s2_r.samp.tier == '0);
  assign ram_wr_addr = s2_r.chan;
  assign ram_wr_data = sums_new;

  always_comb begin
    case (s2_r.samp.tier)
      2'd1: begin
        picked = SCALED_W'(word_r.sum1);
        scaled_nxt = times_181(picked) + scaled_t'(128);
      end
      2'd2: begin
        picked = SCALED_W'(word_r.sum2);
        scaled_nxt = picked + scaled_t'(1);
      end
      default: begin
        picked = SCALED_W'(word_r.sum3);
        scaled_nxt = times_181(picked) + scaled_t'(256);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    scaled_r <= scaled_nxt;
  end

  // Stage 3 shift, clip and queue
  scaled_t shifted;
  q_t      q_tier;
  samp_t   out_samp;

  always_comb begin
    case (s3_r.tier)
      2'd1: shifted = scaled_r >>> 8;
      2'd2: shifted = scaled_r >>> 1;
      default: shifted = scaled_r >>> 9;
    endcase
    if (shifted > scaled_t'(Q_MAX)) begin
      q_tier = q_t'(Q_MAX);
    end else if (shifted < scaled_t'(Q_MIN)) begin
      q_tier = q_t'(Q_MIN);
    end else begin
      q_tier = Q_W'(shifted);
    end
    out_samp = s3_r;
    if (s3_r.tier != '0) begin
      out_samp.q = q_tier;
    end
  end

  logic                push_ready;
  logic [CREDIT_W-1:0] out_level;

  igz_fifo #(
      .WIDTH($bits(samp_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_valid_r),
      .o_ready(push_ready),
      .i_data (out_samp),
      .o_valid(o_samp_valid),
      .i_ready(i_samp_ready),
      .o_data (o_samp),
      .o_level(out_level)
  );

  // Credits count the FIFO places not yet promised to an issued channel
  assign pop = o_samp_valid && i_samp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(issue) + CREDIT_W'(pop);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_held;
  logic out_held;
  logic [3:0] handshake;
  logic [CREDIT_W:0] in_flight;
  assign in_held = i_rst_n && i_samp_valid && !o_samp_ready;
  assign out_held = i_rst_n && o_samp_valid && !i_samp_ready;
  assign handshake = {i_samp_valid, o_samp_ready, o_samp_valid, i_samp_ready};
  assign in_flight = (CREDIT_W + 1)'(s1_valid_r) + (CREDIT_W + 1)'(s2_valid_r)
      + (CREDIT_W + 1)'(s3_valid_r);

  a_in_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_held |=> i_samp_valid);
  a_in_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_held |=> $stable(i_samp));
  a_in_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept |-> (i_samp.first == in_first));
  a_in_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_accept |-> (i_samp.last == in_last));
  a_in_tier_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept |-> (i_samp.tier == '0) && (i_samp.beam == '0));
  a_in_header_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept && !in_first |-> (i_samp.t == header_t_ext_r[TIME_W-1:0]) &&
      (i_samp.epoch == header_epoch_r) && (i_samp.count == header_count_r));
  a_time_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept && in_first && seen_r |-> (i_samp.t == header_t_ext_r[TIME_W-1:0] + 1'b1))
  else $error("igz_scr: sample time %0d after %0d", i_samp.t, header_t_ext_r[TIME_W-1:0]);
  a_out_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_held |=> o_samp_valid);
  a_out_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_held |=> $stable(o_samp));
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_samp_valid |-> !$isunknown(o_samp));
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> push_ready);
  a_credit_books :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CREDIT_W + 1)'(credit_r) + in_flight + (CREDIT_W + 1)'(out_level)
      == (CREDIT_W + 1)'(OUT_DEPTH));
  a_pass_holds_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_busy_r |-> !o_samp_ready);
  a_pass_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      pass_busy_r
  ) |-> (in_chan_r == '0));
  a_pass_tier_planned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_busy_r |-> (pass_tier_r != '0) && (pass_tier_r <= pass_top_r));
  // Sums of 2, 4 and 8 samples, redone in 32 bits so that a wrap of the
  // stored width shows in either direction. The bounds are plain compares
  // because Verilator 5.052 gets inside with a negative bound wrong.
  int sum_wide[3];
  always_comb begin
    sum_wide[0] = (s2_r.start[1] ? 0 : int'(word_r.sum1)) + int'(s2_r.samp.q);
    sum_wide[1] = (s2_r.start[2] ? 0 : int'(word_r.sum2)) + int'(s2_r.samp.q);
    sum_wide[2] = (s2_r.start[3] ? 0 : int'(word_r.sum3)) + int'(s2_r.samp.q);
  end

  a_sums_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_wr_en |-> (sum_wide[0] >= -16) && (sum_wide[0] <= 14) && (sum_wide[1] >= -32) &&
      (sum_wide[1] <= 28) && (sum_wide[2] >= -64) && (sum_wide[2] <= 56))
  else $error("igz_scr: sum of channel %0d outside its tier's range", ram_wr_addr);

  // A plan switch falls on a batch of the coarsest tier on either side,
  // 4 x 2^(T-1) decimated samples
  logic        [TIERS_W-1:0] switch_tiers;
  int unsigned               switch_grid;
  assign switch_tiers = (tiers_cur > tiers_r) ? tiers_cur : tiers_r;
  assign switch_grid  = (switch_tiers > TIERS_W'(1)) ? (4 << (switch_tiers - 1'b1)) : 4;

  a_epoch_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept && in_first && seen_r && new_epoch |-> ((32'(i_samp.t) % switch_grid) == 0))
  else $error("igz_scr: plan switch at sample time %0d, off its grid", $sampled(i_samp.t));
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(handshake));
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_samp_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !in_accept);

  c_pass_of_tier_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_issue && (pass_tier_r == 2'd3));
  c_input_held_by_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_samp_valid && pass_busy_r);
  c_pass_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_busy_r && !has_credit);
`endif

endmodule
