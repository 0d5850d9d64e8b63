// Clusterer: storm detector, cluster table, trigger, ordered release and candidate stream.
module igz_clus
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // FROM S/N
    input  logic                  i_hit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hit_t                  i_hit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_batch_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // shared structs, a few fields are used
    input  batch_ev_t             i_batch,
    input  plan_t                 i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    // CANDIDATE STREAM
    output logic                  o_cand_tvalid,
    input  logic                  i_cand_tready,
    output logic      [     63:0] o_cand_tdata,
    output logic                  o_cand_tlast,
    // TRIGGER AND STATUS
    output logic      [BEAMS-1:0] o_trig,
    output logic      [BEAMS-1:0] o_trig_pending,
    output logic                  o_plan_done,
    output logic      [BEAMS-1:0] o_storm,
    output clus_ev_t  [BEAMS-1:0] o_ev
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  localparam int unsigned EVENT_DEPTH = 16;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned TRIG_W = 8;
  localparam int unsigned CONTEXTS = BEAMS * TIERS;
  localparam int unsigned POS_W = (TIERS > 1) ? TRIAL_POS_W : DM_W;
  localparam logic [POS_W-1:0] STORM_POS = (TIERS > 1) ? POS_W'(POS_ZERO) : '0;

  typedef logic [POS_W-1:0] pos_t;  // DM, or one-tier position offset by 2^20

  typedef enum logic [1:0] {
    EV_HIT,
    EV_START,
    EV_END
  } ev_kind_e;

  // Hits and the batch fields the unit uses share one buffer entry. The
  // context (beam or tier) is the top field, so the one-context buffer leaves
  // it out.
  typedef struct packed {
    beam_t    ctx;
    ev_kind_e kind;
    time_t    t;
    count_t   count;
    dm_t      dm;
    width_t   width;
    snr_t     snr;
    logic     fill;
    logic     epoch;
  } event_t;

  localparam int unsigned EVENT_W = $bits(event_t) - ((CONTEXTS > 1) ? 0 : BEAM_W);

  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_END_TABLE,
    SQ_END_STORM,
    SQ_HORIZON,
    SQ_RELEASE
  } seq_e;

  // ==========================================================================
  // EVENT BUFFER
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // one context: the context field is not buffered
  event_t in_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_valid;
  logic in_ready;
  event_t event_head;
  logic event_valid;
  logic event_pop;
  logic [EVENT_W-1:0] event_data;

  always_comb begin
    in_event = '0;
    if (i_batch_valid) begin
      in_event.ctx = (BEAMS > 1) ? i_batch.tags.beam : (TIERS > 1) ? i_batch.tags.tier : '0;
      in_event.kind = i_batch.last ? EV_END : EV_START;
      in_event.t = i_batch.tags.t;
      in_event.count = i_batch.tags.count[0];
      in_event.epoch = i_batch.tags.epoch;
    end else begin
      in_event.ctx = (BEAMS > 1) ? i_hit.beam : (TIERS > 1) ? i_hit.tier : '0;
      in_event.kind = EV_HIT;
      in_event.t = i_hit.t;
      in_event.count = i_hit.count;
      in_event.dm = i_hit.dm;
      in_event.width = i_hit.width;
      in_event.snr = i_hit.snr;
      in_event.fill = i_hit.fill;
      in_event.epoch = i_hit.epoch;
    end
  end

  assign in_valid   = i_hit_valid || i_batch_valid;
  assign event_head = event_t'($bits(event_t)'(event_data));

  igz_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_event[EVENT_W-1:0]),
      .o_valid(event_valid),
      .i_ready(event_pop),
      .o_data (event_data),
      /* verilator lint_off PINCONNECTEMPTY */  // level not needed
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // PLAN
  // ==========================================================================
  logic               plan_loaded_r;
  logic               epoch_r;
  logic   [      7:0] w_r;
  dm_t                dmwin_r;
  logic   [     15:0] span_max_r;
  logic   [     15:0] storm_hits_r;
  logic   [RUN_W-1:0] storm_batches_r;
  logic               plan_done_r;

  // ==========================================================================
  // SEQUENCER
  // ==========================================================================
  seq_e               seq_r;
  logic               table_ready;
  logic               table_settled;
  logic               table_idle;
  logic               table_hit;
  logic               table_end;
  logic               is_batch;
  logic               switch_plan;
  logic               release_en;
  logic               release_due;
  time_t              horizon_r;
  time_t              batch_t_r;
  count_t             batch_count_r;
  logic               batch_epoch_r;

  // Beam being swept
  beam_t              beam_now;
  beam_t              swap_bank;
  logic               beam_change;
  logic               swap;

  // Storm state of the beam being swept
  logic               storm_now;
  time_t              storm_t_now;
  logic               hit_dropped;
  logic               storm_begins;

  assign is_batch = (event_head.kind != EV_HIT);
  assign switch_plan = is_batch && (!plan_loaded_r || (event_head.epoch != epoch_r));

  // A batch start of another beam waits until the table has settled, so every
  // result of the last beam has left the table before the contexts swap.
  assign beam_change = (BEAMS > 1) && (event_head.kind == EV_START) && (event_head.ctx != beam_now);

  // A hit is only popped when the table can take it, so storm drops wait too
  assign event_pop = (seq_r == SQ_IDLE) && event_valid &&
      (((event_head.kind == EV_START) && (!beam_change || (table_idle && table_settled))) ||
       ((event_head.kind != EV_START) && table_ready));
  assign swap = event_pop && beam_change;

  assign table_hit = event_pop && (event_head.kind == EV_HIT) && !hit_dropped;
  assign table_end = event_pop && (event_head.kind == EV_END);

  // The table and the release queue park every beam but the swept one in
  // BEAMS - 1 banks. The incoming beam frees its bank, which takes the
  // outgoing beam, so the map changes at every swap.
  if (BEAMS > 1) begin : g_beam
    beam_t beam_r;
    beam_t bank_of_r[BEAMS];  // bank of each parked beam

    always_comb begin
      swap_bank = bank_of_r[0];
      for (int b = 1; b < BEAMS; b++) begin
        if (event_head.ctx == beam_t'(b)) begin
          swap_bank = bank_of_r[b];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beam_r <= '0;
        bank_of_r[0] <= '0;
        for (int b = 1; b < BEAMS; b++) begin
          bank_of_r[b] <= beam_t'(b - 1);
        end
      end else if (swap) begin
        beam_r <= event_head.ctx;
        for (int b = 0; b < BEAMS; b++) begin
          if (beam_r == beam_t'(b)) begin
            bank_of_r[b] <= swap_bank;
          end
        end
      end
    end

    assign beam_now = beam_r;
  end else begin : g_single
    assign beam_now  = '0;
    assign swap_bank = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= SQ_IDLE;
    end else begin
      case (seq_r)
        SQ_IDLE: begin
          if (table_end) begin
            seq_r <= SQ_END_TABLE;
          end
        end
        SQ_END_TABLE: begin
          if (table_idle) begin
            seq_r <= SQ_END_STORM;
          end
        end
        SQ_END_STORM: seq_r <= SQ_HORIZON;
        SQ_HORIZON: begin
          if (table_settled) begin
            seq_r <= SQ_RELEASE;
          end
        end
        SQ_RELEASE: begin
          if (!release_due) begin
            seq_r <= SQ_IDLE;
          end
        end
        default: seq_r <= SQ_IDLE;
      endcase
    end
  end

  // PLAN SWITCH
  // One plan serves every beam. All old-epoch sweeps come before the first
  // new-epoch sweep, so the switch happens once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_loaded_r <= 1'b0;
      epoch_r <= 1'b0;
      w_r <= '0;
      dmwin_r <= '0;
      span_max_r <= '0;
      storm_hits_r <= '0;
      storm_batches_r <= '0;
      plan_done_r <= 1'b0;
    end else begin
      plan_done_r <= event_pop && switch_plan;
      if (event_pop && switch_plan) begin
        plan_loaded_r <= 1'b1;
        epoch_r <= event_head.epoch;
        w_r <= i_plan.clus_w;
        dmwin_r <= i_plan.clus_dmwin;
        span_max_r <= i_plan.span_max;
        storm_hits_r <= i_plan.storm_hits;
        storm_batches_r <= i_plan.storm_batches;
      end
    end
  end

  // BATCH
  always_ff @(posedge i_clk) begin
    if (event_pop && (event_head.kind == EV_START)) begin
      batch_count_r <= event_head.count;
      batch_epoch_r <= event_head.epoch;
    end
    if (event_pop && is_batch) begin
      batch_t_r <= event_head.t;
    end
  end

  // ==========================================================================
  // TIERS
  // ==========================================================================
  tier_t                        ev_tier;
  tier_t                        batch_tier_r;
  time_t                        hit_time;  // decimated time of the hit at the head
  pos_t                         hit_pos;
  time_t [TIERS-1:0]            end_time;  // searched time of each tier, this event included
  logic  [TIERS-1:0]            bounded;
  logic  [TIERS-1:0][POS_W+1:0] reach;
  time_t                        tier_horizon;  // earliest searched time + 1 of the planned tiers
  time_t                        batch_time;

  assign ev_tier = (TIERS > 1) ? tier_t'(event_head.ctx) : '0;

  always_ff @(posedge i_clk) begin
    if (event_pop && (event_head.kind == EV_START)) begin
      batch_tier_r <= ev_tier;
    end
  end

  if (TIERS > 1) begin : g_tiers
    igz_clus_horizon #(
        .TIERS(TIERS)
    ) u_horizon (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_switch    (event_pop && switch_plan),
        .i_plan      (i_plan),
        .i_end       (table_end),
        .i_tier      (ev_tier),
        .i_t         (event_head.t),
        .i_dm        (event_head.dm),
        .i_batch_t   (batch_t_r),
        .i_batch_tier(batch_tier_r),
        .o_batch_time(batch_time),
        .o_hit_time  (hit_time),
        .o_hit_pos   (hit_pos),
        .o_end_time  (end_time),
        .o_bounded   (bounded),
        .o_reach     (reach),
        .o_horizon   (tier_horizon)
    );
  end else begin : g_one_tier
    assign hit_time = event_head.t;
    assign hit_pos = event_head.dm;
    assign end_time[0] = event_head.t + time_t'(LANES - 1);
    assign bounded = 1'b1;
    assign reach = '0;
    assign tier_horizon = batch_t_r + time_t'(LANES);
    assign batch_time = batch_t_r;
  end

  if ((TIERS != 1) && ((TIERS != TIERS_LIMIT) || (BEAMS != 1))) begin : g_bad_tiers
    $error("igz_clus: TIERS must be 1, or 4 with one beam");
  end

  // ==========================================================================
  // STORM DETECTOR
  // ==========================================================================
  logic [BEAMS-1:0] storm_r;
  logic             storm_end_now;
  logic             storm_push;
  rec_t             storm_rec;

  igz_clus_storm #(
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_storm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_storm_hits   (storm_hits_r),
      .i_storm_batches(storm_batches_r),
      .i_beam         (beam_now),
      .i_start        (event_pop && (event_head.kind == EV_START)),
      .i_hit          (event_pop && (event_head.kind == EV_HIT)),
      .i_step         (seq_r == SQ_END_STORM),
      .i_batch_time   (batch_time),
      .i_batch_count  (batch_count_r),
      .i_batch_epoch  (batch_epoch_r),
      .i_batch_tier   (batch_tier_r),
      .o_storm        (storm_now),
      .o_storm_t      (storm_t_now),
      .o_begins       (storm_begins),
      .o_dropped      (hit_dropped),
      .o_end          (storm_end_now),
      .o_rec          (storm_rec),
      .o_storm_beams  (storm_r)
  );

  assign storm_push = storm_end_now;

  // ==========================================================================
  // CLUSTER TABLE
  // ==========================================================================
  hit_t              table_hit_data;
  logic              close_valid;
  rec_t              close_rec;
  time_t             close_time;
  pos_t              close_pos;
  logic              cluster_open;
  logic  [      4:0] fire_num;
  logic  [BEAMS-1:0] table_unfired;
  logic              min_valid;
  time_t             min_first;

  always_comb begin
    table_hit_data = '{
        t: hit_time,
        count: event_head.count,
        dm: event_head.dm,
        width: event_head.width,
        snr: event_head.snr,
        fill: event_head.fill,
        epoch: event_head.epoch,
        beam: '0,
        tier: ev_tier
    };
  end

  igz_clus_table #(
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_w          (w_r),
      .i_dmwin      (dmwin_r),
      .i_span_max   (span_max_r),
      .i_bounded    (bounded),
      .i_reach      (reach),
      .o_ready      (table_ready),
      .i_hit_valid  (table_hit),
      .i_hit        (table_hit_data),
      .i_hit_pos    (hit_pos),
      .i_end_valid  (table_end),
      .i_end_time   (end_time),
      .o_idle       (table_idle),
      .i_swap_valid (swap),
      .i_swap_beam  (event_head.ctx),
      .i_swap_bank  (swap_bank),
      .o_close_valid(close_valid),
      .o_close_rec  (close_rec),
      .o_close_time (close_time),
      .o_close_pos  (close_pos),
      .o_open       (cluster_open),
      .o_fire_num   (fire_num),
      .o_unfired    (table_unfired),
      .o_min_valid  (min_valid),
      .o_min_first  (min_first),
      .o_settled    (table_settled)
  );

  // ==========================================================================
  // RELEASE QUEUE
  // ==========================================================================
  logic  push_valid;
  rec_t  push_rec;
  time_t push_time;
  pos_t  push_pos;
  logic  queue_drop;
  logic  pop_valid;
  rec_t  pop_rec;

  assign push_valid = close_valid || storm_push;
  assign push_rec   = storm_push ? storm_rec : close_rec;
  assign push_time  = storm_push ? storm_t_now : close_time;
  assign push_pos   = storm_push ? STORM_POS : close_pos;

  // The horizon starts at the next batch start at one tier, or at the earliest
  // searched time plus one over the planned tiers, and is then capped by the
  // earliest open cluster and a running storm.
  always_ff @(posedge i_clk) begin
    time_t horizon;
    if (seq_r == SQ_HORIZON) begin
      horizon = tier_horizon;
      if (min_valid && time_before(min_first, horizon)) begin
        horizon = min_first;
      end
      if (storm_now && time_before(storm_t_now, horizon)) begin
        horizon = storm_t_now;
      end
      horizon_r <= horizon;
    end
  end

  assign release_en = (seq_r == SQ_RELEASE);

  igz_clus_release #(
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .i_push_rec  (push_rec),
      .i_push_time (push_time),
      .i_push_pos  (push_pos),
      .o_drop      (queue_drop),
      .i_release_en(release_en),
      .i_horizon   (horizon_r),
      .o_pop_valid (pop_valid),
      .o_pop_rec   (pop_rec),
      .o_due       (release_due),
      .i_swap_valid(swap),
      .i_swap_beam (event_head.ctx),
      .i_swap_bank (swap_bank)
  );

  // ==========================================================================
  // CANDIDATE FIFO
  // ==========================================================================
  logic [BEAMS-1:0] overflow_r;
  logic             overflow_now;
  logic             fifo_ready;
  logic             fifo_push;
  logic             fifo_drop;
  rec_t             fifo_in;

  assign fifo_push = pop_valid && fifo_ready;
  assign fifo_drop = pop_valid && !fifo_ready;

  always_comb begin
    overflow_now = overflow_r[0];
    for (int b = 1; b < BEAMS; b++) begin
      if (beam_now == beam_t'(b)) begin
        overflow_now = overflow_r[b];
      end
    end
    fifo_in = pop_rec;
    fifo_in.beam = (BEAMS > 1) ? beam_now : (TIERS > 1) ? pop_rec.beam : '0;
    fifo_in.flags.overflow = overflow_now;
  end

  // One flag per beam covers both drops, and the beam's next record that
  // enters carries it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= '0;
    end else begin
      for (int b = 0; b < BEAMS; b++) begin
        if (beam_now == beam_t'(b)) begin
          if (queue_drop || fifo_drop) begin
            overflow_r[b] <= 1'b1;
          end else if (fifo_push) begin
            overflow_r[b] <= 1'b0;
          end
        end
      end
    end
  end

  igz_clus_cand #(
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_cand (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (fifo_push),
      .i_push_beam  (beam_now),
      .i_push_rec   (fifo_in),
      .o_push_ready (fifo_ready),
      .o_cand_tvalid(o_cand_tvalid),
      .i_cand_tready(i_cand_tready),
      .o_cand_tdata (o_cand_tdata),
      .o_cand_tlast (o_cand_tlast)
  );

  // ==========================================================================
  // TRIGGER
  // ==========================================================================
  logic [BEAMS-1:0][TRIG_W-1:0] trig_count_r;
  logic [BEAMS-1:0]             trig_r;
  logic [BEAMS-1:0]             trig_nxt;
  logic [BEAMS-1:0]             trig_pending_r;

  always_comb begin
    for (int b = 0; b < BEAMS; b++) begin
      trig_nxt[b] = !trig_r[b] && (trig_count_r[b] != '0);
    end
  end

  // Firings come from the swept beam, pulses drain in every beam
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_count_r <= '0;
      trig_r <= '0;
      trig_pending_r <= '0;
    end else begin
      for (int b = 0; b < BEAMS; b++) begin
        trig_count_r[b] <= trig_count_r[b] +
            ((beam_now == beam_t'(b)) ? TRIG_W'(fire_num) : '0) - TRIG_W'(trig_nxt[b]);
      end
      trig_r <= trig_nxt;
      trig_pending_r <= table_unfired;
    end
  end

  assign o_trig = trig_r;
  assign o_trig_pending = trig_pending_r;
  assign o_plan_done = plan_done_r;
  assign o_storm = storm_r;

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  clus_ev_t [BEAMS-1:0] ev_nxt;
  clus_ev_t [BEAMS-1:0] ev_r;

  always_comb begin
    for (int b = 0; b < BEAMS; b++) begin
      ev_nxt[b] = '0;
      ev_nxt[b].trigger = trig_nxt[b];
      if (beam_now == beam_t'(b)) begin
        ev_nxt[b].cluster = cluster_open;
        ev_nxt[b].record = fifo_push;
        ev_nxt[b].truncated = close_valid && close_rec.flags.truncated;
        ev_nxt[b].queue_drop = queue_drop;
        ev_nxt[b].fifo_drop = fifo_drop;
        ev_nxt[b].storm = storm_begins;
        ev_nxt[b].storm_hit = hit_dropped;
        ev_nxt[b].storm_start = storm_begins;
        ev_nxt[b].storm_end = storm_end_now;
        ev_nxt[b].cand_avail = fifo_push;
      end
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
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Input-side tracking of the batch, for the hit contract
  time_t                in_batch_t_r;
  /* verilator lint_off UNUSEDSIGNAL */  // checked at BEAMS > 1
  beam_t                in_batch_beam_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 in_batch_seen_r;
  logic                 in_batch_open_r;
  time_t                in_start_t_r    [CONTEXTS];
  logic  [CONTEXTS-1:0] in_start_seen_r;
  beam_t                in_batch_ctx;
  time_t                in_start_t;
  logic                 in_start_seen;
  logic                 out_beat_r;
  logic  [  TRIG_W-1:0] trig_count_now;

  always_comb begin
    trig_count_now = trig_count_r[0];
    for (int b = 1; b < BEAMS; b++) begin
      if (beam_now == beam_t'(b)) begin
        trig_count_now = trig_count_r[b];
      end
    end
    in_batch_ctx = (BEAMS > 1) ? i_batch.tags.beam : (TIERS > 1) ? i_batch.tags.tier : '0;
    in_start_t = in_start_t_r[0];
    in_start_seen = in_start_seen_r[0];
    for (int c = 1; c < CONTEXTS; c++) begin
      if (in_batch_ctx == beam_t'(c)) begin
        in_start_t = in_start_t_r[c];
        in_start_seen = in_start_seen_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_batch_seen_r <= 1'b0;
      in_batch_open_r <= 1'b0;
      in_start_seen_r <= '0;
      out_beat_r <= 1'b0;
    end else begin
      if (i_batch_valid) begin
        in_batch_t_r <= i_batch.tags.t;
        in_batch_beam_r <= i_batch.tags.beam;
        in_batch_seen_r <= 1'b1;
        in_batch_open_r <= !i_batch.last;
        for (int c = 0; c < CONTEXTS; c++) begin
          if ((CONTEXTS == 1) || (in_batch_ctx == beam_t'(c))) begin
            in_start_t_r[c] <= i_batch.tags.t;
            in_start_seen_r[c] <= 1'b1;
          end
        end
      end
      if (o_cand_tvalid && i_cand_tready) begin
        out_beat_r <= !out_beat_r;
      end
    end
  end

  a_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_hit_valid && i_batch_valid));
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid |-> in_ready);
  a_hit_in_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hit_valid |-> (in_batch_open_r && !time_before(
      i_hit.t, in_batch_t_r
  ) && !time_before(
      in_batch_t_r + time_t'(LANES - 1), i_hit.t
  )));
  // Batches of one beam or tier never go back in time
  a_batch_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_batch_valid && !i_batch.last && (CONTEXTS > 1 ? in_start_seen : in_batch_seen_r)) |->
      !time_before(
      i_batch.tags.t, (CONTEXTS > 1) ? in_start_t : in_batch_t_r
  ));
  a_trig_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (trig_count_now + TRIG_W'(fire_num)) >= trig_count_now);
  a_push_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_valid && storm_push));
  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cand_tvalid && !i_cand_tready) |=> (o_cand_tvalid && $stable(
      o_cand_tdata
  ) && $stable(
      o_cand_tlast
  )));
  a_cand_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_tvalid |-> (o_cand_tlast == out_beat_r));
  a_storm_no_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) storm_now |-> !table_hit);

  // Sweeps of different beams meet only at batch boundaries
  if (BEAMS > 1) begin : g_beam_check
    // Parked beams hold distinct banks
    for (genvar b = 0; b < BEAMS; b++) begin : g_map_check
      for (genvar c = b + 1; c < BEAMS; c++) begin : g_pair
        a_banks_apart :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            ((beam_now != beam_t'(b)) && (beam_now != beam_t'(c))) |->
            (g_beam.bank_of_r[b] != g_beam.bank_of_r[c]));
      end
      a_bank_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (beam_now != beam_t'(b)) |-> (32'(g_beam.bank_of_r[b]) < BEAMS - 1));
    end

    a_hit_beam :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hit_valid |-> (i_hit.beam == in_batch_beam_r));
    a_start_between :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_batch_valid && !i_batch.last) |-> !in_batch_open_r);
    a_end_beam :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_batch_valid && i_batch.last && in_batch_open_r) |->
        (i_batch.tags.beam == in_batch_beam_r));
    a_swept_beam :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (event_pop && (event_head.kind != EV_START)) |-> (event_head.ctx == beam_now));
    a_beam_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_hit_valid || i_batch_valid) |->
        (32'(i_hit_valid ? i_hit.beam : i_batch.tags.beam) < BEAMS));
  end

  // Sweeps of different tiers meet only at batch boundaries
  if (TIERS > 1) begin : g_tier_check
    tier_t in_batch_tier_r;

    always_ff @(posedge i_clk) begin
      if (i_batch_valid) begin
        in_batch_tier_r <= i_batch.tags.tier;
      end
    end

    a_hit_tier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hit_valid |-> (i_hit.tier == in_batch_tier_r));
    a_start_between :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_batch_valid && !i_batch.last) |-> !in_batch_open_r);

    // The tier horizon shows a batch end or a switch four cycles later, and
    // is taken no sooner than two cycles after that
    localparam int unsigned HORIZON_DELAY = 4;
    localparam int unsigned HORIZON_MARGIN = 2;
    logic [3:0] horizon_age_r;  // cycles since the horizon's inputs last moved

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        horizon_age_r <= '1;
      end else if (table_end || (event_pop && switch_plan)) begin
        horizon_age_r <= 4'd1;
      end else if (horizon_age_r != '1) begin
        horizon_age_r <= horizon_age_r + 1'b1;
      end
    end

    a_horizon_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (seq_r == SQ_HORIZON) |-> (32'(horizon_age_r) >= HORIZON_DELAY + HORIZON_MARGIN))
    else
      $error("igz_clus: tier horizon taken %0d cycles after a batch end", $sampled(horizon_age_r));
  end

  // Each beam's trigger keeps the pulse rules on its own
  for (genvar b = 0; b < BEAMS; b++) begin : g_trig_check
    a_trig_spaced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig[b] |=> !o_trig[b]);
    a_trig_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig[b] |-> $past(
        trig_count_r[b] != '0
    ));
  end
`endif

endmodule
