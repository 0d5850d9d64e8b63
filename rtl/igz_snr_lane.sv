// Threshold, censored value, S/N product and best width of one lane.
module igz_snr_lane
  import igz_pkg::*;
#(
    parameter  int unsigned MEAN_W  = 22,
    parameter  int unsigned THRS_W  = 23,
    parameter  int unsigned RECIP_W = 16,
    parameter  int unsigned SHIFT_W = 5,
    localparam int unsigned DIFF_W  = MEAN_W + 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,       // one width of one DM
    input  logic        [WIDTH_CODE_W-1:0] i_width,
    input  logic signed [       BOX_W-1:0] i_box,
    input  logic signed [      MEAN_W-1:0] i_ref,
    input  logic        [      THRS_W-1:0] i_thr_sigma,
    input  logic        [      THRS_W-1:0] i_cut_lim,     // censoring level, both signs
    input  logic        [      THRS_W-1:0] i_far_lim,     // hold level, positive side only
    input  logic        [     RECIP_W-1:0] i_recip,
    input  logic        [     SHIFT_W-1:0] i_shift,
    input  logic                           i_cut_en,      // the update censors this group
    input  logic                           i_hit_en,      // entry and batch may give hits
    output logic signed [      DIFF_W-1:0] o_keep,        // two cycles after i_valid
    output logic        [      DIFF_W-1:0] o_mag,
    output logic                           o_cut,
    output logic                           o_far,
    output logic                           o_best_valid,  // five cycles after i_valid
    output logic        [WIDTH_CODE_W-1:0] o_best_width,
    output logic        [       SNR_W-1:0] o_best_snr
);

  // ==========================================================================
  // PARAMETERS
  // ==========================================================================
  localparam int unsigned STAT_FRAC = MEAN_W - BOX_W;
  localparam int unsigned DPOS_W = MEAN_W;  // positive differences only
  localparam int unsigned HALF_W = RECIP_W / 2;
  localparam int unsigned PP_W = DPOS_W + HALF_W;
  localparam int unsigned PROD_W = DPOS_W + RECIP_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;

  // ==========================================================================
  // CONTROL PIPELINE
  // ==========================================================================
  logic                    valid1_r;
  logic                    valid2_r;
  logic                    valid3_r;
  logic                    valid4_r;
  logic [WIDTH_CODE_W-1:0] width1_r;
  logic [WIDTH_CODE_W-1:0] width2_r;
  logic [WIDTH_CODE_W-1:0] width3_r;
  logic [WIDTH_CODE_W-1:0] width4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    width1_r <= i_width;
    width2_r <= width1_r;
    width3_r <= width2_r;
    width4_r <= width3_r;
  end

  // ==========================================================================
  // DIFFERENCE AND THRESHOLD (S1)
  // ==========================================================================
  diff_t               diff_nxt;
  diff_t               diff1_r;
  logic                above1_r;
  logic                over1_r;
  logic                under1_r;
  logic                far1_r;
  logic  [RECIP_W-1:0] recip1_r;
  logic  [SHIFT_W-1:0] shift1_r;
  logic                cut_en1_r;
  logic                hit_en1_r;

  assign diff_nxt = DIFF_W'($signed({i_box, STAT_FRAC'(0)})) - DIFF_W'(i_ref);

  always_ff @(posedge i_clk) begin
    diff1_r   <= diff_nxt;
    above1_r  <= diff_nxt > $signed({1'b0, i_thr_sigma});
    over1_r   <= diff_nxt > $signed({1'b0, i_cut_lim});
    under1_r  <= diff_nxt < -$signed({1'b0, i_cut_lim});
    far1_r    <= diff_nxt > $signed({1'b0, i_far_lim});
    recip1_r  <= i_recip;
    shift1_r  <= i_shift;
    cut_en1_r <= i_cut_en;
    hit_en1_r <= i_hit_en;
  end

  // ==========================================================================
  // CENSOR AND PARTIAL PRODUCTS (S2)
  // ==========================================================================
  logic                cut;
  logic  [ DPOS_W-1:0] dpos;
  diff_t               keep2_r;
  logic  [ DIFF_W-1:0] mag2_r;
  logic                cut2_r;
  logic                far2_r;
  logic  [   PP_W-1:0] pp_lo2_r;
  logic  [   PP_W-1:0] pp_hi2_r;
  logic  [SHIFT_W-1:0] shift2_r;
  logic                hit2_r;

  // A censored value leaves the sums, and the update adds a fixed magnitude for it
  assign cut  = cut_en1_r && (over1_r || under1_r);
  assign dpos = (diff1_r > 0) ? DPOS_W'(diff1_r) : '0;

  always_ff @(posedge i_clk) begin
    keep2_r  <= cut ? '0 : diff1_r;
    mag2_r   <= cut ? '0 : (diff1_r < 0) ? DIFF_W'(-diff1_r) : DIFF_W'(diff1_r);
    cut2_r   <= cut;
    far2_r   <= far1_r;
    pp_lo2_r <= PP_W'(dpos) * PP_W'(recip1_r[HALF_W-1:0]);
    pp_hi2_r <= PP_W'(dpos) * PP_W'(recip1_r[RECIP_W-1:HALF_W]);
    shift2_r <= shift1_r;
    hit2_r   <= hit_en1_r && above1_r;
  end

  assign o_keep = keep2_r;
  assign o_mag  = mag2_r;
  assign o_cut  = cut2_r;
  assign o_far  = far2_r;

  // ==========================================================================
  // PRODUCT (S3)
  // ==========================================================================
  logic [ PROD_W-1:0] prod3_r;
  logic [SHIFT_W-1:0] shift3_r;
  logic               hit3_r;

  // Rounding half up at bit 7 + shift is folded into the product sum
  always_ff @(posedge i_clk) begin
    prod3_r  <= PROD_W'(pp_lo2_r) + (PROD_W'(pp_hi2_r) << HALF_W) +
                (PROD_W'(1) << (SHIFT_W'(7) + shift2_r));
    shift3_r <= shift2_r;
    hit3_r <= hit2_r;
  end

  // ==========================================================================
  // SHIFT AND SATURATE (S4)
  // ==========================================================================
  logic [PROD_W-1:0] scaled;
  logic [ SNR_W-1:0] snr4_r;
  logic              hit4_r;

  assign scaled = (prod3_r >> 8) >> shift3_r;

  always_ff @(posedge i_clk) begin
    snr4_r <= (scaled > PROD_W'({SNR_W{1'b1}})) ? '1 : SNR_W'(scaled);
    hit4_r <= hit3_r;
  end

  // ==========================================================================
  // BEST WIDTH (S5)
  // ==========================================================================
  // A strictly higher S/N replaces the best, so ties go to the narrower width
  logic                    take;
  logic                    best_valid_r;
  logic [WIDTH_CODE_W-1:0] best_width_r;
  logic [       SNR_W-1:0] best_snr_r;

  assign take = hit4_r && ((width4_r == '0) || !best_valid_r || (snr4_r > best_snr_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_valid_r <= 1'b0;
    end else if (valid4_r) begin
      if (take) begin
        best_valid_r <= 1'b1;
      end else if (width4_r == '0) begin
        best_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid4_r && take) begin
      best_width_r <= width4_r;
      best_snr_r   <= snr4_r;
    end
  end

  assign o_best_valid = best_valid_r;
  assign o_best_width = best_width_r;
  assign o_best_snr   = best_snr_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Widths of a DM enter in order 0 to 4 on consecutive cycles
  a_width_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_width != WIDTH_CODE_W'(WIDTHS - 1)) |=>
      (i_valid && i_width == $past(
      i_width
  ) + 1'b1))
  else $error("igz_snr_lane: widths out of order");

  a_width_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !$past(
      i_valid
  )) |-> (i_width == '0));

  a_best_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid4_r && width4_r == WIDTH_CODE_W'(WIDTHS - 1)) |=> !$isunknown(
      o_best_valid
  ));
`endif

endmodule
