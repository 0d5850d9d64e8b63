// Noise statistics update of one group: width-1 mean and deviation, deviations of every width.
module igz_snr_upd
  import igz_pkg::*;
#(
    parameter int unsigned SUM_W   = 30,
    parameter int unsigned ABS_W   = 29,
    parameter int unsigned MEAN_W  = 22,
    parameter int unsigned DEV_W   = 22,
    parameter int unsigned LOW_W   = 10,
    parameter int unsigned AGE_W   = 11,
    parameter int unsigned RUN_W   = 2,
    parameter int unsigned OVER_W  = 7,
    parameter int unsigned FAR_MAX = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    // GROUP STATE AND PLAN
    input logic [AGE_W-1:0] i_age,  // updates since the statistics restart
    input logic [RUN_W-1:0] i_run,  // held updates in a row
    input logic [3:0] i_rate,
    input logic [15:0] i_floor,
    input logic signed [MEAN_W-1:0] i_mean,  // width-1 entry, rounded
    input logic [LOW_W-1:0] i_mean_low,  // fraction bits below the rounding
    input logic [DEV_W-1:0] i_dev,
    input logic [LOW_W-1:0] i_dev_low,
    input logic [DEV_W-1:0] i_cut_mag,  // magnitude a censored value adds
    // SUMS OF THE GROUP'S WIDTH-1 VALUES
    input logic signed [SUM_W-1:0] i_sum,
    input logic [ABS_W-1:0] i_abs,
    input logic [OVER_W-1:0] i_cut,  // values censored
    input logic [OVER_W-1:0] i_far,  // values over the hold level
    // RESULT
    output logic [AGE_W-1:0] o_age,  // with i_start
    output logic [RUN_W-1:0] o_run,
    output logic o_busy,
    output logic o_done,
    output logic [LOW_W-1:0] o_mean_low,
    output logic [LOW_W-1:0] o_dev_low,
    output logic [WIDTHS-1:0][MEAN_W-1:0] o_ref,
    output logic [WIDTHS-1:0][DEV_W-1:0] o_dev
);

  // ==========================================================================
  // PARAMETERS
  // ==========================================================================
  localparam int unsigned MX_W = MEAN_W + LOW_W;  // signed, Q.16
  localparam int unsigned DX_W = DEV_W + LOW_W;  // unsigned, Q.16
  localparam int unsigned GX_W = SUM_W + 5;
  localparam int unsigned ASUM_W = ABS_W + 1;
  localparam int unsigned PROD_W = ASUM_W + 15;
  localparam int unsigned ROOT_PROD_W = DEV_W + 17;
  localparam int unsigned STAGES = 9;
  localparam int unsigned HOLD_AGE = 8;  // younger estimates can be far too low to hold on
  localparam logic [DEV_W-1:0] DEV_MAX = '1;
  localparam logic [DX_W-1:0] DX_MAX = {DEV_MAX, LOW_W'(0)};
  localparam logic [RUN_W-1:0] RUN_LAST = '1;

  // ==========================================================================
  // STAGE VALIDS
  // ==========================================================================
  logic [STAGES-1:0] stage_r;  // bit n: stage n+1 holds the group

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_start};
    end
  end

  assign o_busy = (stage_r != '0);
  assign o_done = stage_r[STAGES-1];

  // ==========================================================================
  // DECISIONS (S0)
  // ==========================================================================
  logic                     aged;
  logic                     ready;
  logic                     restart;
  logic                     at_cap;
  logic                     held;
  logic        [       3:0] lead_age;
  logic        [       3:0] rate;
  logic        [ AGE_W-1:0] age_cap;
  logic signed [MEAN_W-1:0] ref0;
  logic signed [  GX_W-1:0] gmean_x;
  logic signed [  MX_W-1:0] mean_x;
  logic        [  DX_W-1:0] dev_x;

  // Below the floor the entry starts again as if it had no age, so a group
  // whose first sweeps were all fill cannot stay at zero deviation
  assign aged = (i_age >= AGE_W'(2));
  assign ready = aged && (i_dev >= {i_floor, 6'd0});
  assign restart = aged && !ready;
  assign age_cap = AGE_W'(1) << i_rate;
  assign at_cap = (i_age >= age_cap);

  // One-sided hold, only once the estimate has settled and never a fourth time in a row
  assign held    = ready && (i_age >= AGE_W'(HOLD_AGE)) && (i_far != '0) &&
                   (i_far <= OVER_W'(FAR_MAX)) &&
                   (i_run != RUN_LAST);

  always_comb begin
    lead_age = '0;
    for (int unsigned i = 1; i < AGE_W; i++) begin
      if (i_age[i]) lead_age = 4'(i);
    end
    rate = (lead_age > i_rate) ? i_rate : lead_age;
  end

  assign ref0    = (i_age == '0) ? '0 : i_mean;
  assign gmean_x = (GX_W'(ref0) <<< LOW_W) + (GX_W'(i_sum) <<< 4);

  // The stored entry is rounded, so the bits above the fraction lose the
  // carry that rounding added
  assign mean_x  = {i_mean - MEAN_W'(i_mean_low[LOW_W-1]), i_mean_low};
  assign dev_x   = {i_dev - DEV_W'(i_dev_low[LOW_W-1]), i_dev_low};

  assign o_age   = restart ? AGE_W'(1) : at_cap ? age_cap : i_age + 1'b1;
  assign o_run   = held ? i_run + 1'b1 : '0;

  logic signed [  GX_W-1:0] gmean_x1_r;
  logic signed [  MX_W-1:0] mean_x1_r;
  logic        [  DX_W-1:0] dev_x1_r;
  logic        [ ABS_W-1:0] abs1_r;
  logic        [OVER_W-1:0] cut1_r;
  logic        [ DEV_W-1:0] cut_mag1_r;
  logic                     ready1_r;
  logic                     held1_r;
  logic        [       3:0] rate1_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      gmean_x1_r <= gmean_x;
      mean_x1_r  <= mean_x;
      dev_x1_r   <= dev_x;
      abs1_r     <= i_abs;
      cut1_r     <= i_cut;
      cut_mag1_r <= i_cut_mag;
      ready1_r   <= ready;
      held1_r    <= held;
      rate1_r    <= rate;
    end
  end

  // ==========================================================================
  // ABSOLUTE SUM (S1)
  // ==========================================================================
  logic [ASUM_W-1:0] asum2_r;
  logic [ASUM_W-1:0] cut_total;

  always_comb begin
    cut_total = '0;
    for (int unsigned i = 0; i < OVER_W; i++) begin
      if (cut1_r[i]) cut_total = cut_total + (ASUM_W'(cut_mag1_r) << i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      asum2_r <= ASUM_W'(abs1_r) + cut_total;
    end
  end

  // ==========================================================================
  // GROUP DEVIATION (S2, S3)
  // ==========================================================================
  // Censored sums take 22561 (2^14 / 0.72620) and plain sums 20534 (sqrt(pi / 2)
  // in 2.14). Both share the terms 2^14 + 2^12 + 2^5, and the rest is muxed.
  logic [PROD_W-1:0] prod_common3_r;
  logic [PROD_W-1:0] prod_rest3_r;
  logic [PROD_W-1:0] prod_sum;
  logic [PROD_W-1:0] gdev_full;
  logic [  DX_W-1:0] gdev_x4_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      prod_common3_r <= (PROD_W'(asum2_r) << 14) + (PROD_W'(asum2_r) << 12) +
                        (PROD_W'(asum2_r) << 5);
      if (ready1_r) begin
        prod_rest3_r <= (PROD_W'(asum2_r) << 11) + PROD_W'(asum2_r);
      end else begin
        prod_rest3_r <= (PROD_W'(asum2_r) << 4) + (PROD_W'(asum2_r) << 2) + (PROD_W'(asum2_r) << 1);
      end
    end
  end

  assign prod_sum  = prod_common3_r + prod_rest3_r + PROD_W'(1 << (LOW_W - 1));
  assign gdev_full = prod_sum >> LOW_W;

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      gdev_x4_r <= (gdev_full > PROD_W'(DX_MAX)) ? DX_MAX : DX_W'(gdev_full);
    end
  end

  // ==========================================================================
  // RUNNING UPDATE (S4, S5)
  // ==========================================================================
  localparam int unsigned MSTEP_W = GX_W + 1;
  localparam int unsigned DSTEP_W = DX_W + 2;

  logic signed [MSTEP_W-1:0] half;
  logic signed [MSTEP_W-1:0] mean_step5_r;
  logic signed [DSTEP_W-1:0] dev_step5_r;
  logic signed [MSTEP_W-1:0] mean_next;
  logic signed [DSTEP_W-1:0] dev_next;
  logic signed [   MX_W-1:0] mean_x6_r;
  logic        [   DX_W-1:0] dev_x6_r;

  assign half = (rate1_r == '0) ? '0 : MSTEP_W'(1) <<< (rate1_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      mean_step5_r <= MSTEP_W'(gmean_x1_r) - MSTEP_W'(mean_x1_r) + half;
      dev_step5_r  <= $signed({2'b00, gdev_x4_r}) - $signed({2'b00, dev_x1_r}) + DSTEP_W'(half);
    end
  end

  assign mean_next = MSTEP_W'(mean_x1_r) + (mean_step5_r >>> rate1_r);
  assign dev_next  = $signed({2'b00, dev_x1_r}) + (dev_step5_r >>> rate1_r);

  always_ff @(posedge i_clk) begin
    if (stage_r[4]) begin
      if (held1_r) begin
        mean_x6_r <= mean_x1_r;
        dev_x6_r  <= dev_x1_r;
      end else if (ready1_r) begin
        mean_x6_r <= MX_W'(mean_next);
        dev_x6_r  <= DX_W'(dev_next);
      end else begin
        mean_x6_r <= MX_W'(gmean_x1_r);
        dev_x6_r  <= gdev_x4_r;
      end
    end
  end

  // ==========================================================================
  // ROUNDING (S6)
  // ==========================================================================
  logic signed [  MX_W-1:0] mean_round;
  logic        [  DX_W-1:0] dev_round;
  logic signed [MEAN_W-1:0] mean7_r;
  logic        [ DEV_W-1:0] dev7_r;

  assign mean_round = mean_x6_r + MX_W'(1 << (LOW_W - 1));
  assign dev_round  = dev_x6_r + DX_W'(1 << (LOW_W - 1));

  always_ff @(posedge i_clk) begin
    if (stage_r[5]) begin
      mean7_r    <= MEAN_W'(mean_round >>> LOW_W);
      dev7_r     <= DEV_W'(dev_round >> LOW_W);
      o_mean_low <= mean_x6_r[LOW_W-1:0];
      o_dev_low  <= dev_x6_r[LOW_W-1:0];
    end
  end

  // ==========================================================================
  // DEVIATION PER WIDTH (S7, S8)
  // ==========================================================================
  // Width codes 1 and 3 scale by sqrt(2) and sqrt(8) in 2.14 (23170 and
  // 46341); codes 0, 2 and 4 are exact shifts.
  logic [ROOT_PROD_W-1:0] root2_hi8_r;
  logic [ROOT_PROD_W-1:0] root2_lo8_r;
  logic [ROOT_PROD_W-1:0] root8_hi8_r;
  logic [ROOT_PROD_W-1:0] root8_lo8_r;
  logic signed [MEAN_W-1:0] mean8_r;
  logic [DEV_W-1:0] dev8_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[6]) begin
      root2_hi8_r <= (ROOT_PROD_W'(dev7_r) << 14) + (ROOT_PROD_W'(dev7_r) << 12) +
                     (ROOT_PROD_W'(dev7_r) << 11);
      root2_lo8_r <= (ROOT_PROD_W'(dev7_r) << 9) + (ROOT_PROD_W'(dev7_r) << 7) +
                     (ROOT_PROD_W'(dev7_r) << 1);
      root8_hi8_r <= (ROOT_PROD_W'(dev7_r) << 15) + (ROOT_PROD_W'(dev7_r) << 13) +
                     (ROOT_PROD_W'(dev7_r) << 12) + (ROOT_PROD_W'(dev7_r) << 10);
      root8_lo8_r <= (ROOT_PROD_W'(dev7_r) << 8) + (ROOT_PROD_W'(dev7_r) << 2) +
                     ROOT_PROD_W'(dev7_r);
      mean8_r <= mean7_r;
      dev8_r <= dev7_r;
    end
  end

  function automatic logic [DEV_W-1:0] dev_limit(logic [ROOT_PROD_W-1:0] value);
    dev_limit = (value > ROOT_PROD_W'(DEV_MAX)) ? DEV_MAX : DEV_W'(value);
  endfunction

  logic [ROOT_PROD_W-1:0] root2_round;
  logic [ROOT_PROD_W-1:0] root8_round;

  assign root2_round = (root2_hi8_r + root2_lo8_r + ROOT_PROD_W'(1 << 13)) >> 14;
  assign root8_round = (root8_hi8_r + root8_lo8_r + ROOT_PROD_W'(1 << 13)) >> 14;

  always_ff @(posedge i_clk) begin
    if (stage_r[7]) begin
      o_dev[0] <= dev8_r;
      o_dev[1] <= dev_limit(root2_round);
      o_dev[2] <= dev_limit(ROOT_PROD_W'(dev8_r) << 1);
      o_dev[3] <= dev_limit(root8_round);
      o_dev[4] <= dev_limit(ROOT_PROD_W'(dev8_r) << 2);
      for (int c = 0; c < WIDTHS; c++) begin
        o_ref[c] <= mean8_r <<< c;
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("igz_snr_upd: start while busy");

  a_rate_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !$isunknown(
      {i_rate, i_age, i_run}
  ));

  a_gmean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start && !$isunknown(
      gmean_x
  )) |-> (gmean_x == GX_W'(MX_W'(gmean_x))))
  else $error("igz_snr_upd: group mean out of range");

  a_asum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stage_r[0] && !$isunknown(
      cut1_r
  )) |-> (cut1_r <= OVER_W'(DM_PER_GROUP * LANES)));

  a_mean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_r[4] && ready1_r && !held1_r) |-> (mean_next == MSTEP_W'(MX_W'(mean_next))))
  else $error("igz_snr_upd: mean update out of range");

  a_dev_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_r[4] && ready1_r && !held1_r) |->
      (dev_next >= 0 && dev_next <= $signed(
      {2'b00, DX_MAX}
  )))
  else $error("igz_snr_upd: deviation update out of range");

  a_ref_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[7] |->
      ((mean8_r <<< (WIDTHS - 1)) >>> (WIDTHS - 1)) == mean8_r)
  else $error("igz_snr_upd: mean of width %0d out of range", WIDTHS);
`endif

endmodule
