// Clusterer: storm detector, cluster table, trigger, ordered release and candidate stream.
module igz_clus
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // FROM S/N
    input  logic             i_hit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hit_t             i_hit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_batch_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // shared structs, a few fields are used
    input  batch_ev_t        i_batch,
    input  plan_t            i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    // CANDIDATE STREAM
    output logic             o_cand_tvalid,
    input  logic             i_cand_tready,
    output logic      [63:0] o_cand_tdata,
    output logic             o_cand_tlast,
    // TRIGGER AND STATUS
    output logic      [BEAMS-1:0] o_trig,
    output logic      [BEAMS-1:0] o_trig_pending,
    output logic             o_plan_done,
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
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned REC_W = $bits(rec_t);

  typedef enum logic [1:0] {
    EV_HIT,
    EV_START,
    EV_END
  } ev_kind_e;

  // Hits and the batch fields the unit uses share one buffer entry
  typedef struct packed {
    ev_kind_e kind;
    time_t    t;
    count_t   count;
    dm_t      dm;
    width_t   width;
    snr_t     snr;
    logic     fill;
    logic     epoch;
  } event_t;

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
  event_t in_event;
  logic   in_valid;
  logic   in_ready;
  event_t event_head;
  logic   event_valid;
  logic   event_pop;

  always_comb begin
    in_event = '0;
    if (i_batch_valid) begin
      in_event.kind = i_batch.last ? EV_END : EV_START;
      in_event.t = i_batch.tags.t;
      in_event.count = i_batch.tags.count[0];
      in_event.epoch = i_batch.tags.epoch;
    end else begin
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

  assign in_valid = i_hit_valid || i_batch_valid;

  igz_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_event),
      .o_valid(event_valid),
      .i_ready(event_pop),
      .o_data (event_head),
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

  // Storm state
  logic   [  HITS_W-1:0] hits_r;
  logic   [  HITS_W-1:0] hits_inc;
  logic   [   RUN_W-1:0] run_r;
  logic   [   RUN_W-1:0] quiet_r;
  logic   [LENGTH_W-1:0] length_r;
  logic                  storm_r;
  time_t                 storm_t_r;
  count_t                storm_count_r;
  logic                  storm_epoch_r;
  logic                  hit_dropped;
  logic                  storm_begins;

  assign is_batch = (event_head.kind != EV_HIT);
  assign switch_plan = is_batch && (!plan_loaded_r || (event_head.epoch != epoch_r));
  assign hits_inc = (&hits_r) ? hits_r : hits_r + 1'b1;

  // A hit is only popped when the table can take it, so storm drops wait too
  assign event_pop = (seq_r == SQ_IDLE) && event_valid &&
      ((event_head.kind == EV_START) || table_ready);

  assign storm_begins = event_pop && (event_head.kind == EV_HIT) && !storm_r &&
      (hits_inc > HITS_W'(storm_hits_r)) && ({1'b0, run_r} + 1'b1 >= {1'b0, storm_batches_r});
  assign hit_dropped = event_pop && (event_head.kind == EV_HIT) && (storm_r || storm_begins);
  assign table_hit = event_pop && (event_head.kind == EV_HIT) && !hit_dropped;
  assign table_end = event_pop && (event_head.kind == EV_END);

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
  logic                storm_end_now;
  logic                storm_quiet_batch;
  logic [   RUN_W-1:0] quiet_inc;
  logic [   RUN_W-1:0] quiet_nxt;
  logic [LENGTH_W-1:0] length_inc;
  logic                storm_push;
  rec_t                storm_rec;

  assign storm_quiet_batch = (hits_r <= HITS_W'(storm_hits_r));
  assign quiet_inc = (&quiet_r) ? quiet_r : quiet_r + 1'b1;
  assign quiet_nxt = storm_quiet_batch ? quiet_inc : '0;
  assign length_inc = (&length_r) ? length_r : length_r + 1'b1;
  assign storm_end_now = (seq_r == SQ_END_STORM) && storm_r && (quiet_nxt >= storm_batches_r);
  assign storm_push = storm_end_now;

  always_comb begin
    storm_rec = '0;
    storm_rec.count = storm_count_r;
    storm_rec.size = length_inc;
    storm_rec.flags.storm = 1'b1;
    storm_rec.flags.epoch = storm_epoch_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r <= '0;
      run_r <= '0;
      quiet_r <= '0;
      length_r <= '0;
      storm_r <= 1'b0;
    end else begin
      if (event_pop && (event_head.kind == EV_START)) begin
        hits_r <= '0;
      end else if (event_pop && (event_head.kind == EV_HIT)) begin
        hits_r <= hits_inc;
      end

      if (storm_begins) begin
        storm_r <= 1'b1;
        quiet_r <= '0;
        length_r <= '0;
        run_r <= '0;
      end

      if (seq_r == SQ_END_STORM) begin
        if (storm_r) begin
          length_r <= length_inc;
          quiet_r  <= storm_quiet_batch ? quiet_inc : '0;
          if (storm_end_now) begin
            storm_r <= 1'b0;
            run_r   <= '0;
          end
        end else if (!storm_quiet_batch) begin
          run_r <= (&run_r) ? run_r : run_r + 1'b1;
        end else begin
          run_r <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (storm_begins) begin
      storm_t_r <= batch_t_r;
      storm_count_r <= batch_count_r;
      storm_epoch_r <= batch_epoch_r;
    end
  end

  // ==========================================================================
  // CLUSTER TABLE
  // ==========================================================================
  hit_t table_hit_data;
  logic close_valid;
  rec_t close_rec;
  time_t close_time;
  logic cluster_open;
  logic [4:0] fire_num;
  logic table_unfired;
  logic min_valid;
  time_t min_first;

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

  igz_clus_table u_table (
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
  assign push_time  = storm_push ? storm_t_r : close_time;

  // Horizon: next batch start, capped by the earliest open cluster and a running storm
  always_ff @(posedge i_clk) begin
    time_t horizon;
    if (seq_r == SQ_HORIZON) begin
      horizon = batch_t_r + time_t'(LANES);
      if (min_valid && time_before(min_first, horizon)) begin
        horizon = min_first;
      end
      if (storm_r && time_before(storm_t_r, horizon)) begin
        horizon = storm_t_r;
      end
      horizon_r <= horizon;
    end
  end

  assign release_en = (seq_r == SQ_RELEASE);

  igz_clus_release u_release (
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
      .o_due       (release_due)
  );

  // ==========================================================================
  // CANDIDATE FIFO
  // ==========================================================================
  logic overflow_r;
  logic fifo_ready;
  logic fifo_push;
  logic fifo_drop;
  rec_t fifo_in;
  logic fifo_valid;
  logic fifo_pop;
  rec_t fifo_head;

  assign fifo_push = pop_valid && fifo_ready;
  assign fifo_drop = pop_valid && !fifo_ready;

  always_comb begin
    fifo_in = pop_rec;
    fifo_in.flags.overflow = overflow_r;
  end

  // One flag covers both drops, and the next record that enters carries it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
    end else if (queue_drop || fifo_drop) begin
      overflow_r <= 1'b1;
    end else if (fifo_push) begin
      overflow_r <= 1'b0;
    end
  end

  igz_fifo #(
      .WIDTH(REC_W),
      .DEPTH(CAND_FIFO_DEPTH)
  ) u_cand_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_head),
      /* verilator lint_off PINCONNECTEMPTY */  // level not needed
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // CANDIDATE STREAM
  // ==========================================================================
  logic            beat_r;
  logic            skid_ready;
  logic            skid_accept;
  logic [BEAT_W:0] skid_in;
  logic [BEAT_W:0] skid_out;

  assign skid_in = beat_r ? {1'b1, rec_beat1(fifo_head)} : {1'b0, rec_beat0(fifo_head)};
  assign skid_accept = fifo_valid && skid_ready;
  assign fifo_pop = skid_accept && beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else if (skid_accept) begin
      beat_r <= !beat_r;
    end
  end

  igz_skid #(
      .WIDTH(BEAT_W + 1)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(skid_ready),
      .i_data (skid_in),
      .o_valid(o_cand_tvalid),
      .i_ready(i_cand_tready),
      .o_data (skid_out)
  );

  assign o_cand_tdata = skid_out[BEAT_W-1:0];
  assign o_cand_tlast = skid_out[BEAT_W];

  // ==========================================================================
  // TRIGGER
  // ==========================================================================
  logic [TRIG_W-1:0] trig_count_r;
  logic              trig_r;
  logic              trig_nxt;
  logic              trig_pending_r;

  assign trig_nxt = !trig_r && (trig_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_count_r <= '0;
      trig_r <= 1'b0;
      trig_pending_r <= 1'b0;
    end else begin
      trig_count_r <= trig_count_r + TRIG_W'(fire_num) - TRIG_W'(trig_nxt);
      trig_r <= trig_nxt;
      trig_pending_r <= table_unfired;
    end
  end

  assign o_trig = BEAMS'(trig_r);
  assign o_trig_pending = BEAMS'(trig_pending_r);
  assign o_plan_done = plan_done_r;
  assign o_storm = BEAMS'(storm_r);

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  clus_ev_t ev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
    end else begin
      ev_r.cluster <= cluster_open;
      ev_r.trigger <= trig_nxt;
      ev_r.record <= fifo_push;
      ev_r.truncated <= close_valid && close_rec.flags.truncated;
      ev_r.queue_drop <= queue_drop;
      ev_r.fifo_drop <= fifo_drop;
      ev_r.storm <= storm_begins;
      ev_r.storm_hit <= hit_dropped;
      ev_r.storm_start <= storm_begins;
      ev_r.storm_end <= storm_end_now;
      ev_r.cand_avail <= fifo_push;
    end
  end

  assign o_ev[0] = ev_r;
  for (genvar b = 1; b < BEAMS; b++) begin : g_beam_ev
    assign o_ev[b] = '0;
  end


  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Input-side tracking of the batch, for the hit contract
  time_t in_batch_t_r;
  logic  in_batch_seen_r;
  logic  in_batch_open_r;
  logic  out_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_batch_seen_r <= 1'b0;
      in_batch_open_r <= 1'b0;
      out_beat_r <= 1'b0;
    end else begin
      if (i_batch_valid) begin
        in_batch_t_r <= i_batch.tags.t;
        in_batch_seen_r <= 1'b1;
        in_batch_open_r <= !i_batch.last;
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
  a_batch_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_batch_valid && !i_batch.last && in_batch_seen_r) |->
      !time_before(
      i_batch.tags.t, in_batch_t_r
  ));
  a_trig_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig[0] |=> !o_trig[0]);
  a_trig_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (trig_count_r + TRIG_W'(fire_num)) >= trig_count_r);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) storm_r |-> !table_hit);
`endif

endmodule
