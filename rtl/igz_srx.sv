// Stream front end: stores whole spectra, applies the sequence rules of each beam and fills gaps.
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
    input  logic    [TUSER_W-1:0] i_spec_tuser,
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared structs, this unit reads a few fields
    input  fe_cfg_t        i_fe_cfg,
    input  plan_t          i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           i_plan_active,
    input  logic    [BEAMS-1:0] i_trig_pending,
    /* verilator lint_off UNUSEDSIGNAL */  // credits exist only with several beams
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
  localparam int unsigned SLOT_W = $clog2(INPUT_SLOTS);
  localparam int unsigned GAP_W = 4;
  localparam int unsigned RUN_LEN_W = 5;
  localparam int unsigned TIMER_W = 25;
  localparam int unsigned OWED_W = 16;  // watchdog fills queued, kept below 2^15

  typedef logic [63:0] beat_t;

  // ==========================================================================
  // INPUT BEATS
  // ==========================================================================
  logic live_r;
  logic tready;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic discard_r;
  logic discard_nxt;
  beam_t rx_beam_r;  // beam of the spectrum being received
  beam_t tuser_beam;
  beam_t in_beam;  // beam of the beat on the input
  logic [BEAMS-1:0] slot_free;
  logic in_slot_free;
  logic beat_fire;
  logic slot_drop;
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

  if (BEAMS > 1) begin : g_tuser_beam
    assign tuser_beam = i_spec_tuser[COUNT_W+:BEAM_W];
  end else begin : g_tuser_zero
    assign tuser_beam = '0;
  end

  assign in_beam = (beat_r == '0) ? tuser_beam : rx_beam_r;

  always_comb begin
    in_slot_free = 1'b0;
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (in_beam == beam_t'(b)) begin
        in_slot_free = slot_free[b];
      end
    end
  end

  // A single beam holds the input while both its slots are full. With several
  // beams a spectrum whose beam has no free slot is dropped instead, so one
  // beam never stalls another.
  assign tready = (BEAMS > 1) ? live_r : (live_r && slot_free[0]);
  assign o_spec_tready = tready;

  assign beat_fire = i_spec_tvalid && tready;
  assign slot_drop = (BEAMS > 1) && beat_fire && !discard_r && (beat_r == '0) && !in_slot_free;
  assign beat_keep = beat_fire && !discard_r && !slot_drop;
  assign first_beat = beat_keep && (beat_r == '0);
  assign at_end = (beat_r == BEAT_W'(BEATS - 1));
  assign complete = beat_keep && i_spec_tlast && at_end;
  assign short_spec = beat_keep && i_spec_tlast && !at_end;
  assign long_spec = beat_keep && !i_spec_tlast && at_end;

  always_comb begin
    beat_nxt = beat_r;
    discard_nxt = discard_r;
    if (beat_fire) begin
      if (discard_r || slot_drop) begin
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
  // SETTINGS
  // ==========================================================================
  // Registered so that they stay off the decision paths
  logic [GAP_W-1:0] gap_max_r;
  logic [RUN_LEN_W-1:0] run_needed_r;
  logic wd_enabled_cfg_r;
  logic wd_enabled_r;
  logic [TIMER_W-1:0] reload_accept_r;
  logic [TIMER_W-1:0] reload_fire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_enabled_r <= 1'b0;
      wd_enabled_cfg_r <= 1'b0;
    end else begin
      wd_enabled_r <= wd_enabled_cfg_r;
      wd_enabled_cfg_r <= (i_fe_cfg.period != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    gap_max_r <= (i_fe_cfg.gap_fill_max > GAP_W'(GAP_FILL_LIMIT)) ? GAP_W'(GAP_FILL_LIMIT) :
        i_fe_cfg.gap_fill_max;
    run_needed_r <= (i_fe_cfg.resync_run == '0) ? RUN_LEN_W'(1) : RUN_LEN_W'(i_fe_cfg.resync_run);
    reload_accept_r <= TIMER_W'(i_fe_cfg.period) + TIMER_W'(i_fe_cfg.timeout);
    reload_fire_r <= TIMER_W'(i_fe_cfg.period) - 1'b1;
  end

  // ==========================================================================
  // BEAMS
  // ==========================================================================
  logic diff_load_r;  // the counter less N is formed in the cycle after the first beat
  count_t spec_count_r;  // counter of the spectrum being received
  count_t spec_next_r;  // that counter + 1
  logic [BEAMS-1:0] pending;
  logic [BEAMS-1:0] start;
  logic [BEAMS-1:0] release_slot;
  logic [BEAMS-1:0] start_fill;
  logic [BEAMS-1:0] start_resync;
  count_t [BEAMS-1:0] start_count;
  logic [BEAMS-1:0][SLOT_W-1:0] wr_slot;
  logic [BEAMS-1:0][SLOT_W-1:0] rd_slot;
  fe_ev_t [BEAMS-1:0] beam_ev;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      discard_r <= 1'b0;
      diff_load_r <= 1'b0;
    end else begin
      beat_r <= beat_nxt;
      discard_r <= discard_nxt;
      diff_load_r <= first_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) begin
      spec_count_r <= i_spec_tuser[COUNT_W-1:0];
      rx_beam_r <= tuser_beam;
    end
    if (diff_load_r) begin
      spec_next_r <= spec_count_r + 1'b1;
    end
  end

  for (genvar b = 0; b < BEAMS; b++) begin : g_beam
    igz_srx_beam #(
        .GAP_W    (GAP_W),
        .RUN_LEN_W(RUN_LEN_W),
        .TIMER_W  (TIMER_W),
        .OWED_W   (OWED_W)
    ) u_beam (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_plan         (i_plan),
        .i_plan_active  (i_plan_active),
        .i_trig_pending (i_trig_pending[b]),
        .i_gap_max      (gap_max_r),
        .i_run_needed   (run_needed_r),
        .i_wd_on        (wd_enabled_cfg_r && wd_enabled_r),
        .i_wd_switch_on (wd_enabled_cfg_r && !wd_enabled_r),
        .i_reload_accept(reload_accept_r),
        .i_reload_fire  (reload_fire_r),
        .i_live         (live_r),
        .i_first        (first_beat && (tuser_beam == beam_t'(b))),
        .i_first_count  (i_spec_tuser[COUNT_W-1:0]),
        .i_diff_load    (diff_load_r && (rx_beam_r == beam_t'(b))),
        .i_count        (spec_count_r),
        .i_count_next   (spec_next_r),
        .i_complete     (complete && (rx_beam_r == beam_t'(b))),
        .o_slot_free    (slot_free[b]),
        .o_wr_slot      (wr_slot[b]),
        .o_pending      (pending[b]),
        .i_start        (start[b]),
        .o_start_fill   (start_fill[b]),
        .o_start_resync (start_resync[b]),
        .o_start_count  (start_count[b]),
        .o_rd_slot      (rd_slot[b]),
        .i_release      (release_slot[b]),
        .o_ev           (beam_ev[b])
    );
  end

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  fe_ev_t [BEAMS-1:0] ev_nxt;
  fe_ev_t [BEAMS-1:0] ev_r;

  always_comb begin
    for (int unsigned b = 0; b < BEAMS; b++) begin
      ev_nxt[b] = beam_ev[b];
      ev_nxt[b].short_spec = short_spec && (in_beam == beam_t'(b));
      ev_nxt[b].long_spec = long_spec && (in_beam == beam_t'(b));
      ev_nxt[b].slot_drop = slot_drop && (in_beam == beam_t'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
    end else begin
      ev_r <= ev_nxt;
    end
  end

  assign o_ev = ev_r;

  // ==========================================================================
  // STORE AND SEND
  // ==========================================================================
  if (BEAMS == 1) begin : g_single
    // Slots in flops, one channel per transfer
    logic out_valid_r;
    spec_t out_spec_r;
    logic out_load;
    beat_t slot_data_r[INPUT_SLOTS][BEATS];
    logic busy_r;
    logic busy_nxt;
    logic [CH_W-1:0] out_ch_r;
    logic [CH_W-1:0] out_ch_nxt;
    logic cur_fill_r;
    logic cur_resync_r;
    count_t cur_count_r;
    logic [SLOT_W-1:0] cur_slot_r;
    logic emit;
    logic finish;
    logic emit_fill;
    logic emit_resync;
    count_t emit_count;
    logic [SLOT_W-1:0] emit_slot;
    logic [CH_W-1:0] emit_ch;
    beat_t emit_beat;
    power_t emit_power;

    assign out_load = !out_valid_r || i_spec_ready;
    assign o_spec_valid = out_valid_r;
    assign o_spec = out_spec_r;

    assign start[0] = out_load && !busy_r && pending[0];
    assign emit = start[0] || (out_load && busy_r);
    assign emit_ch = busy_r ? out_ch_r : '0;
    assign emit_fill = busy_r ? cur_fill_r : start_fill[0];
    assign emit_resync = busy_r ? cur_resync_r : start_resync[0];
    assign emit_count = busy_r ? cur_count_r : start_count[0];
    assign emit_slot = busy_r ? cur_slot_r : rd_slot[0];
    assign finish = out_load && busy_r && (out_ch_r == CH_W'(NCHAN - 1));
    assign release_slot[0] = finish && !cur_fill_r;

    assign emit_beat = slot_data_r[emit_slot][emit_ch[CH_W-1:3]];
    assign emit_power = emit_fill ? '0 : emit_beat[8*emit_ch[2:0]+:POWER_W];

    always_comb begin
      busy_nxt   = busy_r;
      out_ch_nxt = out_ch_r;
      if (start[0]) begin
        busy_nxt   = 1'b1;
        out_ch_nxt = CH_W'(1);
      end else if (finish) begin
        busy_nxt = 1'b0;
      end else if (out_load && busy_r) begin
        out_ch_nxt = out_ch_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r <= 1'b0;
        out_ch_r <= '0;
        out_valid_r <= 1'b0;
      end else begin
        busy_r   <= busy_nxt;
        out_ch_r <= out_ch_nxt;
        if (out_load) begin
          out_valid_r <= emit;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (beat_keep) begin
        slot_data_r[wr_slot[0]][beat_r] <= i_spec_tdata;
      end
      if (start[0]) begin
        cur_fill_r   <= start_fill[0];
        cur_resync_r <= start_resync[0];
        cur_count_r  <= start_count[0];
        cur_slot_r   <= rd_slot[0];
      end
      if (out_load && emit) begin
        out_spec_r.power    <= emit_power;
        out_spec_r.power_hi <= '0;
        out_spec_r.first    <= (emit_ch == '0);
        out_spec_r.last     <= (emit_ch == CH_W'(NCHAN - 1));
        out_spec_r.fill     <= emit_fill;
        out_spec_r.resync   <= emit_resync;
        out_spec_r.beam     <= '0;
        out_spec_r.count    <= emit_count;
      end
    end

`ifndef SYNTHESIS
    a_read_slot_is_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        busy_r && !cur_fill_r |-> g_beam[0].u_beam.slot_full_r[cur_slot_r]);
`endif

  end else begin : g_multi
    igz_srx_send #(
        .NCHAN(NCHAN),
        .BEAMS(BEAMS)
    ) u_send (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_wr_en       (beat_keep),
        .i_wr_beam     (in_beam),
        .i_wr_slot     (wr_slot),
        .i_wr_beat     (beat_r),
        .i_wr_data     (i_spec_tdata),
        .i_beam_ready  (i_beam_ready),
        .i_pending     (pending),
        .o_start       (start),
        .i_start_fill  (start_fill),
        .i_start_resync(start_resync),
        .i_start_count (start_count),
        .i_rd_slot     (rd_slot),
        .o_release     (release_slot),
        .o_spec_valid  (o_spec_valid),
        .i_spec_ready  (i_spec_ready),
        .o_spec        (o_spec)
    );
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
  a_keep_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_keep |-> in_slot_free);
  a_spectrum_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid && i_spec_ready && o_spec.last |=> !o_spec_valid || o_spec.first);
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_spec_valid, o_spec_tready, o_ev}
  ));
  if (BEAMS > 1) begin : g_multi_checks
    a_tready_high_after_reset :
    assert property (@(posedge i_clk) i_rst_n |=> o_spec_tready);
    a_drop_counted_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_drop |-> !beat_keep);
  end
  if (NCHAN % BYTES_PER_BEAT != 0 || NCHAN < 32) begin : g_bad_nchan
    $error("igz_srx: NCHAN must be a multiple of 8 and at least 32");
  end
  if (BEAMS != 1 && BEAMS != BEAMS_LIMIT) begin : g_bad_beams
    $error("igz_srx: BEAMS must be 1 or 4");
  end
`endif

endmodule
