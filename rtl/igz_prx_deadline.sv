// Hold timeout of the packet window: the deadline of E and the timeout fills.
module igz_prx_deadline
  import igz_pkg::*;
#(
    parameter  int unsigned STEP_W = 5,          // numbers released by one decision
    localparam int unsigned RUN_W  = FILL_RUN_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, the run length is for the sequence
    input  prx_cfg_t              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  plan_t                 i_plan,
    input  logic                  i_plan_active,
    input  logic                  i_trig_pending,
    // SEQUENCE
    input  logic                  i_e_valid,
    input  logic                  i_quiet,         // no decision under way or being released
    input  logic                  i_fills_full,
    input  logic                  i_rebase,        // E follows a packet sent now
    input  logic                  i_arrive,        // the packet numbered E arrives
    input  logic                  i_late,          // a late packet within M below E
    input  logic     [ RUN_W-1:0] i_late_gap,      // E - 1 - s of that packet
    input  logic     [STEP_W-1:0] i_step,          // numbers that leave the window
    input  logic                  i_sent_data,     // a decision or fill sends a packet as data
    input  logic                  i_slide,         // a slide decision
    input  logic     [STEP_W-1:0] i_slide_fills,   // its fills after its last data, or all
    output logic                  o_timeout_on,    // FE_PERIOD nonzero
    output logic                  o_expired,       // the deadline of E has passed
    output logic                  o_fire,          // timeout fill for E
    output logic     [ RUN_W-1:0] o_run,           // timeout fills since the last packet sent
    output logic     [ RUN_W-1:0] o_reach          // fills just below E not yet restarted (M)
);

  localparam int unsigned TIMER_W = HOLD_TIMER_W;

  // ==========================================================================
  // STATE
  // ==========================================================================
  // The deadline of E is timer_r + owed_r x FE_PERIOD cycles away
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic timer_zero_r;
  logic timer_zero_nxt;
  logic [STEP_W-1:0] owed_r;
  logic [STEP_W-1:0] owed_nxt;
  logic [RUN_W-1:0] reach_r;
  logic [RUN_W-1:0] reach_nxt;

  // ==========================================================================
  // TIMEOUT FILLS
  // ==========================================================================
  logic wd_may_fill;
  logic expired;
  logic fire;

  assign expired = i_e_valid && i_cfg.on && i_cfg.was_on && timer_zero_r && (owed_r == '0);
  assign fire = expired && i_quiet && wd_may_fill && !i_fills_full;

  // Fill limit, with the run cleared by every decision that sends a packet as
  // data. A fill that sends held numbers along leaves the run at zero, so it
  // is passed on as a clear alone.
  igz_fill_limit u_fill_limit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_plan        (i_plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .i_gap_max     (i_cfg.gap_max),
      .i_clear       (i_sent_data),
      .i_fill        (fire && !i_sent_data),
      .o_may_fill    (wd_may_fill),
      .o_run         (o_run)
  );

  assign o_timeout_on = i_cfg.on;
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
  // A late packet restarts only the last interval of the chain, also once it
  // has run out and its fill waits, and never while a cluster waits to fire.
  logic late_restart;

  assign late_restart = i_late && (owed_r == '0) && i_cfg.on && i_cfg.was_on && !i_trig_pending;

  always_comb begin
    timer_nxt = timer_r;
    timer_zero_nxt = timer_zero_r;
    owed_nxt = owed_r;
    if (i_cfg.on && !i_cfg.was_on) begin
      timer_nxt = i_cfg.top;
      timer_zero_nxt = i_cfg.top_zero;
      owed_nxt = '0;
    end else if (i_rebase || late_restart) begin
      timer_nxt = i_cfg.top_less;
      timer_zero_nxt = i_cfg.top_less_zero;
      owed_nxt = '0;
    end else if (i_arrive) begin
      timer_nxt = i_cfg.top_less;
      timer_zero_nxt = i_cfg.top_less_zero;
      owed_nxt = i_step - 1'b1;
    end else if (fire) begin
      timer_nxt = i_cfg.period_less;
      timer_zero_nxt = i_cfg.period_less_zero;
      owed_nxt = i_step - 1'b1;
    end else if (!timer_zero_r) begin
      timer_nxt = timer_r - 1'b1;
      timer_zero_nxt = (timer_r == TIMER_W'(1));
    end else if (owed_r != '0) begin
      timer_nxt = i_cfg.period_less;
      timer_zero_nxt = i_cfg.period_less_zero;
      owed_nxt = owed_r - 1'b1;
    end
  end

  // ==========================================================================
  // RESTART REACH
  // ==========================================================================
  // M counts the fills that decisions send, timeout fills and the fills of a
  // slide alike, restarts from the fills after the last data, and drops below
  // each number that restarts, so every filled number restarts once at most.
  // Both sums are formed from registers, off the decision path.
  logic [RUN_W:0] reach_up_one;
  logic [RUN_W:0] reach_up_slide;

  assign reach_up_one   = {1'b0, reach_r} + 1'b1;
  assign reach_up_slide = {1'b0, reach_r} + (RUN_W + 1)'(i_slide_fills);

  always_comb begin
    reach_nxt = reach_r;
    if (i_slide) begin
      if (i_sent_data) begin
        reach_nxt = RUN_W'(i_slide_fills);
      end else if (reach_up_slide[RUN_W]) begin
        reach_nxt = '1;
      end else begin
        reach_nxt = reach_up_slide[RUN_W-1:0];
      end
    end else if (i_sent_data) begin
      reach_nxt = '0;
    end else if (fire) begin
      if (!reach_up_one[RUN_W]) begin
        reach_nxt = reach_up_one[RUN_W-1:0];
      end
    end else if (late_restart) begin
      reach_nxt = i_late_gap;
    end
  end

  assign o_reach = reach_r;

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
      timer_zero_r <= 1'b1;
      owed_r <= '0;
      reach_r <= '0;
    end else begin
      timer_r <= timer_nxt;
      timer_zero_r <= timer_zero_nxt;
      owed_r <= owed_nxt;
      reach_r <= reach_nxt;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // One-expression forms, also taken by the formal proof
  a_timer_zero_fv :
  assert property (@(posedge i_clk) !i_rst_n || (timer_zero_r == (timer_r == '0)));

  // A late packet never meets another event that moves the deadline. It
  // restarts the last interval of the chain as an arrival as E does and
  // leaves M below its own number. Any other late packet, among them every
  // one while a cluster waits to fire, leaves the deadline and M as they were.
  logic late_restart_r;  // checked a cycle later
  logic late_kept_r;
  logic [TIMER_W-1:0] top_less_past_r;
  logic [TIMER_W-1:0] timer_past_r;
  logic [STEP_W-1:0] owed_past_r;
  logic [RUN_W-1:0] reach_past_r;
  logic [RUN_W-1:0] gap_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_restart_r <= 1'b0;
      late_kept_r <= 1'b0;
    end else begin
      late_restart_r <= late_restart;
      late_kept_r <= i_late && !late_restart && !(i_cfg.on && !i_cfg.was_on);
    end
    top_less_past_r <= i_cfg.top_less;
    timer_past_r <= timer_r;
    owed_past_r <= owed_r;
    reach_past_r <= reach_r;
    gap_past_r <= i_late_gap;
  end

  a_late_alone_fv :
  assert property (@(posedge i_clk) !i_rst_n || !i_late ||
      (!i_rebase && !i_arrive && !fire && !i_sent_data));
  a_late_restart_fv :
  assert property (@(posedge i_clk) !i_rst_n || !late_restart_r ||
      ((timer_r == top_less_past_r) && (owed_r == '0) && (reach_r == gap_past_r) &&
       (gap_past_r < reach_past_r)));
  a_late_kept_fv :
  assert property (@(posedge i_clk) !i_rst_n || !late_kept_r || ((reach_r == reach_past_r) &&
      ((timer_past_r != '0) ? ((timer_r == timer_past_r - 1'b1) && (owed_r == owed_past_r)) :
       (owed_past_r != '0) ? (owed_r == owed_past_r - 1'b1) : ((timer_r == '0) && (owed_r == '0)))));
  a_no_restart_pending_fv :
  assert property (@(posedge i_clk) !i_rst_n || !(late_restart && i_trig_pending));
  a_slide_alone_fv :
  assert property (@(posedge i_clk) !i_rst_n || !i_slide || (i_rebase && !i_arrive && !fire));
`endif

endmodule
