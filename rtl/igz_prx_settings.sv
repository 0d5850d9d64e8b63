// Front-end settings of the packet windows, registered once for every beam.
module igz_prx_settings
  import igz_pkg::*;
#(
    parameter int unsigned GAP_LIMIT = GAP_FILL_LIMIT
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, the windows read four fields
    input  fe_cfg_t  i_fe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output prx_cfg_t o_cfg
);

  localparam int unsigned TIMER_W = HOLD_TIMER_W;
  localparam int unsigned TOP_LOW_W = TIMER_W / 2;
  localparam int unsigned GAP_W = HOLD_GAP_W;
  localparam int unsigned RUN_LEN_W = HOLD_RUN_LEN_W;

  logic [TIMER_W-1:0] period_r;
  logic [TIMER_W-1:0] timeout_r;
  logic [TIMER_W-1:0] period_less_r;  // FE_PERIOD - 1
  logic [TOP_LOW_W:0] top_low_r;  // FE_PERIOD + FE_TIMEOUT in two halves
  logic [TIMER_W-TOP_LOW_W-1:0] top_high_r;
  logic [TIMER_W-1:0] top_sum_r;
  logic [TIMER_W-1:0] top_r;  // FE_PERIOD + FE_TIMEOUT
  logic [TIMER_W-1:0] top_less_r;  // FE_PERIOD + FE_TIMEOUT - 1
  logic top_zero_r;
  logic top_less_zero_r;
  logic period_less_zero_r;
  logic period_on_r;  // FE_PERIOD nonzero, in step with the sums above
  logic period_on_late_r;
  logic wd_cfg_on_r;
  logic wd_on_r;
  logic [GAP_W-1:0] gap_max_r;
  logic [RUN_LEN_W-1:0] run_needed_r;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_on_r <= 1'b0;
      period_on_late_r <= 1'b0;
      wd_cfg_on_r <= 1'b0;
      wd_on_r <= 1'b0;
    end else begin
      period_on_r <= (period_r != '0);
      period_on_late_r <= period_on_r;
      wd_cfg_on_r <= period_on_late_r;
      wd_on_r <= wd_cfg_on_r;
    end
  end

  // ==========================================================================
  // SUMS
  // ==========================================================================
  // Qualified by the control state above
  always_ff @(posedge i_clk) begin
    period_r <= TIMER_W'(i_fe_cfg.period);
    timeout_r <= TIMER_W'(i_fe_cfg.timeout);
    period_less_r <= period_r - 1'b1;
    period_less_zero_r <= (period_r == TIMER_W'(1));
    top_low_r <= period_r[TOP_LOW_W-1:0] + timeout_r[TOP_LOW_W-1:0];
    top_high_r <= period_r[TIMER_W-1:TOP_LOW_W] + timeout_r[TIMER_W-1:TOP_LOW_W];
    top_sum_r <= {top_high_r + top_low_r[TOP_LOW_W], top_low_r[TOP_LOW_W-1:0]};
    top_r <= top_sum_r;
    top_zero_r <= (top_sum_r == '0);
    top_less_r <= top_sum_r - 1'b1;
    top_less_zero_r <= (top_sum_r == TIMER_W'(1));

    gap_max_r <= (i_fe_cfg.gap_fill_max > GAP_W'(GAP_LIMIT)) ? GAP_W'(GAP_LIMIT) :
        i_fe_cfg.gap_fill_max;
    run_needed_r <= (i_fe_cfg.resync_run == '0) ? RUN_LEN_W'(1) : RUN_LEN_W'(i_fe_cfg.resync_run);
  end

  always_comb begin
    o_cfg = '0;
    o_cfg.top = top_r;
    o_cfg.top_less = top_less_r;
    o_cfg.period_less = period_less_r;
    o_cfg.top_zero = top_zero_r;
    o_cfg.top_less_zero = top_less_zero_r;
    o_cfg.period_less_zero = period_less_zero_r;
    o_cfg.on = wd_cfg_on_r;
    o_cfg.was_on = wd_on_r;
    o_cfg.gap_max = gap_max_r;
    o_cfg.run_needed = run_needed_r;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // One-expression form, also taken by the formal proof
  a_load_zero_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((top_zero_r == (top_r == '0)) &&
      (top_less_zero_r == (top_less_r == '0)) && (period_less_zero_r == (period_less_r == '0))));
`endif

endmodule
