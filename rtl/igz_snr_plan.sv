// Plan fields, statistics restarts and blanking of the S/N search, taken at each sweep start.
module igz_snr_plan
  import igz_pkg::*;
#(
    parameter  int unsigned BEAMS    = 1,
    parameter  int unsigned TIERS    = 1,
    localparam int unsigned CONTEXTS = BEAMS * TIERS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_sweep_start,  // first beat of a sweep
    input  beam_t                i_ctx,          // beam at BEAMS > 1, tier at TIERS > 1
    input  logic                 i_epoch,
    input  logic                 i_restart,
    input  time_t                i_time,         // batch time of lane 0, in samples of the tier
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t                i_plan,         // only the S/N fields and the delays are used
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 o_clear,        // restart the context's statistics
    output logic                 o_sweep_blank,
    output logic  [CONTEXTS-1:0] o_blank,
    output logic  [   SNR_W-1:0] o_thr,
    output logic  [        15:0] o_floor,
    output logic  [         3:0] o_rate
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  typedef enum logic [1:0] {
    PH_STALE = 2'd0,
    PH_WARM  = 2'd1,
    PH_LIVE  = 2'd2
  } phase_e;

  // ==========================================================================
  // PHASE
  // ==========================================================================
  // A plan switch marks every beam or tier due for a restart, and each takes
  // it at its own next sweep, so a beam whose source is idle over a switch
  // still restarts when it comes back.
  localparam int unsigned CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned TIER_IDX_W = (TIERS > 1) ? $clog2(TIERS) : 1;

  logic                  started_r;
  logic                  epoch_r;
  logic   [CONTEXTS-1:0] due_r;
  logic   [CONTEXTS-1:0] due_nxt;
  phase_e                phase_r       [CONTEXTS];
  logic   [         7:0] warm_left_r   [CONTEXTS];
  time_t                 restart_t_r   [CONTEXTS];
  phase_e                phase_cur;
  logic   [         7:0] warm_left_cur;
  time_t                 restart_t_cur;
  phase_e                phase_nxt;
  logic   [         7:0] warm_left_nxt;
  logic   [   CTX_W-1:0] ctx;
  logic   [   SNR_W-1:0] thr_r;
  logic   [         7:0] warm_r;
  logic   [        15:0] floor_r;
  logic   [         3:0] rate_r;
  logic   [   DELAY_W:0] stale_len_r   [   TIERS];  // per tier, in its own samples
  logic   [   DELAY_W:0] stale_len_cur;
  logic                  new_epoch;
  logic                  restart;
  logic                  stale_done;
  logic                  stats_clear;
  logic                  blanked;
  logic                  sweep_blank_r;
  logic   [CONTEXTS-1:0] blank_r;
  time_t                 since_restart;

  assign ctx           = (CONTEXTS > 1) ? CTX_W'(i_ctx) : '0;
  assign phase_cur     = phase_r[ctx];
  assign warm_left_cur = warm_left_r[ctx];
  assign restart_t_cur = restart_t_r[ctx];

  if (TIERS > 1) begin : g_tier_window
    assign stale_len_cur = stale_len_r[TIER_IDX_W'(i_ctx)];
  end else begin : g_window
    assign stale_len_cur = stale_len_r[0];
  end

  assign new_epoch     = !started_r || (i_epoch != epoch_r);
  // A single context is due only before its first sweep, which is a new epoch anyway
  assign restart       = new_epoch || ((CONTEXTS > 1) && due_r[ctx]) || i_restart;
  assign since_restart = i_time - restart_t_cur;
  assign stale_done    = (phase_cur == PH_STALE) && (since_restart >= TIME_W'(stale_len_cur));

  always_comb begin
    due_nxt      = new_epoch ? '1 : due_r;
    due_nxt[ctx] = 1'b0;
  end

  always_comb begin
    phase_nxt     = phase_cur;
    warm_left_nxt = warm_left_cur;
    stats_clear   = 1'b0;
    if (restart) begin
      phase_nxt   = PH_STALE;
      stats_clear = 1'b1;
    end else if (stale_done) begin
      phase_nxt     = PH_WARM;
      warm_left_nxt = warm_r;
      stats_clear   = 1'b1;
    end
    if (phase_nxt == PH_WARM && warm_left_nxt == '0) begin
      phase_nxt = PH_LIVE;
    end
    blanked = (phase_nxt != PH_LIVE);
    if (phase_nxt == PH_WARM) begin
      warm_left_nxt = warm_left_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r     <= 1'b0;
      epoch_r       <= 1'b0;
      due_r         <= '1;
      sweep_blank_r <= 1'b1;
      blank_r       <= '1;
      for (int c = 0; c < CONTEXTS; c++) begin
        phase_r[c]     <= PH_STALE;
        warm_left_r[c] <= '0;
      end
    end else if (i_sweep_start) begin
      started_r        <= 1'b1;
      epoch_r          <= i_epoch;
      due_r            <= due_nxt;
      phase_r[ctx]     <= phase_nxt;
      warm_left_r[ctx] <= warm_left_nxt;
      sweep_blank_r    <= blanked;
      if ((TIERS > 1) && new_epoch) begin
        blank_r <= '1;
      end
      blank_r[ctx] <= blanked;
    end
  end

  // Tiers outside the plan in force are never swept, so their bits are masked
  if (TIERS > 1) begin : g_planned
    logic [TIERS-1:0] planned_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        planned_r <= TIERS'(1);
      end else if (i_sweep_start && new_epoch) begin
        for (int k = 0; k < TIERS; k++) begin
          planned_r[k] <= (TIERS_W'(k) < i_plan.tiers);
        end
      end
    end

    assign o_blank = blank_r & planned_r;
  end else begin : g_all_planned
    assign o_blank = blank_r;
  end

  // ==========================================================================
  // PLAN FIELDS
  // ==========================================================================
  // Plan fields and the restart time are data, loaded only at a sweep start
  always_ff @(posedge i_clk) begin
    if (i_sweep_start && new_epoch) begin
      thr_r   <= i_plan.snr_thr;
      warm_r  <= i_plan.snr_warm;
      floor_r <= i_plan.snr_floor;
      rate_r  <= i_plan.snr_rate;
      if (TIERS > 1) begin
        for (int k = 0; k < TIERS; k++) begin
          stale_len_r[k] <= (DELAY_W + 1)'(i_plan.tier[k].max_delay) + (DELAY_W + 1)'(16);
        end
      end else begin
        stale_len_r[0] <= (DELAY_W + 1)'(i_plan.max_delay) + (DELAY_W + 1)'(16);
      end
    end
    if (i_sweep_start && restart) begin
      restart_t_r[ctx] <= i_time;
    end
  end

  assign o_clear       = stats_clear;
  assign o_sweep_blank = sweep_blank_r;
  assign o_thr         = thr_r;
  assign o_floor       = floor_r;
  assign o_rate        = rate_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // A tier due for its restart after a switch already shows as blanked
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_live
    a_live_not_blanked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (phase_r[c] == PH_LIVE) && !((TIERS > 1) && due_r[c]) |-> !blank_r[c])
    else $error("igz_snr_plan: live phase of context %0d with its search blanked", c);
  end

  a_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_start |-> 32'(i_ctx) < CONTEXTS)
  else $error("igz_snr_plan: sweep of context %0d beyond the build", i_ctx);
`endif

endmodule
