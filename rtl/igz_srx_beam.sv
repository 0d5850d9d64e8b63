// Sequence rules, watchdog and spectrum slots of one beam of the stream front end.
module igz_srx_beam
  import igz_pkg::*;
#(
    parameter  int unsigned GAP_W     = 4,
    parameter  int unsigned RUN_LEN_W = 5,
    parameter  int unsigned TIMER_W   = 25,
    parameter  int unsigned OWED_W    = 16,
    localparam int unsigned SLOT_W    = $clog2(INPUT_SLOTS)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, the fill limit reads two fields
    input  plan_t                i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_plan_active,
    input  logic                 i_trig_pending,
    input  logic [    GAP_W-1:0] i_gap_max,
    input  logic [RUN_LEN_W-1:0] i_run_needed,
    input  logic                 i_wd_on,          // FE_PERIOD nonzero, and was in the last cycle
    input  logic                 i_wd_switch_on,   // FE_PERIOD just became nonzero
    input  logic [  TIMER_W-1:0] i_reload_accept,
    input  logic [  TIMER_W-1:0] i_reload_fire,
    // INPUT SPECTRA
    input  logic                 i_live,           // the input is out of reset
    input  logic                 i_first,          // first beat of a spectrum of this beam
    input  count_t               i_first_count,    // its counter
    input  logic                 i_diff_load,      // cycle after i_first
    input  count_t               i_count,          // counter of the spectrum in reception
    input  count_t               i_count_next,     // that counter + 1, from the cycle after i_diff_load
    input  logic                 i_complete,       // last beat of a whole spectrum of this beam
    output logic                 o_slot_free,
    output logic [   SLOT_W-1:0] o_wr_slot,
    // OUTPUT ORDER
    output logic                 o_pending,        // a spectrum or a fill is ready to start
    input  logic                 i_start,
    output logic                 o_start_fill,
    output logic                 o_start_resync,
    output count_t               o_start_count,
    output logic [   SLOT_W-1:0] o_rd_slot,
    input  logic                 i_release,        // the oldest started slot has been read
    // EVENTS
    output fe_ev_t               o_ev
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  // Received spectrum
  count_t diff_r;  // its counter less N
  count_t diff_nxt;
  logic run_hit_r;  // its counter continues the open run

  // Sequence
  logic n_valid_r;
  logic n_valid_nxt;
  count_t next_r;  // N
  count_t next_nxt;
  logic run_valid_r;
  logic run_valid_nxt;
  count_t run_next_r;
  count_t run_next_nxt;
  logic [RUN_LEN_W-1:0] run_len_r;
  logic [RUN_LEN_W-1:0] run_len_nxt;

  // Watchdog
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic [OWED_W-1:0] owed_r;  // fills made after the last accepted spectrum
  logic [OWED_W-1:0] owed_nxt;

  // Slots
  logic [INPUT_SLOTS-1:0] slot_full_r;  // holds data until read
  logic [INPUT_SLOTS-1:0] slot_full_nxt;
  logic [INPUT_SLOTS-1:0] slot_queued_r;  // accepted and not yet started
  logic [INPUT_SLOTS-1:0] slot_queued_nxt;
  logic [SLOT_W-1:0] wr_slot_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic [SLOT_W-1:0] rel_slot_r;
  count_t slot_count_r[INPUT_SLOTS];
  logic [GAP_W-1:0] slot_gap_r[INPUT_SLOTS];
  logic [OWED_W-1:0] slot_owed_r[INPUT_SLOTS];
  logic [INPUT_SLOTS-1:0] slot_resync_r;

  // Counter of the next fill
  logic start_d_r;
  count_t started_count_r;
  count_t out_next_r;

  // ==========================================================================
  // CLASSIFICATION
  // ==========================================================================
  logic diff_high_zero;
  logic diff_high_ones;
  logic cls_first;
  logic cls_next;
  logic cls_gap;
  logic cls_late;
  logic cls_other;
  logic run_extend;
  logic [RUN_LEN_W-1:0] run_len_ext;
  logic cls_resync;
  logic accept;

  assign diff_high_zero = (diff_r[COUNT_W-1:GAP_W] == '0);
  assign diff_high_ones = &diff_r[COUNT_W-1:GAP_W];

  assign cls_first = !n_valid_r;
  assign cls_next = n_valid_r && (diff_r == '0);
  assign cls_gap = n_valid_r && diff_high_zero && (diff_r[GAP_W-1:0] != '0) &&
      (diff_r[GAP_W-1:0] <= i_gap_max);
  // N - 8 <= s < N: all ones above bit 3 and bit 3 set
  assign cls_late = n_valid_r && diff_high_ones && diff_r[GAP_W-1];
  assign cls_other = n_valid_r && !cls_next && !cls_gap && !cls_late;

  assign run_extend = cls_other && run_hit_r;
  assign run_len_ext = run_len_r + 1'b1;
  assign cls_resync = run_extend && (run_len_ext >= i_run_needed);
  assign accept = i_complete && (cls_first || cls_next || cls_gap || cls_resync);

  // ==========================================================================
  // WATCHDOG
  // ==========================================================================
  logic timer_run;
  logic may_fill;
  logic wd_fire;
  logic drop_restart;  // a late, duplicate or stray spectrum restarts the interval

  // The timer rests while the beam has no free slot, so spectra held back by
  // the search never turn into fills.
  assign o_slot_free = !slot_full_r[wr_slot_r];
  assign timer_run = i_live && o_slot_free;
  assign wd_fire = i_wd_on && n_valid_r && timer_run && (timer_r == '0) && may_fill &&
      !owed_r[OWED_W-1] && !accept;
  assign drop_restart = i_complete && !accept && !i_trig_pending;

  igz_fill_limit u_fill_limit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_plan        (i_plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .i_gap_max     (i_gap_max),
      .i_clear       (accept),
      .i_fill        (wd_fire),
      .o_may_fill    (may_fill),
      /* verilator lint_off PINCONNECTEMPTY */  // the late reach is a packet rule
      .o_run         ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // SEQUENCE STATE
  // ==========================================================================
  always_comb begin
    n_valid_nxt = n_valid_r;
    next_nxt = next_r;
    run_valid_nxt = run_valid_r;
    run_next_nxt = run_next_r;
    run_len_nxt = run_len_r;
    timer_nxt = timer_r;

    // Switching the watchdog on starts a full interval
    if (i_wd_switch_on) begin
      timer_nxt = i_reload_accept;
    end else if (timer_run && (timer_r != '0)) begin
      timer_nxt = timer_r - 1'b1;
    end

    if (i_complete) begin
      if (accept) begin
        n_valid_nxt = 1'b1;
        next_nxt = i_count_next;
        run_valid_nxt = 1'b0;
        run_len_nxt = '0;
        timer_nxt = i_reload_accept;
      end else if (run_extend) begin
        run_len_nxt  = run_len_ext;
        run_next_nxt = i_count_next;
      end else if (cls_other) begin
        run_valid_nxt = 1'b1;
        run_len_nxt   = '0;
        run_next_nxt  = i_count_next;
      end else begin
        run_valid_nxt = 1'b0;
        run_len_nxt   = '0;
      end
    end

    if (wd_fire) begin
      next_nxt  = next_r + 1'b1;
      timer_nxt = i_reload_fire;
    end

    // A dropped spectrum shows the source is alive, so it restarts the
    // interval too. Without this, one early arrival leaves every later
    // spectrum behind its deadline and each is replaced by a fill. While a
    // cluster waits to fire it does not, so the fills keep the nominal pace.
    if (drop_restart) begin
      timer_nxt = i_reload_accept;
    end
  end

  // Counter less N, kept current while the spectrum is received
  always_comb begin
    diff_nxt = diff_r;
    if (i_diff_load) begin
      diff_nxt = i_count + ~next_r + COUNT_W'(!wd_fire);
    end else if (wd_fire) begin
      diff_nxt = diff_r - 1'b1;
    end
  end

  // ==========================================================================
  // OUTPUT ORDER
  // ==========================================================================
  // Owed watchdog fills go first, then the gap fills of the head slot, then
  // the head slot itself.
  logic head_queued;
  logic start_owed;
  logic start_gap;
  logic start_slot;
  logic owed_claim;

  assign head_queued = slot_queued_r[rd_slot_r];
  assign o_pending = head_queued || (owed_r != '0);
  assign start_owed = head_queued && (slot_owed_r[rd_slot_r] != '0);
  assign start_gap = head_queued && !start_owed && (slot_gap_r[rd_slot_r] != '0);
  assign start_slot = head_queued && !start_owed && !start_gap;
  assign owed_claim = i_start && !head_queued;

  assign o_start_fill = !start_slot;
  assign o_start_resync = start_slot && slot_resync_r[rd_slot_r];
  assign o_start_count = start_slot ? slot_count_r[rd_slot_r] : out_next_r;
  assign o_rd_slot = rd_slot_r;
  assign o_wr_slot = wr_slot_r;

  // ==========================================================================
  // SLOT COMMIT, START AND RELEASE
  // ==========================================================================
  always_comb begin
    slot_full_nxt = slot_full_r;
    slot_queued_nxt = slot_queued_r;
    owed_nxt = owed_r - OWED_W'(owed_claim);
    if (i_release) begin
      slot_full_nxt[rel_slot_r] = 1'b0;
    end
    if (i_start && start_slot) begin
      slot_queued_nxt[rd_slot_r] = 1'b0;
    end
    if (accept) begin
      slot_full_nxt[wr_slot_r]   = 1'b1;
      slot_queued_nxt[wr_slot_r] = 1'b1;
      owed_nxt = '0;
    end else if (wd_fire) begin
      owed_nxt = owed_r - OWED_W'(owed_claim) + 1'b1;
    end
  end

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  always_comb begin
    o_ev = '0;
    o_ev.spectra = accept;
    o_ev.late = i_complete && cls_late;
    o_ev.gap_fill = i_start && start_gap;
    o_ev.timeout_fill = wd_fire;
    o_ev.resync = i_complete && cls_resync;
    o_ev.stray = i_complete && cls_other && !cls_resync;
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_valid_r <= 1'b0;
      run_valid_r <= 1'b0;
      run_len_r <= '0;
      timer_r <= '0;
      owed_r <= '0;
      slot_full_r <= '0;
      slot_queued_r <= '0;
      wr_slot_r <= '0;
      rd_slot_r <= '0;
      rel_slot_r <= '0;
      start_d_r <= 1'b0;
    end else begin
      n_valid_r <= n_valid_nxt;
      run_valid_r <= run_valid_nxt;
      run_len_r <= run_len_nxt;
      timer_r <= timer_nxt;
      owed_r <= owed_nxt;
      slot_full_r <= slot_full_nxt;
      slot_queued_r <= slot_queued_nxt;
      wr_slot_r <= wr_slot_r + SLOT_W'(accept);
      rd_slot_r <= rd_slot_r + SLOT_W'(i_start && start_slot);
      rel_slot_r <= rel_slot_r + SLOT_W'(i_release);
      start_d_r <= i_start;
    end
  end

  // Counters and slot contents, qualified by the control state above
  always_ff @(posedge i_clk) begin
    next_r <= next_nxt;
    run_next_r <= run_next_nxt;
    diff_r <= diff_nxt;
    if (i_first) begin
      run_hit_r <= run_valid_r && (i_first_count == run_next_r);
    end
    if (accept) begin
      slot_count_r[wr_slot_r] <= i_count;
      slot_gap_r[wr_slot_r] <= cls_gap ? diff_r[GAP_W-1:0] : '0;
      slot_owed_r[wr_slot_r] <= owed_r - OWED_W'(owed_claim);
      slot_resync_r[wr_slot_r] <= cls_resync;
    end
    if (i_start && start_owed) begin
      slot_owed_r[rd_slot_r] <= slot_owed_r[rd_slot_r] - 1'b1;
    end
    if (i_start && start_gap) begin
      slot_gap_r[rd_slot_r] <= slot_gap_r[rd_slot_r] - 1'b1;
    end
    // The count of the next fill follows one cycle after a start, which is
    // early enough because a beam never starts twice in a row.
    if (i_start) begin
      started_count_r <= o_start_count;
    end
    if (start_d_r) begin
      out_next_r <= started_count_r + 1'b1;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_commit_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !slot_full_r[wr_slot_r]);
  a_queued_is_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_queued_r & ~slot_full_r) == '0);
  a_full_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_full_r == '0) || slot_full_r[rel_slot_r]);
  a_queued_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_queued_r == '0) || slot_queued_r[rd_slot_r]);
  a_free_slot_is_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !slot_full_r[wr_slot_r] || (slot_full_r == '1));
  a_release_started_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> slot_full_r[rel_slot_r] && !slot_queued_r[rel_slot_r]);
  a_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_pending && !start_d_r);
  a_no_restart_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_complete && !accept && i_trig_pending && !i_wd_switch_on |=> timer_r <= $past(
      wd_fire ? i_reload_fire : timer_r
  ));
  a_fire_not_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wd_fire && accept));
  a_diff_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_complete |-> !i_diff_load);
  a_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_complete |-> $onehot(
      {cls_first, cls_next, cls_gap, cls_late, cls_other}
  ));
  a_owed_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= OWED_W'(2 ** (OWED_W - 1)));
  a_owed_claim_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_claim |-> (owed_r != '0));
`endif

endmodule
