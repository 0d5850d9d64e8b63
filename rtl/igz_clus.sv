// Clusterer: storm detector, cluster table, trigger, ordered release and candidate stream.
module igz_clus
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1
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
  localparam int unsigned HITS_W = 17;  // hits per batch, saturating above any STORM_HITS
  localparam int unsigned RUN_W = 8;
  localparam int unsigned LENGTH_W = 16;
  localparam int unsigned TRIG_W = 8;

  typedef enum logic [1:0] {
    EV_HIT,
    EV_START,
    EV_END
  } ev_kind_e;

  // Hits and the batch fields the unit uses share one buffer entry. The beam
  // is the top field, so the one-beam buffer leaves it out.
  typedef struct packed {
    beam_t    beam;
    ev_kind_e kind;
    time_t    t;
    count_t   count;
    dm_t      dm;
    width_t   width;
    snr_t     snr;
    logic     fill;
    logic     epoch;
  } event_t;

  localparam int unsigned EVENT_W = $bits(event_t) - ((BEAMS > 1) ? 0 : BEAM_W);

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
  /* verilator lint_off UNUSEDSIGNAL */  // one beam: the beam field is not buffered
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
      in_event.beam = (BEAMS > 1) ? i_batch.tags.beam : '0;
      in_event.kind = i_batch.last ? EV_END : EV_START;
      in_event.t = i_batch.tags.t;
      in_event.count = i_batch.tags.count[0];
      in_event.epoch = i_batch.tags.epoch;
    end else begin
      in_event.beam = (BEAMS > 1) ? i_hit.beam : '0;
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
  logic                  plan_loaded_r;
  logic                  epoch_r;
  logic   [         7:0] w_r;
  dm_t                   dmwin_r;
  logic   [        15:0] span_max_r;
  logic   [        15:0] storm_hits_r;
  logic   [   RUN_W-1:0] storm_batches_r;
  logic                  plan_done_r;

  // ==========================================================================
  // SEQUENCER
  // ==========================================================================
  seq_e                  seq_r;
  logic                  table_ready;
  logic                  table_settled;
  logic                  table_idle;
  logic                  table_hit;
  logic                  table_end;
  logic                  is_batch;
  logic                  switch_plan;
  logic                  release_en;
  logic                  release_due;
  time_t                 horizon_r;
  time_t                 batch_t_r;
  count_t                batch_count_r;
  logic                  batch_epoch_r;

  // Beam being swept
  beam_t                 beam_now;
  beam_t                 swap_bank;
  logic                  beam_change;
  logic                  swap;

  // Storm state of the beam being swept
  logic   [  HITS_W-1:0] hits_r;
  logic   [  HITS_W-1:0] hits_inc;
  logic   [   RUN_W-1:0] run_now;
  logic   [   RUN_W-1:0] quiet_now;
  logic   [LENGTH_W-1:0] length_now;
  logic                  storm_now;
  time_t                 storm_t_now;
  count_t                storm_count_now;
  logic                  storm_epoch_now;
  logic                  hit_dropped;
  logic                  storm_begins;

  assign is_batch = (event_head.kind != EV_HIT);
  assign switch_plan = is_batch && (!plan_loaded_r || (event_head.epoch != epoch_r));
  assign hits_inc = (&hits_r) ? hits_r : hits_r + 1'b1;

  // A batch start of another beam waits until the table has settled, so every
  // result of the last beam has left the table before the contexts swap.
  assign beam_change = (BEAMS > 1) && (event_head.kind == EV_START) &&
      (event_head.beam != beam_now);

  // A hit is only popped when the table can take it, so storm drops wait too
  assign event_pop = (seq_r == SQ_IDLE) && event_valid &&
      (((event_head.kind == EV_START) && (!beam_change || (table_idle && table_settled))) ||
       ((event_head.kind != EV_START) && table_ready));
  assign swap = event_pop && beam_change;

  assign storm_begins = event_pop && (event_head.kind == EV_HIT) && !storm_now &&
      (hits_inc > HITS_W'(storm_hits_r)) && ({1'b0, run_now} + 1'b1 >= {1'b0, storm_batches_r});
  assign hit_dropped = event_pop && (event_head.kind == EV_HIT) && (storm_now || storm_begins);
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
        if (event_head.beam == beam_t'(b)) begin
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
        beam_r <= event_head.beam;
        for (int b = 0; b < BEAMS; b++) begin
          if (beam_r == beam_t'(b)) begin
            bank_of_r[b] <= swap_bank;
          end
        end
      end
    end

    assign beam_now = beam_r;

`ifndef SYNTHESIS
    // Parked beams hold distinct banks
    for (genvar b = 0; b < BEAMS; b++) begin : g_map_check
      for (genvar c = b + 1; c < BEAMS; c++) begin : g_pair
        a_banks_apart :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            ((beam_r != beam_t'(b)) && (beam_r != beam_t'(c))) |-> (bank_of_r[b] != bank_of_r[c]));
      end
      a_bank_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (beam_r != beam_t'(b)) |-> (32'(bank_of_r[b]) < BEAMS - 1));
    end
`endif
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
  // STORM DETECTOR
  // ==========================================================================
  logic   [   RUN_W-1:0] run_r             [BEAMS];
  logic   [   RUN_W-1:0] quiet_r           [BEAMS];
  logic   [LENGTH_W-1:0] length_r          [BEAMS];
  logic   [   BEAMS-1:0] storm_r;
  time_t                 storm_t_r         [BEAMS];
  count_t                storm_count_r     [BEAMS];
  logic   [   BEAMS-1:0] storm_epoch_r;

  logic                  storm_end_now;
  logic                  storm_quiet_batch;
  logic   [   RUN_W-1:0] quiet_inc;
  logic   [   RUN_W-1:0] quiet_nxt;
  logic   [LENGTH_W-1:0] length_inc;
  logic                  storm_push;
  rec_t                  storm_rec;

  always_comb begin
    run_now = run_r[0];
    quiet_now = quiet_r[0];
    length_now = length_r[0];
    storm_now = storm_r[0];
    storm_t_now = storm_t_r[0];
    storm_count_now = storm_count_r[0];
    storm_epoch_now = storm_epoch_r[0];
    for (int b = 1; b < BEAMS; b++) begin
      if (beam_now == beam_t'(b)) begin
        run_now = run_r[b];
        quiet_now = quiet_r[b];
        length_now = length_r[b];
        storm_now = storm_r[b];
        storm_t_now = storm_t_r[b];
        storm_count_now = storm_count_r[b];
        storm_epoch_now = storm_epoch_r[b];
      end
    end
  end

  assign storm_quiet_batch = (hits_r <= HITS_W'(storm_hits_r));
  assign quiet_inc = (&quiet_now) ? quiet_now : quiet_now + 1'b1;
  assign quiet_nxt = storm_quiet_batch ? quiet_inc : '0;
  assign length_inc = (&length_now) ? length_now : length_now + 1'b1;
  assign storm_end_now = (seq_r == SQ_END_STORM) && storm_now && (quiet_nxt >= storm_batches_r);
  assign storm_push = storm_end_now;

  always_comb begin
    storm_rec = '0;
    storm_rec.count = storm_count_now;
    storm_rec.size = length_inc;
    storm_rec.flags.storm = 1'b1;
    storm_rec.flags.epoch = storm_epoch_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r <= '0;
    end else if (event_pop && (event_head.kind == EV_START)) begin
      hits_r <= '0;
    end else if (event_pop && (event_head.kind == EV_HIT)) begin
      hits_r <= hits_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        run_r[b] <= '0;
        quiet_r[b] <= '0;
        length_r[b] <= '0;
      end
      storm_r <= '0;
    end else begin
      for (int b = 0; b < BEAMS; b++) begin
        if (beam_now == beam_t'(b)) begin
          if (storm_begins) begin
            storm_r[b] <= 1'b1;
            quiet_r[b] <= '0;
            length_r[b] <= '0;
            run_r[b] <= '0;
          end

          if (seq_r == SQ_END_STORM) begin
            if (storm_r[b]) begin
              length_r[b] <= length_inc;
              quiet_r[b]  <= quiet_nxt;
              if (storm_end_now) begin
                storm_r[b] <= 1'b0;
                run_r[b]   <= '0;
              end
            end else if (!storm_quiet_batch) begin
              run_r[b] <= (&run_r[b]) ? run_r[b] : run_r[b] + 1'b1;
            end else begin
              run_r[b] <= '0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BEAMS; b++) begin
      if (storm_begins && (beam_now == beam_t'(b))) begin
        storm_t_r[b] <= batch_t_r;
        storm_count_r[b] <= batch_count_r;
        storm_epoch_r[b] <= batch_epoch_r;
      end
    end
  end

  // ==========================================================================
  // CLUSTER TABLE
  // ==========================================================================
  hit_t              table_hit_data;
  logic              close_valid;
  rec_t              close_rec;
  time_t             close_time;
  logic              cluster_open;
  logic  [      4:0] fire_num;
  logic  [BEAMS-1:0] table_unfired;
  logic              min_valid;
  time_t             min_first;

  always_comb begin
    table_hit_data = '{
        t: event_head.t,
        count: event_head.count,
        dm: event_head.dm,
        width: event_head.width,
        snr: event_head.snr,
        fill: event_head.fill,
        epoch: event_head.epoch,
        beam: '0
    };
  end

  igz_clus_table #(
      .BEAMS(BEAMS)
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_w          (w_r),
      .i_dmwin      (dmwin_r),
      .i_span_max   (span_max_r),
      .o_ready      (table_ready),
      .i_hit_valid  (table_hit),
      .i_hit        (table_hit_data),
      .i_end_valid  (table_end),
      .i_end_time   (event_head.t + time_t'(LANES - 1)),
      .o_idle       (table_idle),
      .i_swap_valid (swap),
      .i_swap_beam  (event_head.beam),
      .i_swap_bank  (swap_bank),
      .o_close_valid(close_valid),
      .o_close_rec  (close_rec),
      .o_close_time (close_time),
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
  logic  queue_drop;
  logic  pop_valid;
  rec_t  pop_rec;

  assign push_valid = close_valid || storm_push;
  assign push_rec   = storm_push ? storm_rec : close_rec;
  assign push_time  = storm_push ? storm_t_now : close_time;

  // Horizon: next batch start, capped by the earliest open cluster and a running storm
  always_ff @(posedge i_clk) begin
    time_t horizon;
    if (seq_r == SQ_HORIZON) begin
      horizon = batch_t_r + time_t'(LANES);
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
      .BEAMS(BEAMS)
  ) u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .i_push_rec  (push_rec),
      .i_push_time (push_time),
      .o_drop      (queue_drop),
      .i_release_en(release_en),
      .i_horizon   (horizon_r),
      .o_pop_valid (pop_valid),
      .o_pop_rec   (pop_rec),
      .o_due       (release_due),
      .i_swap_valid(swap),
      .i_swap_beam (event_head.beam),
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
    fifo_in.beam = beam_now;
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
      .BEAMS(BEAMS)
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
  time_t              in_batch_t_r;
  /* verilator lint_off UNUSEDSIGNAL */  // checked at BEAMS > 1
  beam_t              in_batch_beam_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               in_batch_seen_r;
  logic               in_batch_open_r;
  time_t              in_start_t_r    [BEAMS];
  logic  [ BEAMS-1:0] in_start_seen_r;
  time_t              in_start_t;
  logic               in_start_seen;
  logic               out_beat_r;
  logic  [TRIG_W-1:0] trig_count_now;

  always_comb begin
    trig_count_now = trig_count_r[0];
    for (int b = 1; b < BEAMS; b++) begin
      if (beam_now == beam_t'(b)) begin
        trig_count_now = trig_count_r[b];
      end
    end
    in_start_t = in_start_t_r[0];
    in_start_seen = in_start_seen_r[0];
    for (int b = 1; b < BEAMS; b++) begin
      if (i_batch.tags.beam == beam_t'(b)) begin
        in_start_t = in_start_t_r[b];
        in_start_seen = in_start_seen_r[b];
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
        for (int b = 0; b < BEAMS; b++) begin
          if ((BEAMS == 1) || (i_batch.tags.beam == beam_t'(b))) begin
            in_start_t_r[b] <= i_batch.tags.t;
            in_start_seen_r[b] <= 1'b1;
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
  // Batches of one beam never go back in time
  a_batch_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_batch_valid && !i_batch.last && (BEAMS > 1 ? in_start_seen : in_batch_seen_r)) |->
      !time_before(
      i_batch.tags.t, (BEAMS > 1) ? in_start_t : in_batch_t_r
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
        (event_pop && (event_head.kind != EV_START)) |-> (event_head.beam == beam_now));
    a_beam_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_hit_valid || i_batch_valid) |->
        (32'(i_hit_valid ? i_hit.beam : i_batch.tags.beam) < BEAMS));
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
