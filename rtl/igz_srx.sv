// Stream front end: stores whole spectra, applies the sequence rules and fills gaps.
module igz_srx
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned BEAMS = 1,
    localparam int unsigned TUSER_W = COUNT_W + ((BEAMS > 1) ? BEAM_W : 0)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // INPUT STREAM
    input  logic           i_spec_tvalid,
    output logic           o_spec_tready,
    input  logic    [63:0] i_spec_tdata,
    input  logic           i_spec_tlast,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [TUSER_W-1:0] i_spec_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared structs, this unit reads a few fields
    input  fe_cfg_t        i_fe_cfg,
    input  plan_t          i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           i_plan_active,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [BEAMS-1:0] i_trig_pending,
    input  logic    [BEAMS-1:0] i_beam_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // SPECTRUM STREAM
    output logic           o_spec_valid,
    input  logic           i_spec_ready,
    output spec_t          o_spec,
    // EVENTS
    output fe_ev_t [BEAMS-1:0] o_ev
);

  localparam int unsigned BYTES_PER_BEAT = 8;
  localparam int unsigned BEATS = NCHAN / BYTES_PER_BEAT;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned CH_W = $clog2(NCHAN);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned GAP_W = 4;
  localparam int unsigned RUN_LEN_W = 5;
  localparam int unsigned TIMER_W = 25;
  localparam int unsigned OWED_W = 16;  // watchdog fills queued, kept below 2^15

  typedef logic [63:0] beat_t;

  // ==========================================================================
  // STATE
  // ==========================================================================
  // Input side
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic discard_r;
  logic discard_nxt;
  logic wr_sel_r;
  logic wr_sel_nxt;
  count_t spec_count_r;  // counter of the spectrum being received
  count_t diff_r;  // that counter less N
  count_t diff_nxt;
  logic diff_load_r;  // the counter less N is formed in the cycle after the first beat
  count_t spec_next_r;  // counter + 1, formed in the same cycle
  logic run_hit_r;  // that counter continues the open run

  // Sequence state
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
  logic [OWED_W-1:0] owed_r;
  logic [OWED_W-1:0] owed_nxt;

  // Settings, registered so that they stay off the decision paths
  logic [GAP_W-1:0] gap_max_r;
  logic [RUN_LEN_W-1:0] run_needed_r;
  logic wd_enabled_cfg_r;
  logic [TIMER_W-1:0] reload_accept_r;
  logic [TIMER_W-1:0] reload_fire_r;
  logic wd_enabled_r;

  // Slots
  beat_t slot_data_r[SLOTS][BEATS];
  logic [SLOTS-1:0] slot_full_r;
  logic [SLOTS-1:0] slot_full_nxt;
  count_t slot_count_r[SLOTS];
  logic [GAP_W-1:0] slot_gap_r[SLOTS];
  logic [OWED_W-1:0] slot_owed_r[SLOTS];
  logic [SLOTS-1:0] slot_resync_r;

  // Output side
  logic rd_sel_r;
  logic rd_sel_nxt;
  logic busy_r;
  logic busy_nxt;
  logic [CH_W-1:0] out_ch_r;
  logic [CH_W-1:0] out_ch_nxt;
  logic cur_fill_r;
  logic cur_resync_r;
  count_t cur_count_r;
  count_t cur_next_r;
  count_t out_next_r;  // counter of the next fill
  count_t out_next_nxt;
  logic out_valid_r;
  spec_t out_spec_r;

  fe_ev_t ev_nxt;
  fe_ev_t ev_r;

  // ==========================================================================
  // INPUT BEATS
  // ==========================================================================
  logic live_r;
  logic tready;
  logic beat_fire;
  logic beat_keep;
  logic first_beat;
  logic at_end;
  logic complete;
  logic short_spec;
  logic long_spec;

  // Ready comes from this register, never from the reset pin, to keep the
  // reset net off every output path. It is low in reset and in the first cycle
  // after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign tready = live_r && !slot_full_r[wr_sel_r];
  assign o_spec_tready = tready;

  assign beat_fire = i_spec_tvalid && tready;
  assign beat_keep = beat_fire && !discard_r;
  assign first_beat = beat_keep && (beat_r == '0);
  assign at_end = (beat_r == BEAT_W'(BEATS - 1));
  assign complete = beat_keep && i_spec_tlast && at_end;
  assign short_spec = beat_keep && i_spec_tlast && !at_end;
  assign long_spec = beat_keep && !i_spec_tlast && at_end;

  always_comb begin
    beat_nxt = beat_r;
    discard_nxt = discard_r;
    if (beat_fire) begin
      if (discard_r) begin
        discard_nxt = !i_spec_tlast;
      end else if (i_spec_tlast || at_end) begin
        beat_nxt = '0;
        discard_nxt = !i_spec_tlast;
      end else begin
        beat_nxt = beat_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // CLASSIFICATION
  // ==========================================================================
  logic [GAP_W-1:0] gap_max;
  logic [RUN_LEN_W-1:0] run_needed;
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

  assign gap_max = gap_max_r;
  assign run_needed = run_needed_r;

  assign diff_high_zero = (diff_r[COUNT_W-1:GAP_W] == '0);
  assign diff_high_ones = &diff_r[COUNT_W-1:GAP_W];

  assign cls_first = !n_valid_r;
  assign cls_next = n_valid_r && (diff_r == '0);
  assign cls_gap = n_valid_r && diff_high_zero && (diff_r[GAP_W-1:0] != '0) &&
      (diff_r[GAP_W-1:0] <= gap_max);
  // N - 8 <= s < N: all ones above bit 3 and bit 3 set
  assign cls_late = n_valid_r && diff_high_ones && diff_r[GAP_W-1];
  assign cls_other = n_valid_r && !cls_next && !cls_gap && !cls_late;

  assign run_extend = cls_other && run_hit_r;
  assign run_len_ext = run_len_r + 1'b1;
  assign cls_resync = run_extend && (run_len_ext >= run_needed);
  assign accept = complete && (cls_first || cls_next || cls_gap || cls_resync);

  // ==========================================================================
  // WATCHDOG
  // ==========================================================================
  logic wd_enabled;
  logic wd_on;
  logic wd_may_fill;
  logic wd_fire;
  logic owed_claim;

  assign wd_enabled = wd_enabled_cfg_r;
  assign wd_on = wd_enabled && wd_enabled_r && n_valid_r;
  // The watchdog rests while the input is stalled by the search, so a
  // backpressure stall never turns waiting spectra into fills.
  assign wd_fire = wd_on && tready && (timer_r == '0) && wd_may_fill &&
      !owed_r[OWED_W-1] && !accept;

  igz_fill_limit u_fill_limit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_plan        (i_plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending[0]),
      .i_gap_max     (gap_max),
      .i_clear       (accept),
      .i_fill        (wd_fire),
      .o_may_fill    (wd_may_fill)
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
    if (wd_enabled && !wd_enabled_r) begin
      timer_nxt = reload_accept_r;
    end else if (tready && (timer_r != '0)) begin
      timer_nxt = timer_r - 1'b1;
    end

    if (complete) begin
      if (accept) begin
        n_valid_nxt = 1'b1;
        next_nxt = spec_next_r;
        run_valid_nxt = 1'b0;
        run_len_nxt = '0;
        timer_nxt = reload_accept_r;
      end else if (run_extend) begin
        run_len_nxt  = run_len_ext;
        run_next_nxt = spec_next_r;
      end else if (cls_other) begin
        run_valid_nxt = 1'b1;
        run_len_nxt   = '0;
        run_next_nxt  = spec_next_r;
      end else begin
        run_valid_nxt = 1'b0;
        run_len_nxt   = '0;
      end
    end

    if (wd_fire) begin
      next_nxt  = next_r + 1'b1;
      timer_nxt = reload_fire_r;
    end

    // Any complete spectrum shows the source is alive, so it restarts the
    // interval. Without this, one early arrival leaves every later spectrum
    // behind its deadline and each is replaced by a fill.
    if (complete && !accept) begin
      timer_nxt = reload_accept_r;
    end
  end

  // Counter less N, kept current while the spectrum is received
  always_comb begin
    diff_nxt = diff_r;
    if (diff_load_r) begin
      diff_nxt = spec_count_r + ~next_r + COUNT_W'(!wd_fire);
    end else if (wd_fire) begin
      diff_nxt = diff_r - 1'b1;
    end
  end

  // ==========================================================================
  // OUTPUT SEQUENCER
  // ==========================================================================
  logic out_load;
  logic head_full;
  logic start;
  logic start_owed;
  logic start_gap;
  logic start_slot;
  logic emit;
  logic emit_fill;
  logic emit_resync;
  count_t emit_count;
  logic [CH_W-1:0] emit_ch;
  logic finish;
  beat_t emit_beat;
  power_t emit_power;

  assign out_load = !out_valid_r || i_spec_ready;
  assign head_full = slot_full_r[rd_sel_r];
  assign start = out_load && !busy_r && (head_full || (owed_r != '0));
  assign start_owed = head_full && (slot_owed_r[rd_sel_r] != '0);
  assign start_gap = head_full && !start_owed && (slot_gap_r[rd_sel_r] != '0);
  assign start_slot = head_full && !start_owed && !start_gap;
  assign owed_claim = start && !head_full;

  assign emit = start || (out_load && busy_r);
  assign emit_ch = busy_r ? out_ch_r : '0;
  assign emit_fill = busy_r ? cur_fill_r : !start_slot;
  assign emit_resync = busy_r ? cur_resync_r : (start_slot && slot_resync_r[rd_sel_r]);
  assign emit_count = busy_r ? cur_count_r : (start_slot ? slot_count_r[rd_sel_r] : out_next_r);
  assign finish = out_load && busy_r && (out_ch_r == CH_W'(NCHAN - 1));

  assign emit_beat = slot_data_r[rd_sel_r][emit_ch[CH_W-1:3]];
  assign emit_power = emit_fill ? '0 : emit_beat[8*emit_ch[2:0]+:POWER_W];

  always_comb begin
    busy_nxt = busy_r;
    out_ch_nxt = out_ch_r;
    rd_sel_nxt = rd_sel_r;
    out_next_nxt = out_next_r;
    if (start) begin
      busy_nxt   = 1'b1;
      out_ch_nxt = CH_W'(1);
    end else if (finish) begin
      busy_nxt = 1'b0;
      out_next_nxt = cur_next_r;
      if (!cur_fill_r) begin
        rd_sel_nxt = !rd_sel_r;
      end
    end else if (out_load && busy_r) begin
      out_ch_nxt = out_ch_r + 1'b1;
    end
  end

  // ==========================================================================
  // SLOT COMMIT AND RELEASE
  // ==========================================================================
  always_comb begin
    slot_full_nxt = slot_full_r;
    wr_sel_nxt = wr_sel_r;
    owed_nxt = owed_r - OWED_W'(owed_claim);
    if (finish && !cur_fill_r) begin
      slot_full_nxt[rd_sel_r] = 1'b0;
    end
    if (accept) begin
      slot_full_nxt[wr_sel_r] = 1'b1;
      wr_sel_nxt = !wr_sel_r;
      owed_nxt = '0;
    end else if (wd_fire) begin
      owed_nxt = owed_r - OWED_W'(owed_claim) + 1'b1;
    end
  end

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  always_comb begin
    ev_nxt = '0;
    ev_nxt.spectra = accept;
    ev_nxt.short_spec = short_spec;
    ev_nxt.long_spec = long_spec;
    ev_nxt.late = complete && cls_late;
    ev_nxt.gap_fill = start && start_gap;
    ev_nxt.timeout_fill = wd_fire;
    ev_nxt.resync = complete && cls_resync;
    ev_nxt.stray = complete && cls_other && !cls_resync;
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      discard_r <= 1'b0;
      diff_load_r <= 1'b0;
      wr_sel_r <= 1'b0;
      n_valid_r <= 1'b0;
      run_valid_r <= 1'b0;
      run_len_r <= '0;
      timer_r <= '0;
      owed_r <= '0;
      wd_enabled_r <= 1'b0;
      wd_enabled_cfg_r <= 1'b0;
      slot_full_r <= '0;
      rd_sel_r <= 1'b0;
      busy_r <= 1'b0;
      out_ch_r <= '0;
      out_valid_r <= 1'b0;
      ev_r <= '0;
    end else begin
      beat_r <= beat_nxt;
      discard_r <= discard_nxt;
      diff_load_r <= first_beat;
      wr_sel_r <= wr_sel_nxt;
      n_valid_r <= n_valid_nxt;
      run_valid_r <= run_valid_nxt;
      run_len_r <= run_len_nxt;
      timer_r <= timer_nxt;
      owed_r <= owed_nxt;
      wd_enabled_r <= wd_enabled;
      wd_enabled_cfg_r <= (i_fe_cfg.period != '0);
      slot_full_r <= slot_full_nxt;
      rd_sel_r <= rd_sel_nxt;
      busy_r <= busy_nxt;
      out_ch_r <= out_ch_nxt;
      if (out_load) begin
        out_valid_r <= emit;
      end
      ev_r <= ev_nxt;
    end
  end

  // Counters and payload, qualified by the control state above
  always_ff @(posedge i_clk) begin
    gap_max_r <= (i_fe_cfg.gap_fill_max > GAP_W'(GAP_FILL_LIMIT)) ? GAP_W'(GAP_FILL_LIMIT) :
        i_fe_cfg.gap_fill_max;
    run_needed_r <= (i_fe_cfg.resync_run == '0) ? RUN_LEN_W'(1) : RUN_LEN_W'(i_fe_cfg.resync_run);
    reload_accept_r <= TIMER_W'(i_fe_cfg.period) + TIMER_W'(i_fe_cfg.timeout);
    reload_fire_r <= TIMER_W'(i_fe_cfg.period) - 1'b1;
    next_r <= next_nxt;
    run_next_r <= run_next_nxt;
    diff_r <= diff_nxt;
    out_next_r <= out_next_nxt;
    if (diff_load_r) begin
      spec_next_r <= spec_count_r + 1'b1;
    end
    cur_next_r <= cur_count_r + 1'b1;
    if (first_beat) begin
      spec_count_r <= i_spec_tuser[COUNT_W-1:0];
      run_hit_r <= run_valid_r && (i_spec_tuser[COUNT_W-1:0] == run_next_r);
    end
    if (beat_keep) begin
      slot_data_r[wr_sel_r][beat_r] <= i_spec_tdata;
    end
    if (accept) begin
      slot_count_r[wr_sel_r] <= spec_count_r;
      slot_gap_r[wr_sel_r] <= cls_gap ? diff_r[GAP_W-1:0] : '0;
      slot_owed_r[wr_sel_r] <= owed_r - OWED_W'(owed_claim);
      slot_resync_r[wr_sel_r] <= cls_resync;
    end
    if (start && start_owed) begin
      slot_owed_r[rd_sel_r] <= slot_owed_r[rd_sel_r] - 1'b1;
    end
    if (start && start_gap) begin
      slot_gap_r[rd_sel_r] <= slot_gap_r[rd_sel_r] - 1'b1;
    end
    if (start) begin
      cur_fill_r   <= !start_slot;
      cur_resync_r <= emit_resync;
      cur_count_r  <= emit_count;
    end
    if (out_load && emit) begin
      out_spec_r.power  <= emit_power;
      out_spec_r.first  <= (emit_ch == '0);
      out_spec_r.last   <= (emit_ch == CH_W'(NCHAN - 1));
      out_spec_r.fill   <= emit_fill;
      out_spec_r.resync <= emit_resync;
      out_spec_r.count  <= emit_count;
      out_spec_r.beam   <= '0;
      out_spec_r.power_hi <= '0;
    end
  end

  assign o_spec_valid = out_valid_r;
  assign o_spec = out_spec_r;
  assign o_ev[0] = ev_r;
  for (genvar b = 1; b < BEAMS; b++) begin : g_beam_ev
    assign o_ev[b] = '0;
  end


  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_spec_tready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !beat_fire);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid && !i_spec_ready |=> o_spec_valid && $stable(
      o_spec
  ));
  a_commit_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !slot_full_r[wr_sel_r]);
  a_fire_not_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wd_fire && accept));
  a_diff_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> !diff_load_r);
  a_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> $onehot(
      {cls_first, cls_next, cls_gap, cls_late, cls_other}
  ));
  a_owed_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= OWED_W'(2 ** (OWED_W - 1)));
  a_owed_claim_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_claim |-> (owed_r != '0));
  a_read_slot_is_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !cur_fill_r |-> slot_full_r[rd_sel_r]);
  a_spectrum_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid && i_spec_ready && o_spec.last |=> !o_spec_valid || o_spec.first);
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_spec_valid, o_spec_tready, o_ev}
  ));
  if (NCHAN % BYTES_PER_BEAT != 0 || NCHAN < 32) begin : g_bad_nchan
    $error("igz_srx: NCHAN must be a multiple of 8 and at least 32");
  end
`endif

endmodule
