// Hold timeout of the packet window: the deadline of E and the timeout fills.
module igz_prx_deadline
  import igz_pkg::*;
#(
    parameter  int unsigned STEP_W = 5,  // numbers released by one decision
    localparam int unsigned GAP_W  = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, this unit reads two fields
    input  fe_cfg_t              i_fe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  plan_t                i_plan,
    input  logic                 i_plan_active,
    input  logic                 i_trig_pending,
    input  logic    [ GAP_W-1:0] i_gap_max,
    // SEQUENCE
    input  logic                 i_e_valid,
    input  logic                 i_quiet,         // no decision under way or being released
    input  logic                 i_fills_full,
    input  logic                 i_rebase,        // E follows a packet sent now
    input  logic                 i_arrive,        // the packet numbered E arrives
    input  logic    [STEP_W-1:0] i_step,          // numbers that leave the window
    input  logic                 i_sent_data,     // a packet enters the release queue
    output logic                 o_timeout_on,    // FE_PERIOD nonzero
    output logic                 o_expired,       // the deadline of E has passed
    output logic                 o_fire           // timeout fill for E
);

  localparam int unsigned TIMER_W = 25;
  localparam int unsigned TOP_LOW_W = TIMER_W / 2;

  // ==========================================================================
  // STATE
  // ==========================================================================
  // Settings, registered so that they stay off the decision paths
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

  // The deadline of E is timer_r + owed_r x FE_PERIOD cycles away
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic timer_zero_r;
  logic timer_zero_nxt;
  logic [STEP_W-1:0] owed_r;
  logic [STEP_W-1:0] owed_nxt;

  // ==========================================================================
  // TIMEOUT FILLS
  // ==========================================================================
  logic wd_may_fill;
  logic expired;
  logic fire;

  assign expired = i_e_valid && wd_cfg_on_r && wd_on_r && timer_zero_r && (owed_r == '0);
  assign fire = expired && i_quiet && wd_may_fill && !i_fills_full;

  // Fill limit, with wd_run cleared by every packet that enters the release queue
  igz_fill_limit u_fill_limit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_plan        (i_plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .i_gap_max     (i_gap_max),
      .i_clear       (i_sent_data),
      .i_fill        (fire),
      .o_may_fill    (wd_may_fill)
  );

  assign o_timeout_on = wd_cfg_on_r;
  assign o_expired = expired;
  assign o_fire = fire;

  // ==========================================================================
  // DEADLINE OF E
  // ==========================================================================
  // A packet that arrives as E is due at once, a number sent by a slide or a
  // resynchronization is due when it is sent, and every other number one
  // FE_PERIOD after the one before it. A fill is made only at a deadline, so
  // its successors count whole periods from there. The zero flag of the timer
  // is registered beside it to keep the 25-bit compare off the fill decision.
  always_comb begin
    timer_nxt = timer_r;
    timer_zero_nxt = timer_zero_r;
    owed_nxt = owed_r;
    if (wd_cfg_on_r && !wd_on_r) begin
      timer_nxt = top_r;
      timer_zero_nxt = top_zero_r;
      owed_nxt = '0;
    end else if (i_rebase) begin
      timer_nxt = top_less_r;
      timer_zero_nxt = top_less_zero_r;
      owed_nxt = '0;
    end else if (i_arrive) begin
      timer_nxt = top_less_r;
      timer_zero_nxt = top_less_zero_r;
      owed_nxt = i_step - 1'b1;
    end else if (fire) begin
      timer_nxt = period_less_r;
      timer_zero_nxt = period_less_zero_r;
      owed_nxt = i_step - 1'b1;
    end else if (!timer_zero_r) begin
      timer_nxt = timer_r - 1'b1;
      timer_zero_nxt = (timer_r == TIMER_W'(1));
    end else if (owed_r != '0) begin
      timer_nxt = period_less_r;
      timer_zero_nxt = period_less_zero_r;
      owed_nxt = owed_r - 1'b1;
    end
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_on_r <= 1'b0;
      period_on_late_r <= 1'b0;
      wd_cfg_on_r <= 1'b0;
      wd_on_r <= 1'b0;
      timer_r <= '0;
      timer_zero_r <= 1'b1;
      owed_r <= '0;
    end else begin
      period_on_r <= (period_r != '0);
      period_on_late_r <= period_on_r;
      wd_cfg_on_r <= period_on_late_r;
      wd_on_r <= wd_cfg_on_r;
      timer_r <= timer_nxt;
      timer_zero_r <= timer_zero_nxt;
      owed_r <= owed_nxt;
    end
  end

  // Settings, qualified by the control state above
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
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // One-expression forms, also taken by the formal proof
  a_timer_zero_fv :
  assert property (@(posedge i_clk) !i_rst_n || (timer_zero_r == (timer_r == '0)));
  a_load_zero_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((top_zero_r == (top_r == '0)) &&
      (top_less_zero_r == (top_less_r == '0)) && (period_less_zero_r == (period_less_r == '0))));
`endif

endmodule
