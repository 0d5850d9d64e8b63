// Noise statistics update of one width: mean, deviation, threshold and reciprocal.
module igz_snr_upd
  import igz_pkg::*;
#(
    parameter int unsigned SUM_W    = 29,
    parameter int unsigned ABS_W    = 28,
    parameter int unsigned MEAN_W   = 22,
    parameter int unsigned DEV_W    = 22,
    parameter int unsigned THRS_W   = 23,
    parameter int unsigned RECIP_W  = 16,
    parameter int unsigned SHIFT_W  = 5,
    parameter int unsigned AGE_W    = 3,
    parameter int unsigned OVER_W   = 7,
    parameter int unsigned HELD_MAX = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic        [  AGE_W-1:0] i_age,        // updates since the statistics restart
    input  logic signed [ MEAN_W-1:0] i_ref,
    input  logic signed [ MEAN_W-1:0] i_mean,
    input  logic        [  DEV_W-1:0] i_dev,
    input  logic signed [  SUM_W-1:0] i_sum,
    input  logic        [  ABS_W-1:0] i_abs,
    input  logic        [  SNR_W-1:0] i_thr,
    input  logic        [ OVER_W-1:0] i_over,       // values over the threshold
    output logic                      o_busy,
    output logic                      o_done,
    output logic signed [ MEAN_W-1:0] o_mean,
    output logic        [  DEV_W-1:0] o_dev,
    output logic        [ THRS_W-1:0] o_thr_sigma,
    output logic        [RECIP_W-1:0] o_recip,
    output logic        [SHIFT_W-1:0] o_shift
);

  // ==========================================================================
  // PARAMETERS
  // ==========================================================================
  localparam int unsigned CAL_W = 15;
  localparam logic [CAL_W-1:0] CAL = CAL_W'(20534);  // sqrt(pi/2), unsigned 2.14
  localparam int unsigned CAL_FRAC = 14;
  localparam int unsigned GDEV_PROD_W = DEV_W + CAL_W;
  localparam int unsigned RATE_MAX = 6;  // running weight settles at 1/64
  localparam int unsigned RATE_W = 3;
  localparam int unsigned REM_W = DEV_W + 1;
  localparam int unsigned QUOT_W = RECIP_W + 2;  // bits 16 down to -1
  localparam int unsigned DIV_STEPS = QUOT_W / 2;
  localparam int unsigned THR_PROD_W = SNR_W + DEV_W;
  localparam int unsigned STEP_W = 4;
  localparam logic [DEV_W-1:0] DEV_MAX = '1;
  localparam logic [THRS_W-1:0] THRS_MAX = '1;
  localparam logic [RECIP_W-1:0] RECIP_MAX = '1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GDEV,
    ST_BLEND,
    ST_NORM,
    ST_DIVIDE,
    ST_FINISH
  } state_e;

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  state_e state_r;
  state_e state_nxt;
  logic [STEP_W-1:0] step_r;
  logic done_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE:   if (i_start) state_nxt = ST_GDEV;
      ST_GDEV:   state_nxt = ST_BLEND;
      ST_BLEND:  state_nxt = ST_NORM;
      ST_NORM:   state_nxt = ST_DIVIDE;
      ST_DIVIDE: if (step_r == STEP_W'(DIV_STEPS - 1)) state_nxt = ST_FINISH;
      ST_FINISH: state_nxt = ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r  <= '0;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r  <= (state_r == ST_DIVIDE) ? step_r + 1'b1 : '0;
      done_r  <= (state_r == ST_FINISH);
    end
  end

  assign o_busy = (state_r != ST_IDLE);
  assign o_done = done_r;

  // ==========================================================================
  // GROUP MEAN AND ABSOLUTE DEVIATION
  // ==========================================================================
  logic signed [MEAN_W+1:0] gmean_nxt;
  logic        [ DEV_W-1:0] gmad_nxt;
  logic signed [MEAN_W-1:0] gmean_r;
  logic        [ DEV_W-1:0] gmad_r;
  logic                     blend_r;
  logic                     hold_nxt;
  logic                     hold_r;
  logic        [RATE_W-1:0] rate_r;
  logic signed [MEAN_W-1:0] mean_r;
  logic        [ DEV_W-1:0] dev_r;
  logic        [ SNR_W-1:0] thr_r;
  logic signed [   SUM_W:0] sum_round;
  logic        [   ABS_W:0] abs_round;

  // Weight 2^-rate with rate = floor(log2(age)), at most 6, is close to a plain
  // average over the first updates and settles at 1/64
  logic        [RATE_W-1:0] age_rate;

  always_comb begin
    age_rate = '0;
    for (int unsigned i = 1; i < AGE_W; i++) begin
      if (i_age[i]) age_rate = RATE_W'(i);
    end
    if (age_rate > RATE_W'(RATE_MAX)) age_rate = RATE_W'(RATE_MAX);
  end

  always_comb begin
    sum_round = (SUM_W + 1)'(i_sum) + (SUM_W + 1)'(32);
    abs_round = (ABS_W + 1)'(i_abs) + (ABS_W + 1)'(32);
    gmean_nxt = (MEAN_W + 2)'(i_ref) + (MEAN_W + 2)'(sum_round >>> 6);
    gmad_nxt  = DEV_W'(abs_round >> 6);
  end

  // Keep the entry when one to half of the values pass the threshold, because
  // they are a pulse that must not feed its own threshold. Over half of them
  // mean the level has moved, and the update goes ahead.
  assign hold_nxt = (i_age >= AGE_W'(2)) && (i_over != '0) && (i_over <= OVER_W'(HELD_MAX));

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == ST_IDLE) begin
      gmean_r <= MEAN_W'(gmean_nxt);
      gmad_r  <= gmad_nxt;
      blend_r <= (i_age >= AGE_W'(2));
      hold_r  <= hold_nxt;
      rate_r  <= age_rate;
      mean_r  <= i_mean;
      dev_r   <= i_dev;
      thr_r   <= i_thr;
    end
  end

  // ==========================================================================
  // CALIBRATED DEVIATION
  // ==========================================================================
  logic [GDEV_PROD_W-1:0] gdev_prod_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_GDEV) begin
      gdev_prod_r <= GDEV_PROD_W'(gmad_r) * GDEV_PROD_W'(CAL) + GDEV_PROD_W'(1 << (CAL_FRAC - 1));
    end
  end

  // ==========================================================================
  // RUNNING UPDATE
  // ==========================================================================
  logic        [GDEV_PROD_W-1:0] gdev_round;
  logic        [      DEV_W-1:0] gdev;
  logic signed [     MEAN_W+1:0] half;  // rounds the step half up
  logic signed [     MEAN_W+1:0] mean_step;
  logic signed [      DEV_W+1:0] dev_step;
  logic signed [     MEAN_W+1:0] mean_nxt;
  logic signed [      DEV_W+1:0] dev_nxt;
  logic signed [     MEAN_W-1:0] mean_new_r;
  logic        [      DEV_W-1:0] dev_new_r;

  always_comb begin
    half = $signed((MEAN_W + 2)'(1)) <<< (rate_r - 1'b1);
    gdev_round = gdev_prod_r >> CAL_FRAC;
    gdev = (gdev_round > GDEV_PROD_W'(DEV_MAX)) ? DEV_MAX : DEV_W'(gdev_round);
    mean_step = ($signed((MEAN_W + 2)'(gmean_r)) - $signed((MEAN_W + 2)'(mean_r)) + half) >>>
        rate_r;
    dev_step = ($signed({2'b00, gdev}) - $signed({2'b00, dev_r}) + half) >>> rate_r;
    mean_nxt = $signed((MEAN_W + 2)'(mean_r)) + mean_step;
    dev_nxt = $signed({2'b00, dev_r}) + dev_step;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_BLEND) begin
      // A held entry recomputes its threshold and reciprocal from the same
      // deviation. SNR_THR only changes with a new epoch, which restarts the
      // statistics, so they come out equal to the stored fields.
      if (hold_r) begin
        mean_new_r <= mean_r;
        dev_new_r  <= dev_r;
      end else if (blend_r) begin
        mean_new_r <= MEAN_W'(mean_nxt);
        dev_new_r  <= DEV_W'(dev_nxt);
      end else begin
        mean_new_r <= gmean_r;
        dev_new_r  <= gdev;
      end
    end
  end

  // ==========================================================================
  // NORMALIZE
  // ==========================================================================
  logic [SHIFT_W-1:0] lead_one;
  logic [SHIFT_W-1:0] shift_r;
  logic               dev_zero_r;
  logic [  DEV_W-1:0] norm_r;

  always_comb begin
    lead_one = '0;
    for (int unsigned i = 0; i < DEV_W; i++) begin
      if (dev_new_r[i]) lead_one = SHIFT_W'(i);
    end
  end

  // ==========================================================================
  // DIVIDE AND MULTIPLY
  // ==========================================================================
  // Two restoring steps per cycle give 2^37 / norm to one bit below the point
  logic [REM_W-1:0] rem_r;
  logic [QUOT_W-1:0] quot_r;
  logic [REM_W-1:0] rem_nxt;
  logic [QUOT_W-1:0] quot_nxt;
  logic [THR_PROD_W-1:0] thr_prod_r;
  logic [THR_PROD_W-1:0] thr_prod_nxt;
  logic [THR_PROD_W-1:0] mcand_r;
  logic [SNR_W-1:0] mplier_r;

  always_comb begin
    rem_nxt  = rem_r;
    quot_nxt = quot_r;
    for (int unsigned i = 0; i < 2; i++) begin
      if (rem_nxt >= REM_W'(norm_r)) begin
        rem_nxt  = rem_nxt - REM_W'(norm_r);
        quot_nxt = {quot_nxt[QUOT_W-2:0], 1'b1};
      end else begin
        quot_nxt = {quot_nxt[QUOT_W-2:0], 1'b0};
      end
      rem_nxt = {rem_nxt[REM_W-2:0], 1'b0};
    end
    thr_prod_nxt = thr_prod_r;
    if (mplier_r[0]) thr_prod_nxt = thr_prod_nxt + mcand_r;
    if (mplier_r[1]) thr_prod_nxt = thr_prod_nxt + (mcand_r << 1);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_NORM) begin
      shift_r    <= lead_one;
      dev_zero_r <= (dev_new_r == '0);
      norm_r     <= dev_new_r << (SHIFT_W'(DEV_W - 1) - lead_one);
      rem_r      <= REM_W'(1) << (DEV_W - 1);
      quot_r     <= '0;
      thr_prod_r <= '0;
      mcand_r    <= THR_PROD_W'(dev_new_r);
      mplier_r   <= thr_r;
    end else if (state_r == ST_DIVIDE) begin
      rem_r      <= rem_nxt;
      quot_r     <= quot_nxt;
      thr_prod_r <= thr_prod_nxt;
      mcand_r    <= mcand_r << 2;
      mplier_r   <= mplier_r >> 2;
    end
  end

  // ==========================================================================
  // RESULTS
  // ==========================================================================
  logic [THR_PROD_W-1:0] thr_round;
  logic [RECIP_W:0] quot_int;

  assign thr_round = (thr_prod_r + THR_PROD_W'(128)) >> 8;
  assign quot_int  = quot_r[QUOT_W-1:1];

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FINISH) begin
      o_mean      <= mean_new_r;
      o_dev       <= dev_new_r;
      o_thr_sigma <= (thr_round > THR_PROD_W'(THRS_MAX)) ? THRS_MAX : THRS_W'(thr_round);
      if (dev_zero_r || quot_int[RECIP_W]) begin
        o_recip <= RECIP_MAX;
      end else begin
        o_recip <= quot_int[RECIP_W-1:0];
      end
      o_shift <= dev_zero_r ? '0 : shift_r;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE))
  else $error("igz_snr_upd: start while busy");

  a_gmean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start && !$isunknown(
      gmean_nxt
  )) |-> (gmean_nxt == (MEAN_W + 2)'(MEAN_W'(gmean_nxt))))
  else $error("igz_snr_upd: group mean out of range");

  a_norm_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_DIVIDE && !dev_zero_r) |-> norm_r[DEV_W-1]);

  a_blend_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BLEND && blend_r) |->
      (dev_nxt >= 0 && dev_nxt <= (DEV_W + 2)'({2'b00, DEV_MAX})))
  else $error("igz_snr_upd: deviation update out of range");

  a_blend_mean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BLEND && blend_r) |-> (mean_nxt == (MEAN_W + 2)'(MEAN_W'(mean_nxt))))
  else $error("igz_snr_upd: mean update out of range");
`endif

endmodule
