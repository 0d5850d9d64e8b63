// Unit testbench of the clusterer against the event-level reference model.
module tb_clus;
  import igz_pkg::*;
  import clus_ref_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int CLOCK_NS = 10;
  localparam longint CYCLE_LIMIT = 4_000_000;
  localparam int SLOT = 16;  // cycles per DM in a sweep
  localparam longint COUNT_BASE = 48'h1234_0000_0000;


  // ==========================================================================
  // DUT AND SINK
  // ==========================================================================
  logic             clk;
  logic             rst_n;
  logic             hit_valid;
  hit_t             hit;
  logic             batch_valid;
  batch_ev_t        batch;
  plan_t            plan;
  logic             cand_tvalid;
  logic             cand_tready;
  logic      [63:0] cand_tdata;
  logic             cand_tlast;
  logic             trig;
  logic             trig_pending;
  logic             plan_done;
  logic             storm;
  clus_ev_t         ev;

  igz_clus u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hit_valid   (hit_valid),
      .i_hit         (hit),
      .i_batch_valid (batch_valid),
      .i_batch       (batch),
      .i_plan        (plan),
      .o_cand_tvalid (cand_tvalid),
      .i_cand_tready (cand_tready),
      .o_cand_tdata  (cand_tdata),
      .o_cand_tlast  (cand_tlast),
      .o_trig        (trig),
      .o_trig_pending(trig_pending),
      .o_plan_done   (plan_done),
      .o_storm       (storm),
      .o_ev          (ev)
  );

  // Four-beam cases on a BEAMS = 4 unit of their own, run after the single-beam ones
  logic beams_start;
  logic beams_done;
  int   beams_errors;

  clus_beams_bench u_beams (
      .clk   (clk),
      .start (beams_start),
      .done  (beams_done),
      .errors(beams_errors)
  );

  // Sink with random backpressure and a stall window
  int     ready_pct;
  longint stall_left;

  initial begin
    cand_tready = 1'b0;
    ready_pct   = 100;
    stall_left  = 0;
  end

  always @(posedge clk) begin
    if (stall_left > 0) begin
      cand_tready <= 1'b0;
      stall_left--;
    end else begin
      cand_tready <= ($urandom_range(99) < ready_pct);
    end
  end

  initial begin
    clk = 1'b0;
    forever #(CLOCK_NS / 2) clk = ~clk;
  end

  // ==========================================================================
  // WATCHDOG
  // ==========================================================================
  longint cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  clus_ref        ref_model;
  cand_t          got                                                                 [$];
  int             errors;
  int             n_trig;
  int             n_ev_cluster;
  int             n_ev_trigger;
  int             n_ev_record;
  int             n_ev_truncated;
  int             n_ev_queue_drop;
  int             n_ev_fifo_drop;
  int             n_ev_storm;
  int             n_ev_storm_hit;
  int             n_ev_storm_start;
  int             n_ev_storm_end;
  int             n_ev_cand_avail;
  int             n_plan_done;
  logic    [63:0] beat0;
  bit             have_beat0;
  bit             trig_prev;
  bit             rst_prev = 1;  // outputs are checked from the second reset cycle on

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic void clear_counts();
    got.delete();
    n_trig = 0;
    n_ev_cluster = 0;
    n_ev_trigger = 0;
    n_ev_record = 0;
    n_ev_truncated = 0;
    n_ev_queue_drop = 0;
    n_ev_fifo_drop = 0;
    n_ev_storm = 0;
    n_ev_storm_hit = 0;
    n_ev_storm_start = 0;
    n_ev_storm_end = 0;
    n_ev_cand_avail = 0;
    n_plan_done = 0;
    have_beat0 = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (cand_tvalid && cand_tready) begin
        if (!have_beat0) begin
          if (cand_tlast) fail("tlast on beat 0");
          beat0 <= cand_tdata;
          have_beat0 <= 1;
          if (cand_tdata[63:61] != 0) fail("beat 0 reserved bits set");
        end else begin
          if (!cand_tlast) fail("no tlast on beat 1");
          if ((cand_tdata[39:37] != 0) || (cand_tdata[63:60] != 0)) begin
            fail("beat 1 reserved bits set");
          end
          got.push_back(decode(beat0, cand_tdata));
          have_beat0 <= 0;
        end
      end
      if (trig) n_trig++;
      if (trig && trig_prev) fail("o_trig high two cycles in a row");
      trig_prev <= trig;
      n_ev_cluster += ev.cluster;
      n_ev_trigger += ev.trigger;
      n_ev_record += ev.record;
      n_ev_truncated += ev.truncated;
      n_ev_queue_drop += ev.queue_drop;
      n_ev_fifo_drop += ev.fifo_drop;
      n_ev_storm += ev.storm;
      n_ev_storm_hit += ev.storm_hit;
      n_ev_storm_start += ev.storm_start;
      n_ev_storm_end += ev.storm_end;
      n_ev_cand_avail += ev.cand_avail;
      n_plan_done += plan_done;
    end else begin
      trig_prev <= 0;
      if (!rst_prev && (cand_tvalid || trig || (ev != '0))) fail("output active in reset");
    end
    rst_prev <= rst_n;
  end

  // ==========================================================================
  // DRIVER
  // ==========================================================================
  bit    epoch;
  time_t next_t;
  int    gap_min;
  int    gap_max;

  task automatic set_ready_pct(int pct);
    ready_pct = pct;
  endtask

  task automatic stall(longint cycles);
    stall_left = cycles;
  endtask

  task automatic idle_inputs();
    hit_valid <= 1'b0;
    batch_valid <= 1'b0;
    hit <= '0;
    batch <= '0;
  endtask

  function automatic count_t count_of(time_t t);
    return COUNT_BASE + count_t'(t);
  endfunction

  function automatic batch_ev_t make_batch(time_t t, bit last);
    batch_ev_t b;
    b = '0;
    b.last = last;
    b.tags.t = t;
    for (int k = 0; k < LANES; k++) begin
      b.tags.count[k] = count_of(t + time_t'(k));
    end
    b.tags.epoch = epoch;
    return b;
  endfunction

  task automatic send_batch_event(time_t t, bit last, bit release_reset = 0);
    @(posedge clk);
    if (release_reset) begin
      rst_n <= 1'b1;
      @(posedge clk);
    end
    batch_valid <= 1'b1;
    batch <= make_batch(t, last);
    if (last) ref_model.batch_end(t, epoch, plan);
    else ref_model.batch_start(t, count_of(t), epoch, plan);
    @(posedge clk);
    batch_valid <= 1'b0;
  endtask

  // One sweep: hits grouped by DM, at most four per 16-cycle slot, back to back
  task automatic run_batch(hit_t hits[$], int idle_slots = 0, bit release_reset = 0);
    time_t t;
    int    k;
    int    slot_used;
    t = next_t;
    send_batch_event(t, 0, release_reset);
    k = 0;
    while (k < hits.size()) begin
      slot_used = 0;
      while ((k < hits.size()) && (slot_used < 4) &&
             ((slot_used == 0) || (hits[k].dm == hits[k-1].dm))) begin
        @(posedge clk);
        hit_valid <= 1'b1;
        hit <= hits[k];
        ref_model.hit(hits[k]);
        k++;
        slot_used++;
      end
      @(posedge clk);
      hit_valid <= 1'b0;
      repeat (SLOT - slot_used - 1) @(posedge clk);
      if ((idle_slots > 0) && ($urandom_range(3) == 0)) begin
        repeat (SLOT) @(posedge clk);
        idle_slots--;
      end
    end
    repeat (4) @(posedge clk);
    send_batch_event(t, 1);
    next_t = t + time_t'(LANES);
    repeat ($urandom_range(gap_max, gap_min)) @(posedge clk);
  endtask

  function automatic hit_t make_hit(time_t t, int dm, int snr);
    hit_t h;
    h.t = t;
    h.count = count_of(t);
    h.dm = dm_t'(dm);
    h.width = width_t'($urandom_range(4));
    h.snr = snr_t'(snr);
    h.fill = ($urandom_range(15) == 0);
    h.epoch = epoch;
    return h;
  endfunction

  // Hits of one batch in sweep order: DMs up or down, lanes in time order, no duplicates
  function automatic void sweep_order(ref hit_t hits[$], input bit down);
    hit_t sorted[$];
    int   groups[$];
    foreach (hits[i]) begin
      int pos;
      bit dup;
      pos = sorted.size();
      dup = 0;
      foreach (sorted[j]) begin
        if ((sorted[j].dm == hits[i].dm) && (sorted[j].t == hits[i].t)) dup = 1;
      end
      if (dup) continue;
      for (int j = 0; j < sorted.size(); j++) begin
        if ((hits[i].dm < sorted[j].dm) || ((hits[i].dm == sorted[j].dm) && is_before(
                hits[i].t, sorted[j].t
            ))) begin
          pos = j;
          break;
        end
      end
      sorted.insert(pos, hits[i]);
    end
    hits.delete();
    if (!down) begin
      hits = sorted;
      return;
    end
    foreach (sorted[i]) if ((i == 0) || (sorted[i].dm != sorted[i-1].dm)) groups.push_back(i);
    groups.push_back(sorted.size());
    for (int g = groups.size() - 2; g >= 0; g--) begin
      for (int i = groups[g]; i < groups[g+1]; i++) hits.push_back(sorted[i]);
    end
  endfunction

  task automatic set_plan(int w, int dmwin, int span_max, int storm_hits, int storm_batches);
    plan = '0;
    plan.clus_w = 8'(w);
    plan.clus_dmwin = dm_t'(dmwin);
    plan.span_max = 16'(span_max);
    plan.storm_hits = 16'(storm_hits);
    plan.storm_batches = 8'(storm_batches);
  endtask

  // A new plan takes effect with the next batch, which carries the toggled epoch
  task automatic new_plan(int w, int dmwin, int span_max, int storm_hits, int storm_batches);
    repeat (80) @(posedge clk);
    set_plan(w, dmwin, span_max, storm_hits, storm_batches);
    epoch = !epoch;
  endtask

  task automatic do_reset();
    idle_inputs();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    ref_model.reset();
    clear_counts();
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // Empty batches until the model holds nothing, then wait for the stream
  task automatic flush();
    hit_t none  [$];
    int   guard;
    guard = 0;
    while (!ref_model.idle() && (guard < 600)) begin
      run_batch(none);
      guard++;
    end
    run_batch(none);
    set_ready_pct(100);
    guard = 0;
    while ((got.size() + n_ev_fifo_drop < ref_model.records.size()) && (guard < 20000)) begin
      @(posedge clk);
      guard++;
    end
    repeat (100) @(posedge clk);
  endtask

  // Quiet point after a batch end: triggers, pending and storm must match by now
  task automatic check_quiet(string where);
    repeat (100) @(posedge clk);
    if (n_trig != ref_model.n_triggers) begin
      fail($sformatf("%s: %0d triggers, model %0d", where, n_trig, ref_model.n_triggers));
    end
    if (trig_pending != ref_model.any_unfired()) begin
      fail($sformatf(
           "%s: o_trig_pending %0b, model %0b", where, trig_pending, ref_model.any_unfired()));
    end
    if (storm != ref_model.storming) begin
      fail($sformatf("%s: o_storm %0b, model %0b", where, storm, ref_model.storming));
    end
  endtask

  task automatic compare(string name);
    int fifo_drops;
    int j;
    bit skipped;
    bit skipped_overflow;
    cand_t want;
    fifo_drops = n_ev_fifo_drop;

    if (fifo_drops == 0) begin
      if (got.size() != ref_model.records.size()) begin
        fail($sformatf("%s: %0d records, model %0d", name, got.size(), ref_model.records.size()));
      end
      for (int i = 0; (i < got.size()) && (i < ref_model.records.size()); i++) begin
        want = from_model(ref_model.records[i]);
        if (got[i] != want) begin
          fail($sformatf("%s: record %0d\n  got  %s\n  want %s", name, i, show(got[i]), show(want)
               ));
          break;
        end
      end
    end else begin
      // Received records are the model's with exactly fifo_drops missing
      if (got.size() + fifo_drops != ref_model.records.size()) begin
        fail($sformatf(
             "%s: %0d records + %0d dropped, model %0d",
             name,
             got.size(),
             fifo_drops,
             ref_model.records.size()
             ));
      end
      j = 0;
      skipped = 0;
      skipped_overflow = 0;
      foreach (got[i]) begin
        while ((j < ref_model.records.size()) && !same_but_overflow(
            got[i], from_model(ref_model.records[j])
        )) begin
          skipped = 1;
          skipped_overflow |= ref_model.records[j].flags.overflow;
          j++;
        end
        if (j >= ref_model.records.size()) begin
          fail($sformatf("%s: record %0d not in the model's order: %s", name, i, show(got[i])));
          break;
        end
        want = from_model(ref_model.records[j]);
        if (got[i].overflow != (want.overflow || skipped || skipped_overflow)) begin
          fail($sformatf(
               "%s: record %0d OVERFLOW %0b, expected %0b",
               name,
               i,
               got[i].overflow,
               want.overflow || skipped || skipped_overflow
               ));
        end
        skipped = 0;
        skipped_overflow = 0;
        j++;
      end
    end

    if (n_trig != ref_model.n_triggers) begin
      fail($sformatf("%s: %0d triggers, model %0d", name, n_trig, ref_model.n_triggers));
    end
    if (n_ev_trigger != n_trig) fail($sformatf("%s: trigger events %0d", name, n_ev_trigger));
    if (n_ev_cluster != ref_model.n_clusters) begin
      fail($sformatf("%s: %0d clusters, model %0d", name, n_ev_cluster, ref_model.n_clusters));
    end
    if (n_ev_truncated != ref_model.n_truncated) begin
      fail($sformatf("%s: %0d truncated, model %0d", name, n_ev_truncated, ref_model.n_truncated));
    end
    if (n_ev_queue_drop != ref_model.n_queue_drop) begin
      fail($sformatf("%s: %0d queue drops, model %0d", name, n_ev_queue_drop, ref_model.n_queue_drop
           ));
    end
    if (n_ev_record != got.size()) begin
      fail($sformatf("%s: %0d record events, %0d received", name, n_ev_record, got.size()));
    end
    if (n_ev_cand_avail != n_ev_record) fail($sformatf("%s: cand_avail events", name));
    if ((n_ev_storm != ref_model.n_storms) || (n_ev_storm_start != ref_model.n_storms)) begin
      fail($sformatf("%s: %0d storms, model %0d", name, n_ev_storm, ref_model.n_storms));
    end
    if (n_ev_storm_end != ref_model.n_storm_ends) begin
      fail($sformatf("%s: %0d storm ends, model %0d", name, n_ev_storm_end, ref_model.n_storm_ends
           ));
    end
    if (n_ev_storm_hit != ref_model.n_storm_hits) begin
      fail($sformatf("%s: %0d storm hits, model %0d", name, n_ev_storm_hit, ref_model.n_storm_hits
           ));
    end
    if (n_plan_done != ref_model.n_plan_done) begin
      fail($sformatf("%s: %0d plan switches, model %0d", name, n_plan_done, ref_model.n_plan_done));
    end
    if (trig_pending) fail($sformatf("%s: o_trig_pending high after flush", name));
    $display(
        "%s: %0d records (%0d fifo drops, %0d queue drops), %0d triggers, %0d clusters, %0d storms",
        name, got.size(), fifo_drops, n_ev_queue_drop, n_trig, n_ev_cluster, n_ev_storm);
  endtask

  task automatic finish_test(string name);
    flush();
    compare(name);
    do_reset();
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // Two separate pulses and a pulse that spans batches
  task automatic t_basic();
    hit_t hits[$];
    new_plan(8, 4, 64, 1000, 2);
    for (int b = 0; b < 8; b++) begin
      hits.delete();
      if (b == 1) begin
        for (int d = 10; d < 14; d++) hits.push_back(make_hit(next_t + 1, d, 500 + d));
        hits.push_back(make_hit(next_t + 2, 40, 900));
      end
      if ((b == 2) || (b == 3)) begin
        for (int l = 0; l < 4; l++) hits.push_back(make_hit(next_t + l, 12 + l, 600));
      end
      sweep_order(hits, b[0]);
      run_batch(hits);
      check_quiet($sformatf("basic batch %0d", b));
    end
    finish_test("basic");
  endtask

  // More than 16 unrelated hits at one time (DMs 0, 20, 40, ...)
  task automatic t_table_full();
    hit_t hits[$];
    new_plan(4, 2, 64, 1000, 2);
    for (int d = 0; d < 20; d++) hits.push_back(make_hit(next_t + 2, 20 * d, 300 + d));
    run_batch(hits);
    check_quiet("table full");
    // Same again with equal S/N and two batches back to back
    hits.delete();
    for (int d = 0; d < 24; d++) hits.push_back(make_hit(next_t + (d % 4), 20 * d, 400));
    sweep_order(hits, 1);
    run_batch(hits);
    check_quiet("table full 2");
    finish_test("table_full");
  endtask

  // 33 unrelated hits in one batch: 17 early closes fill the release queue
  task automatic t_queue_overflow();
    hit_t hits[$];
    new_plan(2, 1, 64, 1000, 2);
    for (int d = 0; d < 36; d++) hits.push_back(make_hit(next_t + 3 - (d % 4), 10 * d, 300 + d));
    run_batch(hits);
    check_quiet("queue overflow");
    finish_test("queue_overflow");
  endtask

  // Two fired clusters bridged by one hit, and unfired clusters merged
  task automatic t_merge();
    hit_t hits[$];
    new_plan(6, 10, 200, 1000, 2);
    // A at DM 10 and B at DM 30, each with a hit per batch so they stay open
    for (int b = 0; b < 3; b++) begin
      hits.delete();
      hits.push_back(make_hit(next_t + 1, 10, 100 + b));
      hits.push_back(make_hit(next_t + 2, 30, 200 + b));
      run_batch(hits);
    end
    check_quiet("merge setup");
    // DM 20 is a friend of both fired clusters and joins A, the older one
    hits.delete();
    hits.push_back(make_hit(next_t + 1, 10, 50));
    hits.push_back(make_hit(next_t + 1, 20, 999));
    hits.push_back(make_hit(next_t + 2, 30, 60));
    // C and D, unfired, at DMs 100 and 118
    hits.push_back(make_hit(next_t + 3, 100, 70));
    hits.push_back(make_hit(next_t + 3, 118, 80));
    sweep_order(hits, 0);
    run_batch(hits);
    check_quiet("merge fired");
    // The bridge at DM 109 merges C and D before either fires, with a tie on S/N
    hits.delete();
    hits.push_back(make_hit(next_t, 109, 80));
    hits.push_back(make_hit(next_t + 1, 30, 61));
    sweep_order(hits, 1);
    run_batch(hits);
    check_quiet("merge unfired");
    // E opens unfired next to the fired A-B cluster and is bridged into it
    hits.delete();
    hits.push_back(make_hit(next_t, 50, 10));
    hits.push_back(make_hit(next_t + 2, 40, 13));
    hits.push_back(make_hit(next_t + 3, 30, 12));
    sweep_order(hits, 1);
    run_batch(hits);
    check_quiet("merge fired and unfired");
    finish_test("merge");
  endtask

  // Early close of unfired clusters fires them at their close
  task automatic t_early_fire();
    hit_t hits[$];
    new_plan(40, 1, 200, 1000, 2);
    for (int d = 0; d < 16; d++) hits.push_back(make_hit(next_t, 8 * d, 100 + d));
    run_batch(hits);
    check_quiet("early fire setup");
    hits.delete();
    for (int d = 0; d < 5; d++) hits.push_back(make_hit(next_t + 1, 500 + 8 * d, 100));
    run_batch(hits);
    check_quiet("early fire");
    finish_test("early_fire");
  endtask

  // A long pulse at one DM truncated by SPAN_MAX
  task automatic t_span();
    hit_t hits[$];
    new_plan(6, 2, 16, 1000, 2);
    for (int b = 0; b < 14; b++) begin
      hits.delete();
      for (int l = 0; l < 4; l++) hits.push_back(make_hit(next_t + l, 77, 100 + 7 * b + l));
      run_batch(hits);
      check_quiet($sformatf("span batch %0d", b));
    end
    finish_test("span");
  endtask

  // Sixteen clusters fire at one batch end
  task automatic t_trigger_burst();
    hit_t hits[$];
    new_plan(3, 0, 64, 1000, 2);
    for (int d = 0; d < 16; d++) hits.push_back(make_hit(next_t + 3, 5 * d, 100 + d));
    run_batch(hits);
    hits.delete();
    run_batch(hits);
    check_quiet("trigger burst");
    finish_test("trigger_burst");
  endtask

  // Storm lead-in at four hits per DM on every DM, back to back, the storm and its quiet end
  task automatic t_storm();
    hit_t hits[$];
    int saved_min;
    int saved_max;
    saved_min = gap_min;
    saved_max = gap_max;
    gap_min   = 0;
    gap_max   = 2;
    new_plan(4, 2, 64, 200, 2);
    for (int b = 0; b < 7; b++) begin
      hits.delete();
      if (b < 4) begin
        for (int d = 0; d < 64; d++) begin
          for (int l = 0; l < 4; l++) begin
            hits.push_back(make_hit(next_t + l, d * (1 + b % 2) * 3, 100 + d + l));
          end
        end
      end
      sweep_order(hits, b[0]);
      run_batch(hits);
    end
    gap_min = saved_min;
    gap_max = saved_max;
    check_quiet("storm");
    for (int b = 0; b < 3; b++) begin
      hits.delete();
      hits.push_back(make_hit(next_t + 1, 9, 300));
      run_batch(hits);
      check_quiet($sformatf("after storm %0d", b));
    end
    finish_test("storm");
  endtask

  // The last cluster of a storm closes in the batch that ends the storm, with one
  // queue entry free. The cluster record takes it and the storm record is dropped.
  task automatic t_storm_close_order();
    hit_t hits[$];
    new_plan(1, 0, 64, 16, 1);
    run_batch(hits);
    for (int d = 0; d < 15; d++) hits.push_back(make_hit(next_t + (d % 2), 5 * d, 100 + d));
    hits.push_back(make_hit(next_t + 3, 75, 200));
    for (int d = 16; d < 20; d++) hits.push_back(make_hit(next_t + 1, 5 * d, 300));
    run_batch(hits);
    check_quiet("storm close order start");
    hits.delete();
    run_batch(hits);
    check_quiet("storm close order end");
    finish_test("storm_close_order");
  endtask

  // Records pile up behind a stalled sink until the FIFO drops
  task automatic t_fifo_overflow();
    hit_t hits[$];
    new_plan(1, 0, 64, 1000, 2);
    stall(30000);
    for (int b = 0; b < 10; b++) begin
      hits.delete();
      for (int d = 0; d < 6; d++) hits.push_back(make_hit(next_t + (d % 4), 9 * d + b, 100 + d));
      run_batch(hits);
    end
    repeat (2000) @(posedge clk);
    stall(0);
    finish_test("fifo_overflow");
  endtask

  // Random hit streams with random limits, sink backpressure and plan changes
  task automatic t_random(int batches, int ready_pct);
    hit_t hits[$];
    int n_pulse;
    int noise;
    int ndm;
    set_ready_pct(ready_pct);
    ndm = 64;
    new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(80, 20),
             $urandom_range(3, 1));
    for (int b = 0; b < batches; b++) begin
      if ($urandom_range(40) == 0) begin
        new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(
                 80, 20), $urandom_range(3, 1));
      end
      hits.delete();
      n_pulse = $urandom_range(3);
      noise   = $urandom_range(6);
      if ($urandom_range(15) == 0) noise = $urandom_range(120, 40);
      for (int p = 0; p < n_pulse; p++) begin
        int d0;
        int dw;
        d0 = $urandom_range(ndm - 1);
        dw = $urandom_range(6);
        for (int d = d0; (d < d0 + dw) && (d < ndm); d++) begin
          for (int l = 0; l < 4; l++) begin
            if ($urandom_range(2) == 0) begin
              hits.push_back(make_hit(next_t + l, d, $urandom_range(400, 50)));
            end
          end
        end
      end
      for (int n = 0; n < noise; n++) begin
        hits.push_back(
            make_hit(next_t + $urandom_range(3), $urandom_range(ndm - 1), $urandom_range(60, 40)));
      end
      sweep_order(hits, b[0]);
      run_batch(hits, 2);
      if (b % 10 == 9) check_quiet($sformatf("random batch %0d", b));
    end
    set_ready_pct(100);
  endtask

  // Reset in the middle of traffic, then a clean run
  task automatic t_reset_mid();
    hit_t hits[$];
    new_plan(6, 3, 40, 1000, 2);
    for (int b = 0; b < 3; b++) begin
      hits.delete();
      for (int d = 0; d < 12; d++) hits.push_back(make_hit(next_t + (d % 4), 7 * d, 100 + d));
      sweep_order(hits, b[0]);
      run_batch(hits);
    end
    // Reset while hits are still in the event buffer and records in the stream
    set_ready_pct(20);
    send_batch_event(next_t, 0);
    for (int d = 0; d < 4; d++) begin
      @(posedge clk);
      hit_valid <= 1'b1;
      hit <= make_hit(next_t + d, 9 * d, 100);
    end
    @(posedge clk);
    hit_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    ref_model.reset();
    clear_counts();
    set_ready_pct(100);
    next_t = next_t + time_t'(LANES);
    // A batch event in the second cycle after reset, the first in which the
    // event buffer takes one
    epoch  = !epoch;
    hits.delete();
    for (int d = 0; d < 6; d++) hits.push_back(make_hit(next_t + (d % 4), 11 * d, 90 + d));
    sweep_order(hits, 0);
    run_batch(hits, 0, 1);
    t_basic_traffic();
    finish_test("reset_mid");
  endtask

  task automatic t_basic_traffic();
    hit_t hits[$];
    for (int b = 0; b < 5; b++) begin
      hits.delete();
      for (int d = 0; d < 6; d++) hits.push_back(make_hit(next_t + (d % 4), 11 * d + b, 90 + d));
      sweep_order(hits, b[0]);
      run_batch(hits);
    end
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    ref_model = new();
    errors = 0;
    beams_start = 1'b0;
    epoch = 0;
    next_t = 32'hFFFF_FF00;  // the run crosses the time wrap
    gap_min = 8;
    gap_max = 60;
    set_plan(8, 4, 64, 1000, 2);
    idle_inputs();
    rst_n = 1'b0;
    clear_counts();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    t_basic();
    t_table_full();
    t_queue_overflow();
    t_merge();
    t_early_fire();
    t_span();
    t_trigger_burst();
    t_storm();
    t_storm_close_order();
    t_fifo_overflow();
    t_reset_mid();
    for (int r = 0; r < 4; r++) begin
      t_random(150, (r == 3) ? 30 : 90);
      finish_test($sformatf("random %0d", r));
    end
    gap_min = 0;
    gap_max = 4;
    t_random(100, 100);
    finish_test("random short gaps");

    beams_start = 1'b1;
    wait (beams_done);
    errors += beams_errors;

    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
