// Packet reorder window: payload slots, sequence decisions, hold timeout and read-out.
module igz_prx_win
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned WINDOW = 8,  // numbers held from E on, a power of two
    parameter int unsigned SLOTS = 16,
    parameter int unsigned GAP_LIMIT = GAP_FILL_LIMIT,
    parameter int unsigned SEQ_W = COUNT_W,  // narrower only in the proof
    localparam int unsigned PAYLOAD_WORDS = NCHAN / 8,
    localparam int unsigned PAYLOAD_WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // SLOT OFFER
    output logic                         o_free_valid,
    output logic    [        SLOT_W-1:0] o_free_slot,
    // PARSER
    input  logic                         i_claim,
    input  logic                         i_wr_valid,
    input  logic    [PAYLOAD_WORD_W-1:0] i_wr_word,
    input  logic    [              63:0] i_wr_data,
    input  logic                         i_done,
    input  logic                         i_done_ok,
    input  logic                         i_done_claimed,
    /* verilator lint_off UNUSEDSIGNAL */  // the proof keeps only the low bits
    input  count_t                       i_done_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared structs, this unit reads a few fields
    input  fe_cfg_t                      i_fe_cfg,
    input  plan_t                        i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_plan_active,
    input  logic                         i_trig_pending,
    // SPECTRUM STREAM
    output logic                         o_spec_valid,
    input  logic                         i_spec_ready,
    output spec_t                        o_spec,
    // EVENTS
    output fe_ev_t                       o_fe_ev,
    output logic                         o_pkt_full
);

  localparam int unsigned BYTES_PER_WORD = 8;
  localparam int unsigned CH_W = $clog2(NCHAN);
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned REACH = WINDOW + GAP_LIMIT;  // offsets from E a packet may land on
  localparam int unsigned POS_W = $clog2(REACH);
  localparam int unsigned STEP_W = $clog2(REACH + 1);  // numbers released by one decision
  localparam int unsigned LINE = 2 ** $clog2(2 * WINDOW + GAP_LIMIT + 1);
  localparam int unsigned LINE_W = $clog2(LINE);
  localparam int unsigned RAM_DEPTH = SLOTS * PAYLOAD_WORDS;
  localparam int unsigned RAM_ADDR_W = SLOT_W + PAYLOAD_WORD_W;
  localparam int unsigned QPTR_W = SLOT_W + 1;  // queue pointers with a wrap bit
  localparam int unsigned GAP_W = 4;
  localparam int unsigned RUN_LEN_W = 5;
  localparam int unsigned TIMER_W = 25;
  localparam int unsigned FILLS_W = 16;  // fills queued, the hold timeout waits at 2^15
  localparam int unsigned PF_DEPTH = 4;  // prefetched payload words
  localparam int unsigned PF_W = $clog2(PF_DEPTH);
  localparam int unsigned PKT_SPACING = (GAP_LIMIT + 1 > WINDOW) ? GAP_LIMIT + 1 : WINDOW;
  localparam int unsigned SEQ_LOW_W = (SEQ_W >= 16) ? 8 : SEQ_W - 2;  // carry-select split
  localparam int unsigned SEQ_HIGH_W = SEQ_W - SEQ_LOW_W;
  localparam int unsigned SEQ_GROUPS = (SEQ_W + SEQ_LOW_W - 1) / SEQ_LOW_W;
  localparam int unsigned TOP_LOW_W = TIMER_W / 2;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SEQ_LOW_W-1:0] seq_low_t;
  typedef logic [SEQ_HIGH_W-1:0] seq_high_t;
  typedef logic [SEQ_GROUPS-1:0] seq_groups_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LINE_W-1:0] line_idx_t;
  typedef logic [FILLS_W-1:0] fills_t;
  typedef logic [63:0] word_t;

  // Wide increments take their carries from flags of all-ones groups, which
  // are registered a cycle ahead. Synthesis turns a plain 48-bit increment
  // into a ripple chain that misses the clock.
  function automatic seq_groups_t seq_group_ones(seq_t value);
    seq_group_ones = '1;
    for (int unsigned i = 0; i < SEQ_W; i++) begin
      if (value[i] == 1'b0) seq_group_ones[i/SEQ_LOW_W] = 1'b0;
    end
  endfunction

  function automatic seq_t seq_increment(seq_t value, seq_groups_t group_ones);
    logic carry;
    for (int unsigned i = 0; i < SEQ_W; i++) begin
      carry = 1'b1;
      for (int unsigned group = 0; group < i / SEQ_LOW_W; group++) begin
        carry = carry & group_ones[group];
      end
      for (int unsigned j = (i / SEQ_LOW_W) * SEQ_LOW_W; j < i; j++) begin
        carry = carry & value[j];
      end
      seq_increment[i] = value[i] ^ carry;
    end
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic live_r;

  // Settings, registered so that they stay off the decision paths
  logic [GAP_W-1:0] gap_max_r;
  logic [RUN_LEN_W-1:0] run_needed_r;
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

  // Slots
  logic [SLOTS-1:0] busy_r;
  logic [SLOTS-1:0] busy_nxt;
  logic [SLOTS-1:0] writing_r;
  logic [SLOTS-1:0] writing_nxt;
  logic free_valid_r;
  slot_t free_slot_r;
  logic claim_open_r;
  slot_t claim_slot_r;
  seq_t slot_count_r[SLOTS];
  logic [SLOTS-1:0] slot_resync_r;
  fills_t slot_fills_r[SLOTS];  // fills queued just ahead of the slot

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

  // Line of numbers: pending release below E, the window from E on
  logic [WINDOW-1:0] ahead_r;
  logic [WINDOW-1:0] ahead_nxt;
  logic [LINE-1:0] line_held_r;
  logic [LINE-1:0] line_held_nxt;
  logic [LINE-1:0] line_timeout_r;
  logic [LINE-1:0] line_timeout_nxt;
  slot_t line_slot_r[LINE];

  // Hold timeout. The deadline of E is timer_r + owed_r x FE_PERIOD cycles away.
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic timer_zero_r;
  logic timer_zero_nxt;
  logic [STEP_W-1:0] owed_r;
  logic [STEP_W-1:0] owed_nxt;

  // Release queue
  slot_t q_slot_r[SLOTS];
  logic [QPTR_W-1:0] q_wr_r;
  logic [QPTR_W-1:0] q_rd_r;
  fills_t tail_fills_r;
  fills_t tail_fills_nxt;

  // Payload fetch
  logic f_active_r;
  slot_t f_slot_r;
  logic [PAYLOAD_WORD_W-1:0] f_word_r;
  logic [QPTR_W-1:0] f_ptr_r;
  logic rd_d1_r;
  logic rd_d2_r;
  word_t ram_word_r;
  word_t pf_word_r[PF_DEPTH];
  logic [PF_W-1:0] pf_wr_r;
  logic [PF_W-1:0] pf_rd_r;
  logic [PF_W:0] pf_count_r;

  // Output
  logic busy_out_r;
  logic [CH_W-1:0] out_ch_r;
  logic cur_fill_r;
  logic cur_resync_r;
  seq_t cur_count_r;
  slot_t cur_slot_r;
  seq_groups_t cur_group_ones_r;
  seq_t out_next_r;  // one above cur_count_r, a cycle behind it
  logic out_stale_r;
  logic out_valid_r;
  spec_t out_spec_r;
  logic out_data_r;
  slot_t out_slot_r;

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

  assign e_high_wide_up = seq_increment(
      {e_r[SEQ_W-1:SEQ_LOW_W], seq_low_t'('1)}, {e_group_ones_r[SEQ_GROUPS-1:1], 1'b1}
  );
  assign e_high_wide_down = seq_increment(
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
  assign st1_seq_next = seq_increment(st1_seq_r, st1_group_ones_r);

  // ==========================================================================
  // CLASSIFICATION
  // ==========================================================================
  logic [REACH-1:0] ahead;  // held numbers from E on
  logic pos_in_window;
  logic cls_first;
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
  logic free_done;

  // The window is also kept aligned to E in ahead_r, to keep the line
  // multiplexers off the decision path
  assign ahead = REACH'(ahead_r);

  assign pos_in_window = (32'(st2_pos_r) < WINDOW);

  assign cls_first = st2_pkt && !e_valid_r;
  assign cls_late = st2_pkt && e_valid_r &&
      (st2_behind_r || (st2_near_r && pos_in_window && ahead[st2_pos_r]));
  assign cls_hold = st2_pkt && e_valid_r && st2_near_r && pos_in_window && !ahead[st2_pos_r];
  assign cls_slide = st2_pkt && e_valid_r && st2_near_r && !pos_in_window &&
      (32'(st2_pos_r) - (WINDOW - 1) <= 32'(gap_max_r));
  assign cls_other = st2_pkt && e_valid_r && !cls_late && !cls_hold && !cls_slide;

  assign run_len_ext = (run_len_r == '1) ? run_len_r : run_len_r + 1'b1;
  assign run_extend = cls_other && st2_run_hit_r;
  assign run_done = run_extend && (run_len_ext >= run_needed_r) && (!wd_cfg_on_r || run_fill_r);

  assign wants_slot = cls_first || cls_hold || cls_slide || run_done;
  assign pkt_full = wants_slot && !st2_claimed_r;
  assign take = wants_slot && st2_claimed_r;
  assign free_done = st2_valid_r && st2_claimed_r && !take;

  // ==========================================================================
  // HOLD TIMEOUT
  // ==========================================================================
  logic pending_empty;
  logic wd_may_fill;
  logic expired;  // the deadline of E has passed
  logic fire;

  assign pending_empty = (r_idx_r == e_idx_r);
  assign expired = e_valid_r && wd_cfg_on_r && wd_on_r && timer_zero_r && (owed_r == '0);

  // A fill waits while a packet is on its way to a decision and while the
  // last decision is still being released, so one decision is made per cycle
  // and E never moves in two cycles in a row.
  assign fire = expired && !done_pkt && !st1_pkt && !st2_pkt && pending_empty && wd_may_fill &&
      !tail_fills_r[FILLS_W-1];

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

  // Fill limit, with wd_run cleared by every packet that enters the release queue
  igz_fill_limit u_fill_limit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_plan        (i_plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .i_gap_max     (gap_max_r),
      .i_clear       (drain && drain_held),
      .i_fill        (fire),
      .o_may_fill    (wd_may_fill)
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

  // Deadline of E. A packet that arrives as E is due at once, a number sent
  // by a slide or a resynchronization is due when it is sent, and every other
  // number one FE_PERIOD after the one before it. A fill is made only at a
  // deadline, so its successors count whole periods from there. The zero
  // flag of the timer is registered beside it to keep the 25-bit compare off
  // the fill decision.
  always_comb begin
    timer_nxt = timer_r;
    timer_zero_nxt = timer_zero_r;
    owed_nxt = owed_r;
    if (wd_cfg_on_r && !wd_on_r) begin
      timer_nxt = top_r;
      timer_zero_nxt = top_zero_r;
      owed_nxt = '0;
    end else if (rebase) begin
      timer_nxt = top_less_r;
      timer_zero_nxt = top_less_zero_r;
      owed_nxt = '0;
    end else if (arrive) begin
      timer_nxt = top_less_r;
      timer_zero_nxt = top_less_zero_r;
      owed_nxt = step - 1'b1;
    end else if (fire) begin
      timer_nxt = period_less_r;
      timer_zero_nxt = period_less_zero_r;
      owed_nxt = step - 1'b1;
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
  // RELEASE QUEUE AND OUTPUT
  // ==========================================================================
  logic q_empty;
  slot_t head_slot;
  fills_t head_fills;
  logic out_load;
  logic start;
  logic start_fill;
  logic start_data;
  logic emit;
  logic emit_fill;
  logic emit_resync;
  seq_t emit_count;
  slot_t emit_slot;
  logic [CH_W-1:0] emit_ch;
  logic emit_last;
  word_t emit_word;
  logic pf_pop;
  logic out_free;

  assign q_empty = (q_wr_r == q_rd_r);
  assign head_slot = q_slot_r[q_rd_r[SLOT_W-1:0]];
  assign head_fills = q_empty ? tail_fills_r : slot_fills_r[head_slot];

  assign out_load = !out_valid_r || i_spec_ready;
  assign start_fill = !busy_out_r && (head_fills != '0);
  assign start_data = !busy_out_r && !q_empty && (head_fills == '0) && (pf_count_r != '0);
  assign start = out_load && (start_fill || start_data);

  assign emit = start || (out_load && busy_out_r && (cur_fill_r || (pf_count_r != '0)));
  assign emit_ch = busy_out_r ? out_ch_r : '0;
  assign emit_fill = busy_out_r ? cur_fill_r : start_fill;
  assign emit_resync = busy_out_r ? cur_resync_r : (start_data && slot_resync_r[head_slot]);
  assign emit_count = busy_out_r ? cur_count_r :
      (start_fill ? out_next_r : slot_count_r[head_slot]);
  assign emit_slot = busy_out_r ? cur_slot_r : head_slot;
  assign emit_last = (emit_ch == CH_W'(NCHAN - 1));
  assign emit_word = pf_word_r[pf_rd_r];
  assign pf_pop = emit && !emit_fill && (emit_ch[2:0] == 3'd7);

  assign out_free = out_valid_r && i_spec_ready && out_spec_r.last && out_data_r;

  // Tail fills: one may start and one may be added in the same cycle
  logic   tail_taken;
  logic   tail_added;
  fills_t tail_fills_less;

  assign tail_taken = start && start_fill && q_empty;
  assign tail_added = drain && !drain_held;
  assign tail_fills_less = tail_fills_r - 1'b1;

  always_comb begin
    tail_fills_nxt = tail_fills_r;
    if (drain && drain_held) begin
      tail_fills_nxt = '0;
    end else if (tail_added && !tail_taken) begin
      tail_fills_nxt = tail_fills_r + 1'b1;
    end else if (tail_taken && !tail_added) begin
      tail_fills_nxt = tail_fills_less;
    end
  end

  // ==========================================================================
  // PAYLOAD FETCH
  // ==========================================================================
  logic f_load;
  logic rd_issue;
  logic pf_credit;
  logic ram_en;
  logic [RAM_ADDR_W-1:0] ram_addr;
  word_t ram_rdata;

  assign f_load = !f_active_r && (f_ptr_r != q_wr_r);
  assign pf_credit = (32'(pf_count_r) + 32'(rd_d1_r) + 32'(rd_d2_r)) < PF_DEPTH;
  assign rd_issue = live_r && f_active_r && pf_credit && !i_wr_valid;

  // Parser writes take the port, reads fill in the gaps
  assign ram_en = live_r && (i_wr_valid || rd_issue);
  assign ram_addr = i_wr_valid ? {claim_slot_r, i_wr_word} : {f_slot_r, f_word_r};

  igz_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(64)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (i_wr_valid),
      .i_addr (ram_addr),
      .i_wdata(i_wr_data),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // SLOT OFFER
  // ==========================================================================
  slot_t offer_slot;
  logic  offer_valid;

  always_comb begin
    busy_nxt = busy_r;
    writing_nxt = writing_r;
    if (st1_valid_r && st1_claimed_r) begin
      writing_nxt[st1_slot_r] = 1'b0;
    end
    if (free_done) begin
      busy_nxt[st2_slot_r] = 1'b0;
    end
    if (out_free) begin
      busy_nxt[out_slot_r] = 1'b0;
    end
    if (i_claim) begin
      busy_nxt[free_slot_r] = 1'b1;
      writing_nxt[free_slot_r] = 1'b1;
    end
  end

  always_comb begin
    offer_valid = 1'b0;
    offer_slot  = '0;
    for (int unsigned slot = SLOTS; slot > 0; slot--) begin
      if (!busy_nxt[slot-1]) begin
        offer_valid = 1'b1;
        offer_slot  = slot_t'(slot - 1);
      end
    end
  end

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
      live_r <= 1'b0;
      period_on_r <= 1'b0;
      period_on_late_r <= 1'b0;
      wd_cfg_on_r <= 1'b0;
      wd_on_r <= 1'b0;
      busy_r <= '0;
      writing_r <= '0;
      free_valid_r <= 1'b0;
      claim_open_r <= 1'b0;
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
      timer_r <= '0;
      timer_zero_r <= 1'b1;
      owed_r <= '0;
      e_moved_r <= 1'b1;
      e_carry_r <= 1'b0;
      out_stale_r <= 1'b1;
      q_wr_r <= '0;
      q_rd_r <= '0;
      tail_fills_r <= '0;
      f_active_r <= 1'b0;
      f_ptr_r <= '0;
      rd_d1_r <= 1'b0;
      rd_d2_r <= 1'b0;
      pf_wr_r <= '0;
      pf_rd_r <= '0;
      pf_count_r <= '0;
      busy_out_r <= 1'b0;
      out_ch_r <= '0;
      out_valid_r <= 1'b0;
      out_data_r <= 1'b0;
      ev_r <= '0;
      full_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
      period_on_r <= (period_r != '0);
      period_on_late_r <= period_on_r;
      wd_cfg_on_r <= period_on_late_r;
      wd_on_r <= wd_cfg_on_r;
      busy_r <= busy_nxt;
      writing_r <= writing_nxt;
      free_valid_r <= offer_valid;
      if (i_claim) begin
        claim_open_r <= 1'b1;
      end else if (i_done) begin
        claim_open_r <= 1'b0;
      end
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
      timer_r <= timer_nxt;
      timer_zero_r <= timer_zero_nxt;
      owed_r <= owed_nxt;
      e_moved_r <= restart || (advance && (step != '0));
      e_carry_r <= e_carry_nxt;
      out_stale_r <= start;
      if (drain && drain_held) begin
        q_wr_r <= q_wr_r + 1'b1;
      end
      if (start && start_data) begin
        q_rd_r <= q_rd_r + 1'b1;
      end
      tail_fills_r <= tail_fills_nxt;
      if (f_load) begin
        f_active_r <= 1'b1;
        f_ptr_r <= f_ptr_r + 1'b1;
      end else if (rd_issue && (f_word_r == PAYLOAD_WORD_W'(PAYLOAD_WORDS - 1))) begin
        f_active_r <= 1'b0;
      end
      rd_d1_r <= rd_issue;
      rd_d2_r <= rd_d1_r;
      if (rd_d2_r) begin
        pf_wr_r <= pf_wr_r + 1'b1;
      end
      if (pf_pop) begin
        pf_rd_r <= pf_rd_r + 1'b1;
      end
      pf_count_r <= pf_count_r + (PF_W + 1)'(rd_d2_r) - (PF_W + 1)'(pf_pop);
      if (start) begin
        busy_out_r <= 1'b1;
        out_ch_r   <= CH_W'(1);
      end else if (out_load && busy_out_r && emit) begin
        out_ch_r <= out_ch_r + 1'b1;
        if (emit_last) begin
          busy_out_r <= 1'b0;
        end
      end
      if (out_load) begin
        out_valid_r <= emit;
      end
      if (out_load && emit) begin
        out_data_r <= !emit_fill;
      end
      ev_r   <= ev_nxt;
      full_r <= pkt_full;
    end
  end

  // Payload, counts and settings, qualified by the control state above
  always_ff @(posedge i_clk) begin
    gap_max_r <= (i_fe_cfg.gap_fill_max > GAP_W'(GAP_LIMIT)) ? GAP_W'(GAP_LIMIT) :
        i_fe_cfg.gap_fill_max;
    run_needed_r <= (i_fe_cfg.resync_run == '0) ? RUN_LEN_W'(1) : RUN_LEN_W'(i_fe_cfg.resync_run);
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
    free_slot_r <= offer_slot;
    if (i_claim) begin
      claim_slot_r <= free_slot_r;
    end

    st1_ok_r <= i_done_ok;
    st1_claimed_r <= i_done_claimed;
    st1_slot_r <= claim_slot_r;
    st1_seq_r <= i_done_seq[SEQ_W-1:0];
    st1_group_ones_r <= seq_group_ones(i_done_seq[SEQ_W-1:0]);

    st2_ok_r <= st1_ok_r;
    st2_claimed_r <= st1_claimed_r;
    st2_slot_r <= st1_slot_r;
    st2_seq_r <= st1_seq_r;
    st2_seq_next_r <= st1_seq_next;
    st2_near_r <= st1_high_zero && (32'(st1_low_diff[SEQ_LOW_W-1:0]) < REACH);
    st2_behind_r <= st1_high_ones && (&st1_low_diff[SEQ_LOW_W-1:WIN_W]);
    st2_pos_r <= st1_low_diff[POS_W-1:0];
    st2_run_hit_r <= run_valid_r && (st1_seq_r == run_next_r);

    e_r <= e_nxt;
    e_group_ones_r <= seq_group_ones(e_now);
    e_group_zeros_r <= seq_group_ones(~e_now);
    run_next_r <= run_next_nxt;
    if (take) begin
      line_slot_r[place_idx] <= st2_slot_r;
      slot_count_r[st2_slot_r] <= st2_seq_r;
      slot_resync_r[st2_slot_r] <= run_done;
    end

    if (drain && drain_held) begin
      q_slot_r[q_wr_r[SLOT_W-1:0]] <= drain_slot;
      slot_fills_r[drain_slot] <= tail_taken ? tail_fills_less : tail_fills_r;
    end
    if (start && start_fill && !q_empty) begin
      slot_fills_r[head_slot] <= head_fills - 1'b1;
    end

    if (f_load) begin
      f_slot_r <= q_slot_r[f_ptr_r[SLOT_W-1:0]];
      f_word_r <= '0;
    end else if (rd_issue) begin
      f_word_r <= f_word_r + 1'b1;
    end
    ram_word_r <= ram_rdata;
    if (rd_d2_r) begin
      pf_word_r[pf_wr_r] <= ram_word_r;
    end

    if (start) begin
      cur_fill_r <= start_fill;
      cur_resync_r <= emit_resync;
      cur_count_r <= emit_count;
      cur_slot_r <= emit_slot;
      cur_group_ones_r <= seq_group_ones(emit_count);
    end
    out_next_r <= seq_increment(cur_count_r, cur_group_ones_r);
    if (out_load && emit) begin
      out_spec_r.power  <= emit_fill ? '0 : emit_word[BYTES_PER_WORD*emit_ch[2:0]+:POWER_W];
      out_spec_r.first  <= (emit_ch == '0);
      out_spec_r.last   <= emit_last;
      out_spec_r.fill   <= emit_fill;
      out_spec_r.resync <= emit_resync;
      out_spec_r.count  <= count_t'(emit_count);
      out_slot_r        <= emit_slot;
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free_slot = free_slot_r;
  assign o_spec_valid = out_valid_r;
  assign o_spec = out_spec_r;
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
  seq_groups_t cur_ones;
  logic [SLOTS-1:0] slot_held;  // held in the line, window or pending
  logic [SLOTS-1:0] slot_queued;
  logic line_counts_ok;
  logic no_skip;
  logic decided_once;
  logic drain_order_ok;
  logic out_order_ok;
  logic out_started_r;
  logic drain_valid_r;
  seq_t drain_count_r;  // number of the entry at the release pointer
  logic [7:0] since_pkt_r;  // cycles since the last valid packet, saturating
  line_idx_t pending;
  logic owners_ok;
  logic distinct_ok;
  logic release_bound_ok;
  logic queue_counts_ok;
  logic fetch_ok;
  logic resync_ok;
  logic pipe_ok;
  logic [7:0] run_age_r;  // cycles since the decision that began the run
  logic [7:0] resync_age_r;  // cycles since the last resynchronization

  assign pending  = e_idx_r - r_idx_r;
  assign e_ones   = seq_group_ones(e_r);
  assign e_zeros  = seq_group_ones(~e_r);
  assign st1_ones = seq_group_ones(st1_seq_r);
  assign cur_ones = seq_group_ones(cur_count_r);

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
    slot_queued = '0;
    for (int unsigned pos = 0; pos < SLOTS; pos++) begin
      if (QPTR_W'(pos) < QPTR_W'(q_wr_r - q_rd_r)) begin
        slot_queued[q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(pos)]] = 1'b1;
      end
    end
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

  // Data leave the line and the output in number order
  always_comb begin
    drain_order_ok = !drain || !drain_held || slot_resync_r[drain_slot] ||
        (slot_count_r[drain_slot] == drain_count_r);
    out_order_ok = !(start && start_data) || !out_started_r || slot_resync_r[head_slot] ||
        (slot_count_r[head_slot] == out_next_r);
  end

  // A valid packet is taken or counted under exactly one drop cause
  always_comb begin
    logic [1:0] causes;
    causes = 2'(take) + 2'(cls_late) + 2'(cls_other && !run_done) + 2'(pkt_full);
    decided_once = !st2_pkt || (causes == 2'd1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_started_r <= 1'b0;
      drain_valid_r <= 1'b0;
      since_pkt_r   <= '1;
      run_age_r     <= '1;
      resync_age_r  <= '1;
    end else begin
      if (start) begin
        out_started_r <= 1'b1;
      end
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

  // SLOT OWNERSHIP
  // A slot in use has exactly one owner: the open claim, a decision stage,
  // the line, the release queue, the spectrum being sent or the last channel
  // waiting at the output.
  always_comb begin
    logic [SLOTS-1:0] own_claim;
    logic [SLOTS-1:0] own_st1;
    logic [SLOTS-1:0] own_st2;
    logic [SLOTS-1:0] own_cur;
    logic [SLOTS-1:0] own_out;
    logic [SLOTS-1:0] owned;
    own_claim = '0;
    own_st1   = '0;
    own_st2   = '0;
    own_cur   = '0;
    own_out   = '0;
    if (claim_open_r) own_claim[claim_slot_r] = 1'b1;
    if (st1_valid_r && st1_claimed_r) own_st1[st1_slot_r] = 1'b1;
    if (st2_valid_r && st2_claimed_r) own_st2[st2_slot_r] = 1'b1;
    if (busy_out_r && !cur_fill_r) own_cur[cur_slot_r] = 1'b1;
    if (out_valid_r && out_data_r && out_spec_r.last) own_out[out_slot_r] = 1'b1;
    owned = own_claim | own_st1 | own_st2 | slot_held | slot_queued | own_cur | own_out;
    owners_ok = (owned == busy_r) && (writing_r == (own_claim | own_st1)) &&
        (32'($countones(own_claim)) + 32'($countones(own_st1)) + 32'($countones(own_st2)) +
         32'($countones(slot_held)) + 32'($countones(slot_queued)) + 32'($countones(own_cur)) +
         32'($countones(own_out)) == 32'($countones(owned)));
  end

  // No slot sits twice in the line or in the queue, and one resynchronized
  // packet at most waits in the line
  always_comb begin
    int unsigned resyncs;
    distinct_ok = 1'b1;
    resyncs = 0;
    for (int unsigned j = 0; j < LINE; j++) begin
      if (line_held_r[j] && slot_resync_r[line_slot_r[j]]) resyncs++;
    end
    if (resyncs > 1) distinct_ok = 1'b0;
    for (int unsigned j = 0; j < LINE; j++) begin
      for (int unsigned k = j + 1; k < LINE; k++) begin
        if (line_held_r[j] && line_held_r[k] && (line_slot_r[j] == line_slot_r[k])) begin
          distinct_ok = 1'b0;
        end
      end
    end
    for (int unsigned j = 0; j < SLOTS; j++) begin
      for (int unsigned k = j + 1; k < SLOTS; k++) begin
        if ((QPTR_W'(k) < QPTR_W'(q_wr_r - q_rd_r)) &&
            (q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(j)] == q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(k)])) begin
          distinct_ok = 1'b0;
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

  // Counts along the release queue: each data entry follows the fills queued
  // ahead of it, and the release pointer follows the queue tail.
  always_comb begin
    seq_t base;
    queue_counts_ok = 1'b1;
    base = cur_count_r + 1'b1;
    for (int unsigned pos = 0; pos < SLOTS; pos++) begin
      if (QPTR_W'(pos) < QPTR_W'(q_wr_r - q_rd_r)) begin
        if ((pos == 0) && !out_started_r) begin
          if (slot_fills_r[q_slot_r[SLOT_W'(q_rd_r)]] != '0) queue_counts_ok = 1'b0;
        end else if (!slot_resync_r[q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(pos)]] &&
                     (slot_count_r[q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(pos)]] !=
                      base + seq_t'(slot_fills_r[q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(pos)]]))) begin
          queue_counts_ok = 1'b0;
        end
        base = slot_count_r[q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(pos)]] + 1'b1;
      end
    end
    if (!out_started_r && (q_wr_r == q_rd_r) && (tail_fills_r != '0)) queue_counts_ok = 1'b0;
    if (drain_valid_r && (out_started_r || (q_wr_r != q_rd_r)) &&
        (drain_count_r != base + seq_t'(tail_fills_r))) begin
      queue_counts_ok = 1'b0;
    end
    if (drain_valid_r != e_valid_r) queue_counts_ok = 1'b0;
    if ((busy_out_r || out_valid_r) && !out_started_r) queue_counts_ok = 1'b0;
    if (e_valid_r && !out_started_r && (q_wr_r == q_rd_r) &&
        ((pending == '0) || !line_held_r[r_idx_r])) begin
      queue_counts_ok = 1'b0;
    end
    if (!e_valid_r && ((pending != '0) || (line_held_r != '0) || (q_wr_r != q_rd_r) ||
                       (tail_fills_r != '0) || out_started_r)) begin
      queue_counts_ok = 1'b0;
    end
  end

  // Words in the prefetch path are those fetched and not yet sent
  always_comb begin
    int cur_left;
    int expected;
    cur_left = (busy_out_r && !cur_fill_r) ? PAYLOAD_WORDS - 32'(out_ch_r[CH_W-1:3]) : 0;
    expected = 32'(QPTR_W'(f_ptr_r - q_rd_r)) * PAYLOAD_WORDS + cur_left -
        (f_active_r ? PAYLOAD_WORDS - 32'(f_word_r) : 0);
    fetch_ok = (32'(pf_count_r) + 32'(rd_d1_r) + 32'(rd_d2_r) == expected) &&
        (QPTR_W'(f_ptr_r - q_rd_r) <= QPTR_W'(q_wr_r - q_rd_r)) &&
        (32'(pf_count_r) + 32'(rd_d1_r) + 32'(rd_d2_r) <= PF_DEPTH);
    if (f_active_r) begin
      if (f_ptr_r == q_rd_r) begin
        if (!busy_out_r || cur_fill_r || (f_slot_r != cur_slot_r)) fetch_ok = 1'b0;
      end else if (f_slot_r != q_slot_r[SLOT_W'(f_ptr_r-1'b1)]) begin
        fetch_ok = 1'b0;
      end
    end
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

  // E and the run do not move while a packet is between its stages
  always_comb begin
    seq_t diff;
    diff = st2_seq_r - e_now;
    pipe_ok = !st2_pkt || ((st2_seq_next_r == st2_seq_r + 1'b1) &&
                           (st2_run_hit_r == (run_valid_r && (st2_seq_r == run_next_r))) &&
                           (!e_valid_r || ((st2_near_r == (diff < seq_t'(REACH))) &&
                                           (st2_behind_r == (&diff[SEQ_W-1:WIN_W])) &&
                                           (st2_pos_r == diff[POS_W-1:0]))));
  end

  // One-expression forms, also taken by the formal proof
  a_decided_once_fv :
  assert property (@(posedge i_clk) !i_rst_n || decided_once);
  a_one_decision_fv :
  assert property (@(posedge i_clk) !i_rst_n || !(fire && st2_pkt));
  a_timer_zero_fv :
  assert property (@(posedge i_clk) !i_rst_n || (timer_zero_r == (timer_r == '0)));
  a_load_zero_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((top_zero_r == (top_r == '0)) &&
      (top_less_zero_r == (top_less_r == '0)) && (period_less_zero_r == (period_less_r == '0))));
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
  a_held_not_free_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_held & ~busy_r) == '0));
  a_held_not_writing_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_held & writing_r) == '0));
  a_held_not_queued_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_held & slot_queued) == '0));
  a_queued_busy_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_queued & ~busy_r) == '0));
  a_offer_free_fv :
  assert property (@(posedge i_clk) !i_rst_n || !free_valid_r || !busy_r[free_slot_r]);
  a_queue_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || (32'(QPTR_W'(q_wr_r - q_rd_r)) <= SLOTS));
  a_read_not_written_fv :
  assert property (@(posedge i_clk) !i_rst_n || !rd_issue || !writing_r[f_slot_r]);
  a_read_busy_fv :
  assert property (@(posedge i_clk) !i_rst_n || !rd_issue || busy_r[f_slot_r]);
  a_owners_fv :
  assert property (@(posedge i_clk) !i_rst_n || owners_ok);
  a_distinct_fv :
  assert property (@(posedge i_clk) !i_rst_n || distinct_ok);
  a_release_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || release_bound_ok);
  a_queue_counts_fv :
  assert property (@(posedge i_clk) !i_rst_n || queue_counts_ok);
  a_fetch_fv :
  assert property (@(posedge i_clk) !i_rst_n || fetch_ok);
  a_resync_fv :
  assert property (@(posedge i_clk) !i_rst_n || resync_ok);
  a_pipe_fv :
  assert property (@(posedge i_clk) !i_rst_n || pipe_ok);
  a_prefetch_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || (32'(pf_count_r) <= PF_DEPTH));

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
  a_cur_groups_fv :
  assert property (@(posedge i_clk) !i_rst_n || !out_started_r || (cur_group_ones_r == cur_ones));
  a_e_settled_fv :
  assert property (@(posedge i_clk) !i_rst_n || !e_moved_r || !e_valid_r ||
      (!st1_pkt && !advance && (pending != '0)));
  a_out_next_fv :
  assert property (@(posedge i_clk) !i_rst_n || !out_started_r || out_stale_r ||
      (out_next_r == cur_count_r + 1'b1));
  a_out_settled_fv :
  assert property (@(posedge i_clk) !i_rst_n || !out_stale_r || !start);

  // Each number leaves once and in order: a data spectrum carries the count
  // after the one before it, unless it starts a new numbering.
  a_in_order_fv :
  assert property (@(posedge i_clk) !i_rst_n || out_order_ok);
  a_first_is_data_fv :
  assert property (@(posedge i_clk) !i_rst_n || !start || out_started_r || start_data);

`ifndef FORMAL
  // Parser handshake
  a_claim_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_free_valid);
  a_one_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> !claim_open_r || i_done);
  a_write_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> claim_open_r);
  a_done_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_done_claimed |-> claim_open_r);

  // Valid frames are at least 90 bytes long, so this spacing keeps the line
  // below E from running into the window.
  a_packet_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_pkt |-> 32'(since_pkt_r) + 1 >= PKT_SPACING);

  // Output
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid && !i_spec_ready |=> o_spec_valid && $stable(
      o_spec
  ));
  a_fills_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&tail_fills_r));
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_spec_valid, o_free_valid, o_fe_ev, o_pkt_full, ram_en}
  ));
`endif

  if ((NCHAN % BYTES_PER_WORD != 0) || (NCHAN < 16) || (2 ** PAYLOAD_WORD_W != PAYLOAD_WORDS)) begin : g_bad_nchan
    $error("igz_prx_win: NCHAN must be a power of two of at least 16");
  end
  if ((2 ** WIN_W != WINDOW) || (WINDOW < 2) || (2 ** SLOT_W != SLOTS)) begin : g_bad_window
    $error("igz_prx_win: WINDOW and SLOTS must be powers of two");
  end
  if ((SEQ_LOW_W < STEP_W) || (SEQ_LOW_W <= WIN_W) || (REACH > 2 ** SEQ_LOW_W)) begin : g_bad_seq
    $error("igz_prx_win: SEQ_W too narrow for the window");
  end
`endif

endmodule
