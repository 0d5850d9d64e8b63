// Packet sequence decisions: classification, E and the line of numbers.
module igz_prx_seq
  import igz_pkg::*;
#(
    parameter  int unsigned WINDOW    = 8,               // numbers held from E on, a power of two
    parameter  int unsigned SLOTS     = 16,
    parameter  int unsigned GAP_LIMIT = GAP_FILL_LIMIT,
    parameter  int unsigned SEQ_W     = COUNT_W,         // narrower only in the proof
    localparam int unsigned SLOT_W    = $clog2(SLOTS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // PARSER
    input  logic                  i_done,
    input  logic                  i_done_ok,
    input  logic                  i_done_claimed,
    /* verilator lint_off UNUSEDSIGNAL */  // the proof keeps only the low bits
    input  count_t                i_done_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [SLOT_W-1:0] i_claim_slot,
    // SETTINGS
    input  prx_cfg_t              i_cfg,           // part read here, all by the hold timeout
    input  plan_t                 i_plan,
    input  logic                  i_plan_active,
    input  logic                  i_trig_pending,
    // SLOTS
    output logic                  o_drop,          // the decided packet's slot is freed
    output logic     [SLOT_W-1:0] o_drop_slot,
    // RELEASE QUEUE
    output logic                  o_drain,
    output logic                  o_drain_held,
    output logic     [SLOT_W-1:0] o_drain_slot,
    input  logic                  i_fills_full,
    input  logic     [SLOT_W-1:0] i_head_slot,
    output logic     [ SEQ_W-1:0] o_head_count,
    output logic                  o_head_resync,
    // EVENTS
    output fe_ev_t                o_fe_ev,
    output logic                  o_pkt_full
);

  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned REACH = WINDOW + GAP_LIMIT;  // offsets from E a packet may land on
  localparam int unsigned POS_W = $clog2(REACH);
  localparam int unsigned STEP_W = $clog2(REACH + 1);  // numbers released by one decision
  localparam int unsigned LINE = 2 ** $clog2(2 * WINDOW + GAP_LIMIT + 1);
  localparam int unsigned LINE_W = $clog2(LINE);
  localparam int unsigned RUN_LEN_W = HOLD_RUN_LEN_W;
  localparam int unsigned PKT_SPACING = (GAP_LIMIT + 1 > WINDOW) ? GAP_LIMIT + 1 : WINDOW;
  localparam int unsigned SEQ_LOW_W = (SEQ_W >= 16) ? 8 : SEQ_W - 2;  // carry-select split
  localparam int unsigned SEQ_HIGH_W = SEQ_W - SEQ_LOW_W;
  localparam int unsigned SEQ_GROUPS = (SEQ_W + SEQ_LOW_W - 1) / SEQ_LOW_W;
  // The late reach of the fill run is compared over the low RUN_CMP_W bits of
  // s - E, which hold every run at the full width and cut it to 2^RUN_CMP_W - 1
  // at the proof's narrow numbers
  localparam int unsigned RUN_CMP_GROUPS = (SEQ_W >= 16) ? 2 : 1;
  localparam int unsigned RUN_CMP_W = RUN_CMP_GROUPS * SEQ_LOW_W;
  localparam int unsigned RUN_W = FILL_RUN_W;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SEQ_LOW_W-1:0] seq_low_t;
  typedef logic [SEQ_HIGH_W-1:0] seq_high_t;
  typedef logic [SEQ_GROUPS-1:0] seq_groups_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LINE_W-1:0] line_idx_t;

  // ==========================================================================
  // STATE
  // ==========================================================================
  // Number and resynchronization of the packet in each slot
  seq_t slot_count_r[SLOTS];
  logic [SLOTS-1:0] slot_resync_r;

  // Decision pipeline
  logic st1_valid_r;
  logic st1_ok_r;
  logic st1_claimed_r;
  slot_t st1_slot_r;
  seq_t st1_seq_r;
  seq_groups_t st1_group_ones_r;
  logic st2_valid_r;
  logic st2_ok_r;
  logic st2_claimed_r;
  slot_t st2_slot_r;
  seq_t st2_seq_r;
  seq_t st2_seq_next_r;
  logic st2_near_r;  // E <= s < E + REACH
  logic st2_behind_r;  // E - WINDOW <= s < E
  logic [POS_W-1:0] st2_pos_r;
  logic st2_run_hit_r;
  logic st2_run_late_r;  // E - R <= s < E, R the fill run
  logic st2_reach_late_r;  // E - M <= s < E, M the fills not yet restarted
  logic [RUN_CMP_W-1:0] st2_gap_r;  // low part of E - 1 - s

  // Sequence state
  logic e_valid_r;
  logic e_valid_nxt;
  seq_t e_r;
  seq_t e_nxt;
  seq_groups_t e_group_ones_r;
  seq_groups_t e_group_zeros_r;
  logic e_moved_r;  // E was written last cycle, so the two above are stale
  logic e_carry_r;  // carry into the upper part of E, added a cycle late
  logic e_carry_nxt;
  seq_t e_now;  // E with that carry added
  line_idx_t e_idx_r;
  line_idx_t e_idx_nxt;
  line_idx_t r_idx_r;
  logic run_valid_r;
  logic run_valid_nxt;
  seq_t run_next_r;
  seq_t run_next_nxt;
  logic [RUN_LEN_W-1:0] run_len_r;
  logic [RUN_LEN_W-1:0] run_len_nxt;
  logic run_fill_r;  // a timeout fill was made since the run began
  logic run_fill_nxt;
  logic [RUN_CMP_W+1:0] run_base_r;  // low part of E - 1 - R, signed
  logic [RUN_CMP_W+1:0] reach_base_r;  // low part of E - 1 - M, signed

  // Line of numbers: pending release below E, the window from E on
  logic [WINDOW-1:0] ahead_r;
  logic [WINDOW-1:0] ahead_nxt;
  logic [LINE-1:0] line_held_r;
  logic [LINE-1:0] line_held_nxt;
  logic [LINE-1:0] line_timeout_r;
  logic [LINE-1:0] line_timeout_nxt;
  slot_t line_slot_r[LINE];

  fe_ev_t ev_nxt;
  fe_ev_t ev_r;
  logic full_r;

  // ==========================================================================
  // DECISION PIPELINE
  // ==========================================================================
  logic st1_pkt;
  logic st2_pkt;
  logic done_pkt;
  logic [SEQ_LOW_W:0] st1_low_diff;
  logic st1_borrow;
  seq_high_t st1_high;
  logic st1_high_zero;  // upper part of s - E is zero
  logic st1_high_ones;  // upper part of s - E is all ones
  seq_t st1_seq_next;

  assign done_pkt = i_done && i_done_ok;
  assign st1_pkt  = st1_valid_r && st1_ok_r;
  assign st2_pkt  = st2_valid_r && st2_ok_r;

  // Neighbours of the upper part of E, from group flags a cycle behind it
  /* verilator lint_off UNUSEDSIGNAL */  // the upper part of E only
  seq_t e_high_wide_up;
  seq_t e_high_wide_down;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_high_t e_high_up;
  seq_high_t e_high_down;

  assign e_high_wide_up = seq_ops#(SEQ_W, SEQ_LOW_W)::increment(
      {e_r[SEQ_W-1:SEQ_LOW_W], seq_low_t'('1)}, {e_group_ones_r[SEQ_GROUPS-1:1], 1'b1}
  );
  assign e_high_wide_down = seq_ops#(SEQ_W, SEQ_LOW_W)::increment(
      {~e_r[SEQ_W-1:SEQ_LOW_W], seq_low_t'('1)}, {e_group_zeros_r[SEQ_GROUPS-1:1], 1'b1}
  );
  assign e_high_up = e_high_wide_up[SEQ_W-1:SEQ_LOW_W];
  assign e_high_down = ~e_high_wide_down[SEQ_W-1:SEQ_LOW_W];

  // s - E by carry select: the low part is subtracted, the upper part only
  // compared with E and its neighbours. E cannot move between this stage and
  // the decision, nor in the cycle before it, because the hold timeout waits
  // while a packet is in the pipeline.
  assign st1_low_diff = {1'b0, st1_seq_r[SEQ_LOW_W-1:0]} - {1'b0, e_r[SEQ_LOW_W-1:0]};
  assign st1_borrow = st1_low_diff[SEQ_LOW_W];
  assign st1_high = st1_seq_r[SEQ_W-1:SEQ_LOW_W];
  assign st1_high_zero = st1_borrow ? (st1_high == e_high_up) :
      (st1_high == e_r[SEQ_W-1:SEQ_LOW_W]);
  assign st1_high_ones = st1_borrow ? (st1_high == e_r[SEQ_W-1:SEQ_LOW_W]) :
      (st1_high == e_high_down);
  assign st1_seq_next = seq_ops#(SEQ_W, SEQ_LOW_W)::increment(st1_seq_r, st1_group_ones_r);

  // ==========================================================================
  // LATE REACH OF THE FILL RUN
  // ==========================================================================
  // E - R <= s < E holds when the low part of E - 1 - s is below R and the
  // upper part of s - E is all ones. E - 1 - R is kept in run_base_r, formed
  // in every cycle from E and R, which stand still from the cycle before a
  // packet reaches this stage to its decision. The compare then takes two
  // carry chains side by side, off the decision path. The reach of a restart
  // (M) is compared in the same way from reach_base_r, and shares the upper
  // part with R.
  localparam int unsigned RUN_HIGH_W = SEQ_W - RUN_CMP_W;

  typedef logic [RUN_CMP_W-1:0] run_low_t;
  typedef logic [RUN_HIGH_W-1:0] run_high_t;

  logic [RUN_W-1:0] fill_run;  // timeout fills since the last packet sent
  logic [RUN_W-1:0] restart_reach;  // fills just below E not yet restarted
  run_low_t run_reach;  // the fill run, cut to the compare width
  run_low_t reach_cut;  // the same for the restart reach
  seq_t e_run_not;  // upper part of ~E over a low part of ones
  seq_groups_t e_run_zeros;
  /* verilator lint_off UNUSEDSIGNAL */  // the upper part of E only
  seq_t e_run_wide_down;
  /* verilator lint_on UNUSEDSIGNAL */
  run_high_t e_run_high_down;  // upper part of E, less one
  logic st1_run_wrap;  // low part of s at or above that of E
  logic [RUN_CMP_W+1:0] st1_run_diff;  // low part of E - 1 - R - s
  logic st1_run_low;
  logic st1_run_high;
  logic [RUN_CMP_W+1:0] st1_reach_diff;  // low part of E - 1 - M - s
  logic st1_reach_low;
  run_low_t st1_gap;  // low part of E - 1 - s

  if (RUN_CMP_W >= RUN_W) begin : g_run_reach_full
    assign run_reach = run_low_t'(fill_run);
    assign reach_cut = run_low_t'(restart_reach);
  end else begin : g_run_reach_cut
    assign run_reach = (fill_run > RUN_W'({RUN_CMP_W{1'b1}})) ? '1 : run_low_t'(fill_run);
    assign reach_cut = (restart_reach > RUN_W'({RUN_CMP_W{1'b1}})) ? '1 : run_low_t'(restart_reach);
  end

  assign e_run_not = {~e_r[SEQ_W-1:RUN_CMP_W], run_low_t'('1)};
  assign e_run_zeros = {e_group_zeros_r[SEQ_GROUPS-1:RUN_CMP_GROUPS], RUN_CMP_GROUPS'('1)};
  assign e_run_wide_down = seq_ops#(SEQ_W, SEQ_LOW_W)::increment(e_run_not, e_run_zeros);
  assign e_run_high_down = ~e_run_wide_down[SEQ_W-1:RUN_CMP_W];

  assign st1_run_wrap = (st1_seq_r[RUN_CMP_W-1:0] >= e_r[RUN_CMP_W-1:0]);
  assign st1_run_diff = run_base_r - {2'b00, st1_seq_r[RUN_CMP_W-1:0]};
  assign st1_run_low = st1_run_wrap ? (st1_run_diff[RUN_CMP_W+1:RUN_CMP_W] == 2'b10) :
      st1_run_diff[RUN_CMP_W+1];
  assign st1_run_high = st1_run_wrap ? (st1_seq_r[SEQ_W-1:RUN_CMP_W] == e_run_high_down) :
      (st1_seq_r[SEQ_W-1:RUN_CMP_W] == e_r[SEQ_W-1:RUN_CMP_W]);

  assign st1_reach_diff = reach_base_r - {2'b00, st1_seq_r[RUN_CMP_W-1:0]};
  assign st1_reach_low = st1_run_wrap ? (st1_reach_diff[RUN_CMP_W+1:RUN_CMP_W] == 2'b10) :
      st1_reach_diff[RUN_CMP_W+1];
  assign st1_gap = e_r[RUN_CMP_W-1:0] + ~st1_seq_r[RUN_CMP_W-1:0];

  // ==========================================================================
  // HOLD TIMEOUT
  // ==========================================================================
  logic pending_empty;
  logic quiet;
  logic timeout_on;
  logic expired;  // the deadline of E has passed
  logic fire;

  assign pending_empty = (r_idx_r == e_idx_r);

  // A fill waits while a packet is on its way to a decision and while the
  // last decision is still being released, so one decision is made per cycle
  // and E never moves in two cycles in a row.
  assign quiet = !done_pkt && !st1_pkt && !st2_pkt && pending_empty;

  // ==========================================================================
  // CLASSIFICATION
  // ==========================================================================
  logic [REACH-1:0] ahead;  // held numbers from E on
  logic pos_in_window;
  logic cls_first;
  logic cls_behind;  // late or duplicate below E
  logic cls_reach;  // late within the restart reach
  logic cls_late;
  logic cls_hold;
  logic cls_slide;
  logic cls_other;
  logic [RUN_LEN_W-1:0] run_len_ext;
  logic run_extend;
  logic run_done;
  logic wants_slot;
  logic pkt_full;
  logic take;

  // The window is also kept aligned to E in ahead_r, to keep the line
  // multiplexers off the decision path
  assign ahead = REACH'(ahead_r);

  assign pos_in_window = (32'(st2_pos_r) < WINDOW);

  assign cls_first = st2_pkt && !e_valid_r;
  assign cls_behind = st2_pkt && e_valid_r && (st2_behind_r || st2_run_late_r);
  assign cls_reach = cls_behind && st2_reach_late_r;
  assign cls_late = cls_behind || (st2_pkt && e_valid_r && st2_near_r && pos_in_window &&
      ahead[st2_pos_r]);
  assign cls_hold = st2_pkt && e_valid_r && st2_near_r && pos_in_window && !ahead[st2_pos_r];
  assign cls_slide = st2_pkt && e_valid_r && st2_near_r && !pos_in_window &&
      (32'(st2_pos_r) - (WINDOW - 1) <= 32'(i_cfg.gap_max));
  assign cls_other = st2_pkt && e_valid_r && !cls_late && !cls_hold && !cls_slide;

  assign run_len_ext = (run_len_r == '1) ? run_len_r : run_len_r + 1'b1;
  assign run_extend = cls_other && st2_run_hit_r;
  assign run_done = run_extend && (run_len_ext >= i_cfg.run_needed) && (!timeout_on || run_fill_r);

  assign wants_slot = cls_first || cls_hold || cls_slide || run_done;
  assign pkt_full = wants_slot && !st2_claimed_r;
  assign take = wants_slot && st2_claimed_r;

  assign o_drop = st2_valid_r && st2_claimed_r && !take;
  assign o_drop_slot = st2_slot_r;

  // ==========================================================================
  // RELEASE FROM THE WINDOW
  // ==========================================================================
  // Every decision moves E past the numbers that leave the window at once.
  // They wait in the line below E and enter the release queue one per cycle.
  logic [REACH-1:0] place_mask;
  logic [REACH-1:0] low_mask;
  logic [REACH-1:0] leave_base;
  logic [STEP_W-1:0] step;  // numbers that leave
  logic [STEP_W-1:0] flush;  // numbers up to the highest held one
  logic advance;
  logic restart;
  logic arrive;  // the packet numbered E arrives
  logic rebase;  // E follows a packet sent now
  logic sends_held;  // a slide or fill sends a held number along
  logic sent_data;  // a packet is sent as data

  always_comb begin
    place_mask = '0;
    low_mask   = '0;
    if ((cls_hold || cls_slide) && take) begin
      place_mask[st2_pos_r] = 1'b1;
    end
    for (int unsigned j = 0; j < REACH; j++) begin
      if (fire && (j == 0)) begin
        low_mask[j] = 1'b1;
      end
      if (cls_slide && take && (j + WINDOW <= 32'(st2_pos_r))) begin
        low_mask[j] = 1'b1;
      end
    end
  end

  assign leave_base = ahead | place_mask | low_mask;

  always_comb begin
    step = '0;
    for (int unsigned j = 0; j < REACH; j++) begin
      if (leave_base[j] && (32'(step) == j)) begin
        step = STEP_W'(j + 1);
      end
    end
    flush = '0;
    for (int unsigned j = 0; j < WINDOW; j++) begin
      if (ahead[j]) begin
        flush = STEP_W'(j + 1);
      end
    end
  end

  assign restart = (cls_first || run_done) && take;
  assign advance = ((cls_hold || cls_slide) && take) || fire;

  // A restart empties the window, any other move of E shifts it by the
  // numbers that leave
  assign ahead_nxt = restart ? '0 : WINDOW'((ahead | place_mask) >> step);
  assign arrive = cls_hold && take && (st2_pos_r == '0);
  assign rebase = restart || (cls_slide && take);

  // The numbers that leave are those of low_mask and the held ones that
  // follow without a gap, so data leave when one of them or the next is held
  assign sends_held = |(ahead & REACH'({low_mask, 1'b1}));
  assign sent_data = restart || arrive || (advance && sends_held);

  // ==========================================================================
  // FILLS OF A SLIDE
  // ==========================================================================
  // M takes the fills that a slide sends after its last data, or adds all of
  // them when it sends no data. Formed from the window and the position alone,
  // beside the rest of the decision.
  logic [POS_W-1:0] slide_top;  // last window position that leaves
  logic [POS_W-1:0] slide_last;  // last held position among those
  logic slide_held_any;
  logic slide_next_held;  // the first position kept is held and sent behind them
  logic slide;
  logic [STEP_W-1:0] slide_fills;

  assign slide_top = st2_pos_r - POS_W'(WINDOW);

  always_comb begin
    slide_held_any  = 1'b0;
    slide_last      = '0;
    slide_next_held = 1'b0;
    for (int unsigned j = 1; j < WINDOW; j++) begin
      if (ahead_r[j] && (j + WINDOW <= 32'(st2_pos_r))) begin
        slide_held_any = 1'b1;
        slide_last = POS_W'(j);
      end
      if (ahead_r[j] && (j + WINDOW == 32'(st2_pos_r) + 1)) begin
        slide_next_held = 1'b1;
      end
    end
  end

  assign slide = cls_slide && take;
  assign slide_fills = slide_next_held ? '0 :
      slide_held_any ? STEP_W'(slide_top - slide_last) : STEP_W'(slide_top) + 1'b1;

  // ==========================================================================
  // SEQUENCE STATE
  // ==========================================================================
  line_idx_t place_idx;
  logic [SEQ_LOW_W:0] e_low_sum;
  seq_t e_advanced;  // upper part still to be carried into
  logic drain;
  logic drain_held;
  logic drain_timeout;
  slot_t drain_slot;

  assign place_idx = run_done ? e_idx_r + line_idx_t'(flush) :
      cls_first ? e_idx_r : e_idx_r + line_idx_t'(st2_pos_r);

  // An advance writes the low part of E and leaves the carry into the upper
  // part to the next cycle, in which nothing reads E.
  assign e_low_sum = {1'b0, e_r[SEQ_LOW_W-1:0]} + (SEQ_LOW_W + 1)'(step);
  assign e_advanced = {e_r[SEQ_W-1:SEQ_LOW_W], e_low_sum[SEQ_LOW_W-1:0]};
  assign e_now = {e_carry_r ? e_high_up : e_r[SEQ_W-1:SEQ_LOW_W], e_r[SEQ_LOW_W-1:0]};

  assign drain = !pending_empty;
  assign drain_held = line_held_r[r_idx_r];
  assign drain_timeout = line_timeout_r[r_idx_r];
  assign drain_slot = line_slot_r[r_idx_r];

  assign o_drain = drain;
  assign o_drain_held = drain_held;
  assign o_drain_slot = drain_slot;

  igz_prx_deadline #(
      .STEP_W(STEP_W)
  ) u_deadline (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_plan        (i_plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .i_e_valid     (e_valid_r),
      .i_quiet       (quiet),
      .i_fills_full  (i_fills_full),
      .i_rebase      (rebase),
      .i_arrive      (arrive),
      .i_late        (cls_reach),
      .i_late_gap    (RUN_W'(st2_gap_r)),
      .i_step        (step),
      .i_sent_data   (sent_data),
      .i_slide       (slide),
      .i_slide_fills (slide_fills),
      .o_timeout_on  (timeout_on),
      .o_expired     (expired),
      .o_fire        (fire),
      .o_run         (fill_run),
      .o_reach       (restart_reach)
  );

  always_comb begin
    e_valid_nxt = e_valid_r;
    e_nxt = e_now;
    e_carry_nxt = 1'b0;
    e_idx_nxt = e_idx_r;
    line_held_nxt = line_held_r;
    line_timeout_nxt = line_timeout_r;
    run_valid_nxt = run_valid_r;
    run_next_nxt = run_next_r;
    run_len_nxt = run_len_r;
    run_fill_nxt = run_fill_r;

    // Drain one number into the release queue
    if (drain) begin
      line_held_nxt[r_idx_r] = 1'b0;
      line_timeout_nxt[r_idx_r] = 1'b0;
    end

    if (take) begin
      line_held_nxt[place_idx] = 1'b1;
    end

    if (restart) begin
      e_valid_nxt = 1'b1;
      e_nxt = st2_seq_next_r;
      e_idx_nxt = place_idx + 1'b1;
    end else if (advance) begin
      e_nxt = e_advanced;
      e_carry_nxt = e_low_sum[SEQ_LOW_W];
      e_idx_nxt = e_idx_r + line_idx_t'(step);
    end

    // The fill limit may hold the watchdog back for good, so a deadline that
    // has passed counts for the run as a fill would.
    if (run_valid_r && expired) begin
      run_fill_nxt = 1'b1;
    end

    if (fire) begin
      line_timeout_nxt[e_idx_r] = 1'b1;
    end

    // A packet dropped for want of a slot changes nothing else
    if (st2_pkt && !pkt_full) begin
      if (run_done) begin
        run_valid_nxt = 1'b0;
        run_len_nxt   = '0;
      end else if (run_extend) begin
        run_len_nxt  = run_len_ext;
        run_next_nxt = st2_seq_next_r;
      end else if (cls_other) begin
        run_valid_nxt = 1'b1;
        run_len_nxt   = '0;
        run_next_nxt  = st2_seq_next_r;
        run_fill_nxt  = 1'b0;
      end else begin
        run_valid_nxt = 1'b0;
        run_len_nxt   = '0;
      end
    end
  end

  // Number of the head of the release queue, for the read-out
  assign o_head_count  = slot_count_r[i_head_slot];
  assign o_head_resync = slot_resync_r[i_head_slot];

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  always_comb begin
    ev_nxt = '0;
    ev_nxt.spectra = drain && drain_held;
    ev_nxt.late = cls_late;
    ev_nxt.gap_fill = drain && !drain_held && !drain_timeout;
    ev_nxt.timeout_fill = drain && !drain_held && drain_timeout;
    ev_nxt.resync = run_done && take;
    ev_nxt.stray = cls_other && !run_done;
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st1_valid_r <= 1'b0;
      st2_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
      e_idx_r <= '0;
      r_idx_r <= '0;
      run_valid_r <= 1'b0;
      run_len_r <= '0;
      run_fill_r <= 1'b0;
      line_held_r <= '0;
      ahead_r <= '0;
      line_timeout_r <= '0;
      e_moved_r <= 1'b1;
      e_carry_r <= 1'b0;
      ev_r <= '0;
      full_r <= 1'b0;
    end else begin
      st1_valid_r <= i_done;
      st2_valid_r <= st1_valid_r;
      e_valid_r <= e_valid_nxt;
      e_idx_r <= e_idx_nxt;
      r_idx_r <= r_idx_r + line_idx_t'(drain);
      run_valid_r <= run_valid_nxt;
      run_len_r <= run_len_nxt;
      run_fill_r <= run_fill_nxt;
      line_held_r <= line_held_nxt;
      ahead_r <= ahead_nxt;
      line_timeout_r <= line_timeout_nxt;
      e_moved_r <= restart || (advance && (step != '0));
      e_carry_r <= e_carry_nxt;
      ev_r <= ev_nxt;
      full_r <= pkt_full;
    end
  end

  // Numbers and settings, qualified by the control state above
  always_ff @(posedge i_clk) begin
    st1_ok_r <= i_done_ok;
    st1_claimed_r <= i_done_claimed;
    st1_slot_r <= i_claim_slot;
    st1_seq_r <= i_done_seq[SEQ_W-1:0];
    st1_group_ones_r <= seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(i_done_seq[SEQ_W-1:0]);

    st2_ok_r <= st1_ok_r;
    st2_claimed_r <= st1_claimed_r;
    st2_slot_r <= st1_slot_r;
    st2_seq_r <= st1_seq_r;
    st2_seq_next_r <= st1_seq_next;
    st2_near_r <= st1_high_zero && (32'(st1_low_diff[SEQ_LOW_W-1:0]) < REACH);
    st2_behind_r <= st1_high_ones && (&st1_low_diff[SEQ_LOW_W-1:WIN_W]);
    st2_pos_r <= st1_low_diff[POS_W-1:0];
    st2_run_hit_r <= run_valid_r && (st1_seq_r == run_next_r);
    st2_run_late_r <= st1_run_low && st1_run_high;
    st2_reach_late_r <= st1_reach_low && st1_run_high;
    st2_gap_r <= st1_gap;
    run_base_r <= {2'b00, e_now[RUN_CMP_W-1:0]} + ~{2'b00, run_reach};
    reach_base_r <= {2'b00, e_now[RUN_CMP_W-1:0]} + ~{2'b00, reach_cut};

    e_r <= e_nxt;
    e_group_ones_r <= seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(e_now);
    e_group_zeros_r <= seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(~e_now);
    run_next_r <= run_next_nxt;
    if (take) begin
      line_slot_r[place_idx] <= st2_slot_r;
      slot_count_r[st2_slot_r] <= st2_seq_r;
      slot_resync_r[st2_slot_r] <= run_done;
    end
  end

  assign o_fe_ev = ev_r;
  assign o_pkt_full = full_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [LINE-1:0] in_line;  // indices from the release pointer to the end of the window
  logic [WINDOW-1:0] window_held;
  seq_groups_t e_ones;  // group flags as they should be
  seq_groups_t e_zeros;
  seq_groups_t st1_ones;
  logic [SLOTS-1:0] slot_held;  // held in the line, window or pending
  logic [SLOTS-1:0] own_st1;  // slots owned by each decision stage
  logic [SLOTS-1:0] own_st2;
  logic line_counts_ok;
  logic no_skip;
  logic decided_once;
  logic drain_order_ok;
  logic line_distinct_ok;
  logic release_bound_ok;
  logic resync_ok;
  logic pipe_ok;
  logic drain_valid_r;
  seq_t drain_count_r;  // number of the entry at the release pointer
  logic [7:0] since_pkt_r;  // cycles since the last valid packet, saturating
  line_idx_t pending;
  seq_t late_back;  // E - s of the decided packet
  logic [7:0] run_age_r;  // cycles since the decision that began the run
  logic [7:0] resync_age_r;  // cycles since the last resynchronization

  assign pending = e_idx_r - r_idx_r;
  assign late_back = e_now - st2_seq_r;
  assign e_ones = seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(e_r);
  assign e_zeros = seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(~e_r);
  assign st1_ones = seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(st1_seq_r);

  always_comb begin
    for (int unsigned j = 0; j < WINDOW; j++) begin
      window_held[j] = line_held_r[e_idx_r+line_idx_t'(j)];
    end
  end

  always_comb begin
    in_line   = '0;
    slot_held = '0;
    for (int unsigned j = 0; j < LINE; j++) begin
      if (32'(line_idx_t'(line_idx_t'(j) - r_idx_r)) < 32'(pending) + WINDOW) begin
        in_line[j] = 1'b1;
      end
      if (line_held_r[j]) begin
        slot_held[line_slot_r[j]] = 1'b1;
      end
    end
    own_st1 = '0;
    own_st2 = '0;
    if (st1_valid_r && st1_claimed_r) own_st1[st1_slot_r] = 1'b1;
    if (st2_valid_r && st2_claimed_r) own_st2[st2_slot_r] = 1'b1;
  end

  // Every held entry carries the number of its place in the line, counted
  // from the release pointer. A resynchronized packet waits only below E and
  // starts the count again.
  always_comb begin
    seq_t number;
    line_idx_t idx;
    line_counts_ok = 1'b1;
    number = drain_count_r;
    for (int unsigned j = 0; j < LINE; j++) begin
      idx = r_idx_r + line_idx_t'(j);
      if ((j == 32'(pending)) && e_valid_r && (e_now != number)) begin
        line_counts_ok = 1'b0;
      end
      if (line_held_r[idx]) begin
        if (slot_resync_r[line_slot_r[idx]]) begin
          number = slot_count_r[line_slot_r[idx]];
          if (j >= 32'(pending)) line_counts_ok = 1'b0;
        end else if (slot_count_r[line_slot_r[idx]] != number) begin
          line_counts_ok = 1'b0;
        end
      end
      number = number + 1'b1;
    end
  end

  // A fill never takes the number of a packet held in the same numbering
  always_comb begin
    line_idx_t idx;
    logic same;
    no_skip = 1'b1;
    same = 1'b1;
    for (int unsigned j = 1; j < LINE; j++) begin
      idx = r_idx_r + line_idx_t'(j);
      if (line_held_r[idx] && slot_resync_r[line_slot_r[idx]]) same = 1'b0;
      if (drain && !drain_held && same && line_held_r[idx] &&
          (slot_count_r[line_slot_r[idx]] == drain_count_r)) begin
        no_skip = 1'b0;
      end
    end
  end

  // Data leave the line in number order
  assign drain_order_ok = !drain || !drain_held || slot_resync_r[drain_slot] ||
      (slot_count_r[drain_slot] == drain_count_r);

  // A valid packet is taken or counted under exactly one drop cause
  always_comb begin
    logic [1:0] causes;
    causes = 2'(take) + 2'(cls_late) + 2'(cls_other && !run_done) + 2'(pkt_full);
    decided_once = !st2_pkt || (causes == 2'd1);
  end

  // No slot sits twice in the line, and one resynchronized packet at most
  // waits in it
  always_comb begin
    int unsigned resyncs;
    line_distinct_ok = 1'b1;
    resyncs = 0;
    for (int unsigned j = 0; j < LINE; j++) begin
      if (line_held_r[j] && slot_resync_r[line_slot_r[j]]) resyncs++;
    end
    if (resyncs > 1) line_distinct_ok = 1'b0;
    for (int unsigned j = 0; j < LINE; j++) begin
      for (int unsigned k = j + 1; k < LINE; k++) begin
        if (line_held_r[j] && line_held_r[k] && (line_slot_r[j] == line_slot_r[k])) begin
          line_distinct_ok = 1'b0;
        end
      end
    end
  end

  // The line drains one entry per cycle while valid packets come at least
  // PKT_SPACING cycles apart, which bounds the line and the held packets.
  always_comb begin
    int unsigned phi;
    int unsigned most;
    phi = 32'(pending);
    for (int unsigned j = 0; j < WINDOW; j++) begin
      phi = phi + 32'(ahead[j]);
    end
    if (since_pkt_r == 8'd0) begin
      most = WINDOW + 2;
    end else if (since_pkt_r == 8'd1) begin
      most = WINDOW + 1;
    end else if (32'(since_pkt_r) >= PKT_SPACING + 2) begin
      most = WINDOW;
    end else begin
      most = WINDOW + PKT_SPACING + 2 - 32'(since_pkt_r);
    end
    release_bound_ok = (phi <= most) && ((since_pkt_r == 8'd0) == st1_pkt) &&
        ((since_pkt_r == 8'd1) == st2_pkt);
  end

  // A resynchronized packet leaves the line before another run can
  // complete, because runs and decisions are spaced by PKT_SPACING.
  always_comb begin
    line_idx_t idx;
    resync_ok = 1'b1;
    for (int unsigned j = 0; j < LINE; j++) begin
      idx = r_idx_r + line_idx_t'(j);
      if ((j < 32'(pending)) && line_held_r[idx] && slot_resync_r[line_slot_r[idx]]) begin
        if (j + 32'(resync_age_r) + 1 > WINDOW + PKT_SPACING) resync_ok = 1'b0;
        if (run_valid_r && (32'(run_age_r) + PKT_SPACING > 32'(resync_age_r))) resync_ok = 1'b0;
      end
    end
    if (since_pkt_r >= 8'd2) begin
      if (run_valid_r && (32'(run_age_r) + 2 < 32'(since_pkt_r))) resync_ok = 1'b0;
      if (32'(resync_age_r) + 2 < 32'(since_pkt_r)) resync_ok = 1'b0;
    end else begin
      if (run_valid_r && (32'(run_age_r) + 2 < PKT_SPACING + 32'(since_pkt_r))) resync_ok = 1'b0;
      if (32'(resync_age_r) + 2 < PKT_SPACING + 32'(since_pkt_r)) resync_ok = 1'b0;
    end
  end

  // E, R and the run do not move while a packet is between its stages
  always_comb begin
    seq_t diff;
    seq_t back;
    diff = st2_seq_r - e_now;
    back = e_now - st2_seq_r;
    pipe_ok = !st2_pkt || ((st2_seq_next_r == st2_seq_r + 1'b1) &&
                           (st2_run_hit_r == (run_valid_r && (st2_seq_r == run_next_r))) &&
                           (!e_valid_r || ((st2_near_r == (diff < seq_t'(REACH))) &&
                                           (st2_behind_r == (&diff[SEQ_W-1:WIN_W])) &&
                                           (st2_run_late_r == ((back != '0) &&
                                                               (back <= seq_t'(run_reach)))) &&
                                           (st2_reach_late_r == ((back != '0) &&
                                                                 (back <= seq_t'(reach_cut)))) &&
                                           (st2_gap_r == run_low_t'(back - 1'b1)) &&
                                           (st2_pos_r == diff[POS_W-1:0]))));
  end

  // Fills just below E: those in the line above its last held entry, and
  // when none is held there, also those drained since the last data. M
  // equals their count until a late packet restarts and stays at most that.
  logic [RUN_W-1:0] drain_fills_r;
  logic [RUN_W-1:0] fills_below;
  logic restarted_r;  // a late packet restarted since the last data sent

  always_comb begin
    int unsigned count;
    logic data_seen;
    line_idx_t idx;
    count = 0;
    data_seen = 1'b0;
    for (int unsigned j = 0; j < LINE; j++) begin
      idx = e_idx_r - line_idx_t'(j + 1);
      if (j < 32'(pending)) begin
        if (line_held_r[idx]) begin
          data_seen = 1'b1;
        end else if (!data_seen) begin
          count++;
        end
      end
    end
    if (!data_seen) count += 32'(drain_fills_r);
    fills_below = (count >= 2 ** RUN_W) ? '1 : RUN_W'(count);
  end

  // The late reach and the restart reach stand ready when a packet reaches
  // the compare
  logic run_base_ok;
  logic reach_base_ok;
  logic sent_data_r;

  assign run_base_ok = !st1_pkt || !e_valid_r ||
      (run_base_r == {2'b00, e_r[RUN_CMP_W-1:0]} + ~{2'b00, run_reach});
  assign reach_base_ok = !st1_pkt || !e_valid_r ||
      (reach_base_r == {2'b00, e_r[RUN_CMP_W-1:0]} + ~{2'b00, reach_cut});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_data_r   <= 1'b0;
      drain_fills_r <= '0;
      restarted_r   <= 1'b0;
    end else begin
      sent_data_r <= sent_data;
      if (drain && drain_held) begin
        drain_fills_r <= '0;
      end else if (drain && (drain_fills_r != '1)) begin
        drain_fills_r <= drain_fills_r + 1'b1;
      end
      if (sent_data) begin
        restarted_r <= 1'b0;
      end else if (u_deadline.late_restart) begin
        restarted_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_valid_r <= 1'b0;
      since_pkt_r   <= '1;
      run_age_r     <= '1;
      resync_age_r  <= '1;
    end else begin
      if (done_pkt) begin
        since_pkt_r <= '0;
      end else if (since_pkt_r != '1) begin
        since_pkt_r <= since_pkt_r + 1'b1;
      end
      if (st2_pkt && !pkt_full && cls_other && !run_extend) begin
        run_age_r <= '0;
      end else if (run_age_r != '1) begin
        run_age_r <= run_age_r + 1'b1;
      end
      if (run_done && take) begin
        resync_age_r <= '0;
      end else if (resync_age_r != '1) begin
        resync_age_r <= resync_age_r + 1'b1;
      end
      if (restart && cls_first) begin
        drain_valid_r <= 1'b1;
        drain_count_r <= st2_seq_r;
      end else if (drain) begin
        drain_count_r <= (drain_held && slot_resync_r[drain_slot]) ?
            slot_count_r[drain_slot] + 1'b1 : drain_count_r + 1'b1;
      end
    end
  end

  // One-expression forms, also taken by the formal proof
  a_decided_once_fv :
  assert property (@(posedge i_clk) !i_rst_n || decided_once);
  a_one_decision_fv :
  assert property (@(posedge i_clk) !i_rst_n || !(fire && st2_pkt));
  a_ahead_fv :
  assert property (@(posedge i_clk) !i_rst_n || (ahead_r == window_held));
  a_e_not_held_fv :
  assert property (@(posedge i_clk) !i_rst_n || !ahead[0]);
  a_line_clean_fv :
  assert property (@(posedge i_clk) !i_rst_n || (((line_held_r | line_timeout_r) & ~in_line) == '0));
  a_pending_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || (32'(pending) <= LINE - WINDOW));
  a_line_counts_fv :
  assert property (@(posedge i_clk) !i_rst_n || !drain_valid_r || line_counts_ok);
  a_drain_in_order_fv :
  assert property (@(posedge i_clk) !i_rst_n || drain_order_ok);
  a_no_skip_fv :
  assert property (@(posedge i_clk) !i_rst_n || no_skip);
  a_line_distinct_fv :
  assert property (@(posedge i_clk) !i_rst_n || line_distinct_ok);
  a_release_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || release_bound_ok);
  a_resync_fv :
  assert property (@(posedge i_clk) !i_rst_n || resync_ok);
  a_pipe_fv :
  assert property (@(posedge i_clk) !i_rst_n || pipe_ok);
  a_run_base_fv :
  assert property (@(posedge i_clk) !i_rst_n || run_base_ok);
  a_reach_base_fv :
  assert property (@(posedge i_clk) !i_rst_n || reach_base_ok);

  // Late packets below E restart the deadline only within M, and a stray or
  // a duplicate of a held number moves nothing. A packet sent as data ends
  // the fill run.
  a_late_rule_fv :
  assert property (@(posedge i_clk) !i_rst_n || (cls_behind == (st2_pkt && e_valid_r &&
      (st2_behind_r || st2_run_late_r))));
  a_stray_still_fv :
  assert property (@(posedge i_clk) !i_rst_n || !((cls_other && !run_done) ||
      (cls_late && !cls_behind)) || !(arrive || rebase || cls_behind || fire || sent_data));
  a_run_cleared_fv :
  assert property (@(posedge i_clk) !i_rst_n || !sent_data_r || (fill_run == '0));
  a_reach_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || (restart_reach <= fills_below));
  a_reach_exact_fv :
  assert property (@(posedge i_clk) !i_rst_n || restarted_r || (restart_reach == fills_below));
  a_slide_data_fv :
  assert property (@(posedge i_clk) !i_rst_n || !slide ||
      (sent_data == (slide_held_any || slide_next_held)));
  a_restart_in_reach_fv :
  assert property (@(posedge i_clk) !i_rst_n || !u_deadline.late_restart ||
      (cls_reach && (late_back != '0) && (64'(late_back) <= 64'(restart_reach))));

  // Values formed a cycle late are not read in that cycle
  a_e_groups_fv :
  assert property (@(posedge i_clk) !i_rst_n || !e_valid_r || e_moved_r ||
      ((e_group_ones_r == e_ones) && (e_group_zeros_r == e_zeros)));
  a_e_high_fv :
  assert property (@(posedge i_clk) !i_rst_n || !e_valid_r || e_moved_r ||
      ((e_high_up == e_r[SEQ_W-1:SEQ_LOW_W] + 1'b1) &&
       (e_high_down == e_r[SEQ_W-1:SEQ_LOW_W] - 1'b1)));
  a_e_carry_fv :
  assert property (@(posedge i_clk) !i_rst_n || !e_carry_r ||
      (e_moved_r && (e_high_up == e_r[SEQ_W-1:SEQ_LOW_W] + 1'b1)));
  a_st1_groups_fv :
  assert property (@(posedge i_clk) !i_rst_n || !st1_valid_r || (st1_group_ones_r == st1_ones));
  a_e_settled_fv :
  assert property (@(posedge i_clk) !i_rst_n || !e_moved_r || !e_valid_r ||
      (!st1_pkt && !advance && (pending != '0)));

`ifndef FORMAL
  // Valid frames are at least 90 bytes long, so this spacing keeps the line
  // below E from running into the window.
  a_packet_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_pkt |-> 32'(since_pkt_r) + 1 >= PKT_SPACING);
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_fe_ev, o_pkt_full}));
`endif

  if ((2 ** WIN_W != WINDOW) || (WINDOW < 2) || (2 ** SLOT_W != SLOTS)) begin : g_bad_window
    $error("igz_prx_seq: WINDOW and SLOTS must be powers of two");
  end
  if ((SEQ_LOW_W < STEP_W) || (SEQ_LOW_W <= WIN_W) || (REACH > 2 ** SEQ_LOW_W)) begin : g_bad_seq
    $error("igz_prx_seq: SEQ_W too narrow for the window");
  end
`endif

endmodule
