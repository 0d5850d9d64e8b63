// Plan validation: largest coefficient, largest delay of each tier and the refusal cause.
module igz_regs_plan
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned NDM_MAX = 1024,
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1,
    localparam int unsigned RAM_ADDR_W = (NCHAN > 1) ? $clog2(NCHAN) : 1,
    localparam int unsigned MULT_W = DM0_W + 1,  // DM0 + NDM - 1
    localparam int unsigned PROD_W = COEF_W + MULT_W,
    localparam int unsigned DELAY_FULL_W = PROD_W - COEF_FRAC
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start,
    input  plan_t                                      i_plan,
    // COEF SCAN
    output logic                                       o_scan_req,
    output logic   [  RAM_ADDR_W-1:0]                  o_scan_addr,
    input  logic                                       i_scan_grant,
    input  coef_t                                      i_ram_q,       // registered RAM output
    // RESULT
    output logic                                       o_busy,
    output logic                                       o_done,
    output cause_e                                     o_cause,
    output logic   [DELAY_FULL_W-1:0]                  o_delay,       // tier 0
    // TIER LAYOUT, zero at TIERS = 1
    output logic   [ TIERS_LIMIT-1:0][DELAY_SAT_W-1:0] o_tier_delay,  // zero if not formed
    output logic   [ TIERS_LIMIT-1:0][      NDM_W-1:0] o_row_base,
    output word_t  [ TIERS_LIMIT-1:0]                  o_word_base
);

  localparam int unsigned STEP_W = $clog2(MULT_W + 1);
  localparam logic [PROD_W-1:0] ROUND_HALF = PROD_W'(1) << (COEF_FRAC - 1);
  localparam int unsigned DELAY_LIMIT = DEPTH / BEAMS - DELAY_MARGIN;  // a beam's share of the line
  localparam int unsigned BEAM_NDM = NDM_MAX / BEAMS;
  localparam int unsigned ROW_SUM_W = NDM_W + 2;  // NDM of four tiers
  localparam int unsigned REGION_SUM_W = TIER_REGION_W + 2;
  localparam int unsigned MARGIN_SUM_W = DELAY_SAT_W + 1;  // saturated delay plus the margin

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCAN,
    ST_DRAIN,
    ST_MULT,
    ST_ROUND,
    ST_CHECK
  } state_e;

  state_e                    state_r;
  state_e                    state_nxt;
  logic   [  RAM_ADDR_W-1:0] scan_addr_r;
  logic                      scan_q1_r;
  logic                      scan_q2_r;
  coef_t                     coef_max_r;
  logic   [      MULT_W-1:0] mult_r;
  logic   [      STEP_W-1:0] step_r;
  logic   [      PROD_W-1:0] prod_r;
  logic   [DELAY_FULL_W-1:0] delay_r;
  logic   [      MULT_W-1:0] last_dm;
  logic   [DELAY_FULL_W-1:0] rounded;
  logic                      scan_take;
  logic                      scan_last;
  logic   [      TIER_W-1:0] tier;  // tier whose delay is being formed
  logic                      tier_more;  // another tier follows it
  logic   [      MULT_W-1:0] tier_last_dm;  // last trial of the next tier
  logic                      tiers_bad;
  logic                      ndm_bad;
  logic                      rows_bad;
  logic                      region_bad;
  logic                      delay_bad;

  assign o_scan_req  = (state_r == ST_SCAN);
  assign o_scan_addr = scan_addr_r;
  assign scan_take   = o_scan_req && i_scan_grant;
  assign scan_last   = (scan_addr_r == RAM_ADDR_W'(NCHAN - 1));

  // Last trial of tier 0. A plan with DM0 + NDM of zero is refused for its
  // NDM anyway, and the multiplier is held at zero so MAX_DELAY reads 0
  // rather than a wrapped value.
  always_comb begin
    logic [MULT_W-1:0] trials;
    trials  = MULT_W'(i_plan.dm0) + MULT_W'(i_plan.ndm);
    last_dm = (trials == '0) ? '0 : trials - 1'b1;
  end

  function automatic logic [MULT_W-1:0] last_trial(logic [DM0_W-1:0] dm0, logic [NDM_W-1:0] ndm);
    logic [MULT_W-1:0] trials;
    trials = MULT_W'(dm0) + MULT_W'(ndm);
    return (trials == '0) ? '0 : trials - 1'b1;
  endfunction

  // A tier's region is a power of two of 256 to 2048 samples
  function automatic logic region_legal(logic [TIER_REGION_W-1:0] region);
    return (region == TIER_REGION_W'(REGION_MIN)) || (region == TIER_REGION_W'(2 * REGION_MIN)) ||
        (region == TIER_REGION_W'(4 * REGION_MIN)) || (region == TIER_REGION_W'(8 * REGION_MIN));
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_SCAN;
        end
      end
      ST_SCAN: begin
        if (scan_take && scan_last) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (!scan_q1_r && !scan_q2_r) begin
          state_nxt = ST_MULT;
        end
      end
      ST_MULT: begin
        if (step_r == '0) begin
          state_nxt = ST_ROUND;
        end
      end
      ST_ROUND: state_nxt = tier_more ? ST_MULT : ST_CHECK;
      ST_CHECK: state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      scan_q1_r <= 1'b0;
      scan_q2_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      scan_q1_r <= scan_take;
      scan_q2_r <= scan_q1_r;
    end
  end

  // ==========================================================================
  // LARGEST COEFFICIENT
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      scan_addr_r <= '0;
      coef_max_r  <= '0;
    end else begin
      if (scan_take && !scan_last) begin
        scan_addr_r <= scan_addr_r + 1'b1;
      end
      if (scan_q2_r && (i_ram_q > coef_max_r)) begin
        coef_max_r <= i_ram_q;
      end
    end
  end

  // ==========================================================================
  // LARGEST DELAY
  // ==========================================================================
  // Shift-and-add from the top multiplier bit, one bit per cycle, then the
  // next tier's trials are loaded while the last product is rounded
  assign rounded = DELAY_FULL_W'((prod_r + ROUND_HALF) >> COEF_FRAC);

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      ST_DRAIN: begin
        mult_r <= last_dm;
        step_r <= STEP_W'(MULT_W - 1);
        prod_r <= '0;
      end
      ST_MULT: begin
        prod_r <= {prod_r[PROD_W-2:0], 1'b0} + (mult_r[MULT_W-1] ? PROD_W'(coef_max_r) : '0);
        mult_r <= {mult_r[MULT_W-2:0], 1'b0};
        step_r <= step_r - 1'b1;
      end
      ST_ROUND: begin
        if (tier == '0) begin
          delay_r <= rounded;
        end
        if (tier_more) begin
          mult_r <= tier_last_dm;
          step_r <= STEP_W'(MULT_W - 1);
          prod_r <= '0;
        end
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // TIERS
  // ==========================================================================
  if (TIERS > 1) begin : g_tiers
    logic [ TIERS_LIMIT-1:0]                    planned;
    logic [     TIERS_W-1:0]                    walked;  // tiers whose delay is formed
    logic [ TIERS_LIMIT-1:0][        NDM_W-1:0] ndm;
    logic [ TIERS_LIMIT-1:0][        DM0_W-1:0] dm0;
    logic [ TIERS_LIMIT-1:0][TIER_REGION_W-1:0] region;
    logic [ TIERS_LIMIT-1:0][    ROW_SUM_W-1:0] row_sum;
    logic [ TIERS_LIMIT-1:0][ REGION_SUM_W-1:0] region_sum;
    logic [   ROW_SUM_W-1:0]                    rows_total;
    logic [REGION_SUM_W-1:0]                    regions_total;
    logic [ TIERS_LIMIT-1:0][    ROW_SUM_W-1:0] row_sum_r;
    logic [ TIERS_LIMIT-1:0][ REGION_SUM_W-1:0] region_sum_r;
    logic [   ROW_SUM_W-1:0]                    rows_total_r;
    logic [REGION_SUM_W-1:0]                    regions_total_r;
    logic [      TIER_W-1:0]                    tier_r;
    logic [ TIERS_LIMIT-1:0][  DELAY_SAT_W-1:0] tier_delay_r;
    logic [ TIERS_LIMIT-1:0]                    ndm_bad_tier;
    logic [ TIERS_LIMIT-1:0]                    region_bad_tier;
    logic [ TIERS_LIMIT-1:0]                    delay_bad_tier;

    // Planned fields, tier 0's trials from PLAN_NDM and PLAN_DM0
    always_comb begin
      for (int unsigned k = 0; k < TIERS_LIMIT; k++) begin
        planned[k] = (k < TIERS) && (k < 32'(i_plan.tiers));
        ndm[k]     = (k == 0) ? i_plan.ndm : i_plan.tier[k].ndm;
        dm0[k]     = (k == 0) ? i_plan.dm0 : i_plan.tier[k].dm0;
        region[k]  = i_plan.tier[k].region;
        if (!planned[k]) begin
          ndm[k]    = '0;
          dm0[k]    = '0;
          region[k] = '0;
        end
      end
    end

    // Tier 0 is formed even when PLAN_TIERS is zero, as MAX_DELAY always is
    always_comb begin
      if (i_plan.tiers == '0) begin
        walked = TIERS_W'(1);
      end else if (32'(i_plan.tiers) > TIERS) begin
        walked = TIERS_W'(TIERS);
      end else begin
        walked = i_plan.tiers;
      end
    end

    // Rows and regions below each tier
    always_comb begin
      rows_total    = '0;
      regions_total = '0;
      for (int unsigned k = 0; k < TIERS_LIMIT; k++) begin
        row_sum[k]    = rows_total;
        region_sum[k] = regions_total;
        rows_total    = rows_total + ROW_SUM_W'(ndm[k]);
        regions_total = regions_total + REGION_SUM_W'(region[k]);
      end
    end

    // The plan is frozen from APPLY on, so the sums settle during the scan
    always_ff @(posedge i_clk) begin
      if (state_r == ST_SCAN) begin
        row_sum_r       <= row_sum;
        region_sum_r    <= region_sum;
        rows_total_r    <= rows_total;
        regions_total_r <= regions_total;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tier_r <= '0;
      end else if (state_r == ST_SCAN) begin
        tier_r <= '0;
      end else if ((state_r == ST_ROUND) && tier_more) begin
        tier_r <= tier_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (state_r == ST_SCAN) begin
        tier_delay_r <= '0;
      end else if (state_r == ST_ROUND) begin
        tier_delay_r[tier_r] <= (rounded > DELAY_FULL_W'(DELAY_SAT_MAX)) ? DELAY_SAT_MAX :
            rounded[DELAY_SAT_W-1:0];
      end
    end

    assign tier = tier_r;
    assign tier_more = (32'(tier_r) + 1 < 32'(walked));
    assign tier_last_dm = last_trial(dm0[tier_r+1'b1], ndm[tier_r+1'b1]);

    // Checks of each planned tier
    always_comb begin
      for (int unsigned k = 0; k < TIERS_LIMIT; k++) begin
        ndm_bad_tier[k] = planned[k] && ((ndm[k][3:0] != '0) || (ndm[k] < NDM_W'(DM_PER_GROUP)) ||
                                         (ndm[k] > NDM_W'(NDM_MAX)));
        region_bad_tier[k] = planned[k] && !region_legal(region[k]);
        delay_bad_tier[k] = planned[k] &&
            ((MARGIN_SUM_W'(tier_delay_r[k]) + MARGIN_SUM_W'(DELAY_MARGIN)) >
             MARGIN_SUM_W'(region[k]));
      end
    end

    assign tiers_bad  = (i_plan.tiers == '0) || (32'(i_plan.tiers) > TIERS);
    assign ndm_bad    = |ndm_bad_tier;
    assign rows_bad   = (rows_total_r > ROW_SUM_W'(NDM_MAX));
    assign region_bad = (|region_bad_tier) || (regions_total_r > REGION_SUM_W'(DEPTH));
    assign delay_bad  = |delay_bad_tier;

    always_comb begin
      for (int unsigned k = 0; k < TIERS_LIMIT; k++) begin
        o_row_base[k]  = row_sum_r[k][NDM_W-1:0];
        o_word_base[k] = region_sum_r[k][$clog2(SAMP_PER_WORD)+:WORD_W];
      end
    end
    assign o_tier_delay = tier_delay_r;
  end else begin : g_one_tier
    assign tier = '0;
    assign tier_more = 1'b0;
    assign tier_last_dm = '0;
    assign tiers_bad = 1'b0;
    assign ndm_bad = (i_plan.ndm[3:0] != '0) || (i_plan.ndm < NDM_W'(DM_PER_GROUP)) ||
        (i_plan.ndm > NDM_W'(BEAM_NDM));
    assign rows_bad = 1'b0;
    assign region_bad = 1'b0;
    assign delay_bad = (delay_r > DELAY_FULL_W'(DELAY_LIMIT));
    assign o_tier_delay = '0;
    assign o_row_base = '0;
    assign o_word_base = '0;
  end

  // ==========================================================================
  // CAUSE
  // ==========================================================================
  always_comb begin
    o_cause = CAUSE_NONE;
    if ((i_plan.decim < 4'd1) || (i_plan.decim > 4'(DECIM_MAX))) begin
      o_cause = CAUSE_DECIM;
    end else if (tiers_bad) begin
      o_cause = CAUSE_TIERS;
    end else if (ndm_bad) begin
      o_cause = CAUSE_NDM;
    end else if (rows_bad) begin
      o_cause = CAUSE_ROWS;
    end else if (region_bad) begin
      o_cause = CAUSE_REGION;
    end else if ((i_plan.norm_shift < 4'd1) || (i_plan.norm_shift > 4'd12)) begin
      o_cause = CAUSE_NORM;
    end else if ((i_plan.sk_log2m < 4'd4) || (i_plan.sk_log2m > 4'd8) ||
                 (i_plan.sk_lo > i_plan.sk_hi)) begin
      o_cause = CAUSE_SK;
    end else if ((i_plan.span_max == '0) || (i_plan.span_max < 16'(i_plan.clus_w)) ||
                 (i_plan.storm_batches == '0)) begin
      o_cause = CAUSE_WINDOW;
    end else if ((i_plan.snr_rate < 4'd6) || (i_plan.snr_rate > 4'd10)) begin
      o_cause = CAUSE_RATE;
    end else if (delay_bad) begin
      o_cause = CAUSE_DELAY;
    end
  end

  assign o_busy  = (state_r != ST_IDLE);
  assign o_done  = (state_r == ST_CHECK);
  assign o_delay = delay_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_scan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scan_req |-> 32'(scan_addr_r) < NCHAN);
  a_plan_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE |=> state_r == ST_IDLE || $stable(i_plan));
  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_MULT |-> step_r < STEP_W'(MULT_W));
  if (TIERS > 1) begin : g_tier_assertions
    a_tier_walked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_MULT |-> 32'(g_tiers.tier_r) < 32'(g_tiers.walked));
  end
  // verilog_format: on
`endif

endmodule
