// Threshold and reciprocal of one width's deviation.
module igz_snr_scale
  import igz_pkg::*;
#(
    parameter int unsigned DEV_W   = 22,
    parameter int unsigned THRS_W  = 23,
    parameter int unsigned RECIP_W = 16,
    parameter int unsigned SHIFT_W = 5
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [  DEV_W-1:0] i_dev,
    input  logic [  SNR_W-1:0] i_thr,
    output logic               o_busy,
    output logic               o_done,
    output logic [ THRS_W-1:0] o_thr_sigma,
    output logic [RECIP_W-1:0] o_recip,
    output logic [SHIFT_W-1:0] o_shift
);

  // ==========================================================================
  // PARAMETERS
  // ==========================================================================
  localparam int unsigned REM_W = DEV_W + 1;
  localparam int unsigned QUOT_W = RECIP_W + 2;  // bits 16 down to -1
  localparam int unsigned DIV_STEPS = QUOT_W / 2;
  localparam int unsigned THR_PROD_W = SNR_W + DEV_W;
  localparam int unsigned STEP_W = 4;
  localparam logic [THRS_W-1:0] THRS_MAX = '1;
  localparam logic [RECIP_W-1:0] RECIP_MAX = '1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_NORM,
    ST_DIVIDE,
    ST_FINISH
  } state_e;

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  state_e              state_r;
  state_e              state_nxt;
  logic   [STEP_W-1:0] step_r;
  logic                done_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE:   if (i_start) state_nxt = ST_NORM;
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
  // NORMALIZE
  // ==========================================================================
  logic [  DEV_W-1:0] dev_r;
  logic [  SNR_W-1:0] thr_r;
  logic [SHIFT_W-1:0] lead_one;
  logic [SHIFT_W-1:0] shift_r;
  logic               dev_zero_r;
  logic [  DEV_W-1:0] norm_r;

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == ST_IDLE) begin
      dev_r <= i_dev;
      thr_r <= i_thr;
    end
  end

  always_comb begin
    lead_one = '0;
    for (int unsigned i = 0; i < DEV_W; i++) begin
      if (dev_r[i]) lead_one = SHIFT_W'(i);
    end
  end

  // ==========================================================================
  // DIVIDE AND MULTIPLY
  // ==========================================================================
  // Two restoring steps per cycle give 2^37 / norm to one bit below the point
  logic [     REM_W-1:0] rem_r;
  logic [    QUOT_W-1:0] quot_r;
  logic [     REM_W-1:0] rem_nxt;
  logic [    QUOT_W-1:0] quot_nxt;
  logic [THR_PROD_W-1:0] thr_prod_r;
  logic [THR_PROD_W-1:0] thr_prod_nxt;
  logic [THR_PROD_W-1:0] mcand_r;
  logic [     SNR_W-1:0] mplier_r;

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
      dev_zero_r <= (dev_r == '0);
      norm_r     <= dev_r << (SHIFT_W'(DEV_W - 1) - lead_one);
      rem_r      <= REM_W'(1) << (DEV_W - 1);
      quot_r     <= '0;
      thr_prod_r <= '0;
      mcand_r    <= THR_PROD_W'(dev_r);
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
  logic [     RECIP_W:0] quot_int;

  assign thr_round = (thr_prod_r + THR_PROD_W'(128)) >> 8;
  assign quot_int  = quot_r[QUOT_W-1:1];

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FINISH) begin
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
  else $error("igz_snr_scale: start while busy");

  a_norm_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_DIVIDE && !dev_zero_r) |-> norm_r[DEV_W-1]);

  a_done_after_divide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_NORM) |-> ##(DIV_STEPS + 2) o_done);
`endif

endmodule
