// Tiered cases of the clusterer on a TIERS = 4 unit, against the tier reference model.
module clus_tiers_bench
  import igz_pkg::*;
  import clus_ref_pkg::is_before;
  import clus_tier_ref_pkg::*;
(
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int TIERS = 4;
  localparam int NDM = 16;  // trials per tier, four tiers of 16 rows on testt
  localparam int SLOT = 16;  // cycles per DM in a sweep
  localparam longint COUNT_BASE = 48'h0890_0000_0000;
  localparam int QUIET_CYCLES = 200;
  localparam int ALIGN = 4 << (TIERS - 1);  // switch grid of a plan with four tiers
  localparam longint START_TIME = 64'h1_0000_0000 - 64'd1024;  // runs cross the time wrap

  // ==========================================================================
  // DUT AND SINK
  // ==========================================================================
  logic         rst_n;
  logic         hit_valid;
  hit_t         hit;
  logic         batch_valid;
  batch_ev_t    batch;
  plan_t        plan;
  logic         cand_tvalid;
  logic         cand_tready;
  logic  [63:0] cand_tdata;
  logic         cand_tlast;
  logic  [ 0:0] trig;
  logic  [ 0:0] trig_pending;
  logic         plan_done;
  logic  [ 0:0] storm;
  clus_ev_t [0:0] ev;

  igz_clus #(
      .BEAMS(1),
      .TIERS(TIERS)
  ) u_dut (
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

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  clus_tier_ref model;
  tier_cand_t   got[$];
  int           n_trig;
  int           n_ev_cluster;
  int           n_ev_record;
  int           n_ev_truncated;
  int           n_ev_queue_drop;
  int           n_ev_fifo_drop;
  int           n_ev_storm;
  int           n_ev_storm_hit;
  int           n_ev_storm_end;
  int           n_plan_done;
  logic  [63:0] beat0;
  bit           have_beat0;
  bit           have_last_count;
  count_t       last_count;

  task automatic fail(input string msg);
    errors++;
    $error("tiers: %s", msg);
  endtask

  function automatic void clear_counts();
    got.delete();
    n_trig = 0;
    n_ev_cluster = 0;
    n_ev_record = 0;
    n_ev_truncated = 0;
    n_ev_queue_drop = 0;
    n_ev_fifo_drop = 0;
    n_ev_storm = 0;
    n_ev_storm_hit = 0;
    n_ev_storm_end = 0;
    n_plan_done = 0;
    have_beat0 = 0;
    have_last_count = 0;
  endfunction

  // Counters run with the decimated time, so records in key order have
  // counters that never go down, whatever their tier
  always @(posedge clk) begin
    if (rst_n) begin
      if (cand_tvalid && cand_tready) begin
        if (!have_beat0) begin
          if (cand_tlast) fail("tlast on beat 0");
          if (cand_tdata[63]) fail("beat 0 bit 63 set");
          beat0 <= cand_tdata;
          have_beat0 <= 1;
        end else begin
          tier_cand_t c;
          if (!cand_tlast) fail("no tlast on beat 1");
          if (cand_tdata[63]) fail("beat 1 bit 63 set");
          c = decode_tier(beat0, cand_tdata);
          if (have_last_count && (c.count < last_count)) begin
            fail($sformatf("record goes backward: %s after counter %0h", show_tier(c), last_count));
          end
          have_last_count = 1;
          last_count = c.count;
          got.push_back(c);
          have_beat0 <= 0;
        end
      end
      n_trig += trig[0];
      n_ev_cluster += ev[0].cluster;
      n_ev_record += ev[0].record;
      n_ev_truncated += ev[0].truncated;
      n_ev_queue_drop += ev[0].queue_drop;
      n_ev_fifo_drop += ev[0].fifo_drop;
      n_ev_storm += ev[0].storm;
      n_ev_storm_hit += ev[0].storm_hit;
      n_ev_storm_end += ev[0].storm_end;
      n_plan_done += plan_done;
      if (ev[0].trigger != trig[0]) fail("trigger event apart from o_trig");
    end
  end

  // ==========================================================================
  // DRIVER
  // ==========================================================================
  // Hits are planned by tier, tier time and trial, and each sweep sends those
  // that fall in its batch
  typedef struct {
    int     tier;
    longint j;
    int     d;
    int     snr;
  } planned_t;

  planned_t planned[$];
  longint   now;  // next tier-0 batch, decimated samples without wrap
  bit       epoch;
  int       plan_tiers;  // tiers of the plan the sweeps follow
  bit       plan_pending;
  plan_t    plan_next;
  int       gap_min;
  int       gap_max;

  function automatic count_t count_of(int k, longint j);
    return COUNT_BASE + count_t'((j << k) + (1 << k) - 1);
  endfunction

  task automatic idle_inputs();
    hit_valid <= 1'b0;
    batch_valid <= 1'b0;
    hit <= '0;
    batch <= '0;
  endtask

  function automatic batch_ev_t make_batch(int k, longint j, bit last);
    batch_ev_t b;
    b = '0;
    b.last = last;
    b.tags.tier = tier_t'(k);
    b.tags.t = time_t'(j);
    for (int l = 0; l < LANES; l++) b.tags.count[l] = count_of(k, j + l);
    b.tags.epoch = epoch;
    return b;
  endfunction

  function automatic hit_t make_hit(int k, longint j, int d, int snr);
    hit_t h;
    h = '0;
    h.tier = tier_t'(k);
    h.t = time_t'(j);
    h.count = count_of(k, j);
    h.dm = dm_t'(d);
    h.width = width_t'($urandom_range(4));
    h.snr = snr_t'(snr);
    h.fill = ($urandom_range(15) == 0);
    h.epoch = epoch;
    return h;
  endfunction

  // Four tiers of 16 trials, each continuing the one below
  function automatic plan_t tier_plan(int tiers, int w, int dmwin, int span_max, int storm_hits,
                                      int storm_batches);
    plan_t p;
    int    dm0;
    p = '0;
    p.clus_w = 8'(w);
    p.clus_dmwin = dm_t'(dmwin);
    p.span_max = 16'(span_max);
    p.storm_hits = 16'(storm_hits);
    p.storm_batches = 8'(storm_batches);
    p.tiers = TIERS_W'(tiers);
    p.ndm = NDM_W'(NDM);
    dm0 = 0;
    for (int k = 0; k < tiers; k++) begin
      p.tier[k].ndm = NDM_W'(NDM);
      p.tier[k].dm0 = DM0_W'(dm0);
      dm0 = (dm0 + NDM) / 2;
    end
    return p;
  endfunction

  // The next sweep on the switch grid carries the toggled epoch
  task automatic new_plan(plan_t p);
    plan_next = p;
    plan_pending = 1;
  endtask

  task automatic send_batch_event(int k, longint j, bit last);
    @(posedge clk);
    batch_valid <= 1'b1;
    batch <= make_batch(k, j, last);
    if (last) model.batch_end(k, time_t'(j), epoch, plan);
    else model.batch_start(k, time_t'(j), count_of(k, j), epoch, plan);
    @(posedge clk);
    batch_valid <= 1'b0;
  endtask

  // Hits of one sweep, upward in DM, at most four per 16-cycle slot
  task automatic send_hits(hit_t hits[$]);
    int k;
    int used;
    k = 0;
    while (k < hits.size()) begin
      used = 0;
      while ((k < hits.size()) && (used < 4) && ((used == 0) || (hits[k].dm == hits[k-1].dm))) begin
        @(posedge clk);
        hit_valid <= 1'b1;
        hit <= hits[k];
        model.hit(hits[k]);
        k++;
        used++;
      end
      @(posedge clk);
      hit_valid <= 1'b0;
      repeat (SLOT - used - 1) @(posedge clk);
    end
  endtask

  // One sweep of tier k, batch j0: its planned hits, sorted by DM then time
  task automatic run_sweep(int k, longint j0);
    hit_t hits[$];
    for (int i = planned.size() - 1; i >= 0; i--) begin
      if ((planned[i].tier == k) && (planned[i].j >= j0) && (planned[i].j < j0 + LANES)) begin
        hits.push_back(make_hit(k, planned[i].j, planned[i].d, planned[i].snr));
        planned.delete(i);
      end
    end
    hits.sort() with ((int'(item.dm) << 8) + int'(time_t'(item.t - time_t'(j0))));
    for (int i = hits.size() - 1; i > 0; i--) begin
      if ((hits[i].dm == hits[i-1].dm) && (hits[i].t == hits[i-1].t)) hits.delete(i);
    end
    send_batch_event(k, j0, 0);
    send_hits(hits);
    repeat (4) @(posedge clk);
    send_batch_event(k, j0, 1);
    repeat ($urandom_range(gap_max, gap_min)) @(posedge clk);
  endtask

  // A tier-0 batch and the tier batches it completes, in ascending tier
  task automatic step();
    if (plan_pending && ((now % ALIGN) == 0)) begin
      plan = plan_next;
      plan_tiers = plan.tiers;
      epoch = !epoch;
      plan_pending = 0;
      for (int i = planned.size() - 1; i >= 0; i--) begin
        if (planned[i].tier >= plan_tiers) planned.delete(i);
      end
    end
    run_sweep(0, now);
    for (int k = 1; k < plan_tiers; k++) begin
      if (((now + LANES) % (LANES << k)) == 0) run_sweep(k, ((now + LANES) >> k) - LANES);
    end
    now += LANES;
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  // Tier time of the batch of tier k that the sweep after this one can still carry
  function automatic longint tier_now(int k, int ahead = 0);
    return ((now + LANES * ahead) >> k);
  endfunction

  task automatic plan_hit(int k, longint j, int d, int snr);
    if (j < (now >> k)) fail($sformatf("hit planned in tier %0d at %0d, already swept", k, j));
    planned.push_back('{tier: k, j: j, d: d, snr: snr});
  endtask

  task automatic reset_unit();
    idle_inputs();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    model.reset();
    clear_counts();
    planned.delete();
    plan_pending = 0;
    plan_tiers = plan.tiers;
    now = START_TIME;
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  task automatic check_quiet(string where);
    repeat (QUIET_CYCLES) @(posedge clk);
    if (n_trig != model.n_triggers) begin
      fail($sformatf("%s: %0d triggers, model %0d", where, n_trig, model.n_triggers));
    end
    if (trig_pending[0] != model.any_unfired()) begin
      fail($sformatf("%s: o_trig_pending %0b, model %0b", where, trig_pending[0], model.any_unfired()));
    end
    if (storm[0] != model.storming) begin
      fail($sformatf("%s: o_storm %0b, model %0b", where, storm[0], model.storming));
    end
    // With the sink free, every record the model has released is out by now
    if ((ready_pct == 100) && (n_ev_fifo_drop == 0) && (got.size() != model.records.size())) begin
      fail($sformatf("%s: %0d records out, model released %0d", where, got.size(),
                     model.records.size()));
    end
  endtask

  task automatic flush();
    int guard;
    guard = 0;
    while ((!model.idle() || (planned.size() > 0)) && (guard < 400)) begin
      step();
      guard++;
    end
    steps(ALIGN / LANES);
    ready_pct = 100;
    guard = 0;
    while ((got.size() + n_ev_fifo_drop < model.records.size()) && (guard < 40000)) begin
      @(posedge clk);
      guard++;
    end
    repeat (100) @(posedge clk);
  endtask

  function automatic bit same_but_overflow(tier_cand_t a, tier_cand_t b);
    a.overflow = 0;
    b.overflow = 0;
    return a == b;
  endfunction

  task automatic compare(string name, int want_records = -1);
    int j;
    bit skipped;
    if (n_ev_fifo_drop == 0) begin
      if (got.size() != model.records.size()) begin
        fail($sformatf("%s: %0d records, model %0d", name, got.size(), model.records.size()));
      end
      for (int i = 0; (i < got.size()) && (i < model.records.size()); i++) begin
        if (got[i] != model.records[i]) begin
          fail($sformatf("%s: record %0d\n  got  %s\n  want %s", name, i, show_tier(got[i]),
                         show_tier(model.records[i])));
          break;
        end
      end
    end else begin
      if (got.size() + n_ev_fifo_drop != model.records.size()) begin
        fail($sformatf("%s: %0d records + %0d dropped, model %0d", name, got.size(), n_ev_fifo_drop,
                       model.records.size()));
      end
      j = 0;
      skipped = 0;
      for (int i = 0; i < got.size(); i++) begin
        while ((j < model.records.size()) && !same_but_overflow(got[i], model.records[j])) begin
          skipped = 1;
          j++;
        end
        if (j >= model.records.size()) begin
          fail($sformatf("%s: record %0d not in the model's order: %s", name, i, show_tier(got[i])));
          break;
        end
        if (got[i].overflow != (model.records[j].overflow || skipped)) begin
          fail($sformatf("%s: record %0d OVERFLOW %0b", name, i, got[i].overflow));
        end
        skipped = 0;
        j++;
      end
    end
    if ((want_records >= 0) && (model.records.size() != want_records)) begin
      fail($sformatf("%s: model made %0d records, the case needs %0d", name, model.records.size(),
                     want_records));
    end
    if (n_trig != model.n_triggers) fail($sformatf("%s: %0d triggers, model %0d", name, n_trig, model.n_triggers));
    if (n_ev_cluster != model.n_clusters) begin
      fail($sformatf("%s: %0d clusters, model %0d", name, n_ev_cluster, model.n_clusters));
    end
    if (n_ev_truncated != model.n_truncated) begin
      fail($sformatf("%s: %0d truncated, model %0d", name, n_ev_truncated, model.n_truncated));
    end
    if (n_ev_queue_drop != model.n_queue_drop) begin
      fail($sformatf("%s: %0d queue drops, model %0d", name, n_ev_queue_drop, model.n_queue_drop));
    end
    if (n_ev_record != got.size()) fail($sformatf("%s: %0d record events", name, n_ev_record));
    if (n_ev_storm != model.n_storms) fail($sformatf("%s: %0d storms, model %0d", name, n_ev_storm, model.n_storms));
    if (n_ev_storm_end != model.n_storm_ends) begin
      fail($sformatf("%s: %0d storm ends, model %0d", name, n_ev_storm_end, model.n_storm_ends));
    end
    if (n_ev_storm_hit != model.n_storm_hits) begin
      fail($sformatf("%s: %0d storm hits, model %0d", name, n_ev_storm_hit, model.n_storm_hits));
    end
    if (n_plan_done != model.n_plan_done) begin
      fail($sformatf("%s: %0d plan switches, model %0d", name, n_plan_done, model.n_plan_done));
    end
    if (trig_pending[0]) fail($sformatf("%s: o_trig_pending high after flush", name));
    $display("tiers %s: %0d records (%0d fifo drops, %0d queue drops), %0d triggers, %0d clusters, %0d storms",
             name, got.size(), n_ev_fifo_drop, n_ev_queue_drop, n_trig, n_ev_cluster, n_ev_storm);
  endtask

  task automatic finish_test(string name, int want_records = -1);
    flush();
    compare(name, want_records);
    reset_unit();
  endtask

  // Records of one tier, for the directed cases
  function automatic int records_of_tier(int k);
    int n;
    n = 0;
    foreach (got[i]) if (!got[i].storm && (got[i].tier == k)) n++;
    return n;
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // A pulse in each tier on its own, far apart in time
  task automatic t_each_tier();
    plan = tier_plan(4, 4, 2, 256, 1000, 2);
    plan_tiers = 4;
    for (int k = 0; k < TIERS; k++) begin
      longint j;
      j = tier_now(k, 2) + 1;
      for (int d = 3; d < 6; d++) begin
        plan_hit(k, j, d, 300 + 10 * d);
        plan_hit(k, j + 1, d, 200 + d);
      end
      steps(40);
      check_quiet($sformatf("each tier %0d", k));
    end
    flush();
    for (int k = 0; k < TIERS; k++) begin
      if (records_of_tier(k) != 1) fail($sformatf("each tier: %0d records of tier %0d", records_of_tier(k), k));
    end
    compare("each tier", TIERS);
    reset_unit();
  endtask

  // A pulse at each tier boundary, seen by both tiers at one time, is one cluster
  task automatic t_boundary();
    plan = tier_plan(4, 4, 2, 256, 1000, 2);
    plan_tiers = 4;
    for (int k = 0; k + 1 < TIERS; k++) begin
      longint tau;
      tau = ((now / ALIGN) + 2) * ALIGN + (2 << (k + 1)) - 1;  // ends a tier-(k+1) sample
      plan_hit(k, tau >> k, NDM - 2, 250);
      plan_hit(k, tau >> k, NDM - 1, 300);
      plan_hit(k + 1, tau >> (k + 1), 0, 280);
      plan_hit(k + 1, tau >> (k + 1), 1, 220);
      steps(48);
      check_quiet($sformatf("boundary %0d", k));
    end
    finish_test("boundary", TIERS - 1);
  endtask

  // Hits of all four tiers at nearly the same time, far apart in DM, so the
  // records leave in ascending time across the tiers
  task automatic t_same_time(bit stalled);
    longint tau;
    plan = tier_plan(4, 3, 1, 256, 1000, 2);
    plan_tiers = 4;
    for (int rep = 0; rep < 3; rep++) begin
      tau = now + 3 * ALIGN + 7 + rep;
      for (int k = TIERS - 1; k >= 0; k--) begin
        plan_hit(k, (tau + k) >> k, 2 + k, 400 - 10 * k);
        plan_hit(k, (tau + k) >> k, 13, 150);
      end
      if (stalled) stall_left = 3000;
      steps(24);
    end
    finish_test(stalled ? "same time, sink stalled" : "same time", 3 * 2 * TIERS);
  endtask

  // A switch to one tier drops tier 3 while it holds an open cluster, which
  // must fire and close at once; four tiers then return
  task automatic t_switch_drop();
    longint j3;
    plan = tier_plan(4, 8, 2, 1024, 1000, 2);
    plan_tiers = 4;
    steps(8);
    while (((now + 2 * LANES) % ALIGN) != 0) step();
    j3 = ((now + 2 * LANES) >> 3) - 1;  // last sample of the tier-3 batch that ends at the switch
    plan_hit(3, j3, 4, 500);
    plan_hit(2, (now >> 2) + 1, 7, 120);
    steps(2);
    new_plan(tier_plan(1, 8, 2, 1024, 1000, 2));
    if (!model.any_unfired()) fail("switch drop: no open cluster before the switch");
    step();
    check_quiet("switch drop, after the first new-epoch batch");
    steps(10);
    // The tier-0 pulse at the switch waits for the first sweep of every added tier
    new_plan(tier_plan(4, 1, 2, 1024, 1000, 2));
    while ((now % ALIGN) != 0) step();
    plan_hit(0, now, 5, 90);
    plan_hit(3, tier_now(3, 8) + 2, 6, 350);
    for (int b = 0; b < 12; b++) begin
      step();
      check_quiet($sformatf("switch drop, four tiers again, batch %0d", b));
    end
    steps(30);
    check_quiet("switch drop, end");
    finish_test("switch drop");
  endtask

  // Tier 1 starts inside tier 0, so hits of both tiers share a time and a
  // position. At equal S/N the tier-0 hit is the best member.
  task automatic t_overlap();
    longint tau;
    plan = tier_plan(4, 4, 2, 256, 1000, 2);
    plan.tier[1].dm0 = DM0_W'(4);
    plan_tiers = 4;
    steps(4);
    tau = ((now / ALIGN) + 1) * ALIGN + 5;
    plan_hit(1, tau >> 1, 1, 300);  // position 10
    plan_hit(0, tau, 10, 300);
    plan_hit(0, tau - 1, 11, 200);
    steps(30);
    check_quiet("overlap");
    flush();
    if ((got.size() != 1) || (got[0].tier != 0) || (got[0].dm != 10) || (got[0].size != 3) ||
        (got[0].dm_lo != 10) || (got[0].dm_hi != 11)) begin
      fail($sformatf("overlap: want one tier-0 record at trial 10, size 3, positions 10 to 11"));
    end
    compare("overlap", 1);
    reset_unit();
  endtask

  // A storm fed by sweeps of every tier
  task automatic t_storm();
    plan = tier_plan(4, 4, 2, 256, 6, 3);
    plan_tiers = 4;
    steps(4);
    for (int s = 0; s < 40; s++) begin
      for (int k = 0; k < TIERS; k++) begin
        for (int d = 0; d < NDM; d += 2) plan_hit(k, tier_now(k) + (s % LANES), d, 60 + d);
      end
      step();
    end
    steps(20);
    check_quiet("storm");
    finish_test("storm");
  endtask

  // Plans off the continuation rule: tier 0 away from trial 0, wide windows,
  // and first trials of the upper tiers drawn freely
  function automatic plan_t wide_plan(int tiers);
    plan_t p;
    p = tier_plan(tiers, $urandom_range(24, 1), $urandom_range(12), $urandom_range(200, 16), 40, 3);
    p.tier[0].dm0 = DM0_W'($urandom_range(120));
    p.dm0 = p.tier[0].dm0;
    for (int k = 1; k < tiers; k++) begin
      if ($urandom_range(1)) p.tier[k].dm0 = DM0_W'((p.tier[k-1].dm0 + NDM) / 2);
      else p.tier[k].dm0 = DM0_W'($urandom_range(80));
    end
    return p;
  endfunction

  function automatic plan_t random_plan(int tiers, bit wide);
    if (wide) return wide_plan(tiers);
    return tier_plan(tiers, $urandom_range(8, 1), $urandom_range(4), $urandom_range(96, 16), 40, 3);
  endfunction

  // Random pulses, noise, plan changes between one and four tiers, and
  // backpressure, on plans of the continuation rule or, with wide set
  // (+TIERS_WIDE only), on wide plans
  task automatic t_random(int batches, int pct, bit wide);
    ready_pct = pct;
    plan = random_plan(4, wide);
    plan_tiers = 4;
    for (int b = 0; b < batches; b++) begin
      for (int k = 0; k < plan_tiers; k++) begin
        if ($urandom_range(5) == 0) begin
          int d0;
          longint j;
          d0 = $urandom_range(NDM - 1);
          j = tier_now(k, $urandom_range(8, 1));
          for (int d = d0; (d < d0 + 3) && (d < NDM); d++) begin
            for (int l = 0; l < 2; l++) plan_hit(k, j + l, d, $urandom_range(400, 50));
          end
        end
        if ($urandom_range(3) == 0) begin
          plan_hit(k, tier_now(k, 1) + $urandom_range(3), $urandom_range(NDM - 1), $urandom_range(60, 40));
        end
      end
      if ($urandom_range(60) == 0) new_plan(random_plan($urandom_range(4, 1), wide));
      step();
    end
    ready_pct = 100;
  endtask

  // A pulse seen by tiers 0 and 2 but not by tier 1, with DMWIN 9, so the
  // tier-2 hit is a friend of the tier-0 members by the friend rule. Run with
  // +TIERS_SKIP only. One cluster would give one record.
  task automatic t_skip_tier();
    longint tau;
    plan = tier_plan(4, 4, 9, 256, 1000, 2);
    plan_tiers = 4;
    steps(4);
    tau = ((now / ALIGN) + 2) * ALIGN + 3;  // first sample of a tier-2 batch
    plan_hit(0, tau, NDM - 2, 250);
    plan_hit(0, tau, NDM - 1, 300);
    plan_hit(2, tau >> 2, 0, 280);  // position 48, within 9 x 4 of position 15
    steps(40);
    check_quiet("skip tier");
    flush();
    compare("skip tier");
    if (got.size() != 1) fail($sformatf("skip tier: %0d records for one pulse", got.size()));
    reset_unit();
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    done = 1'b0;
    errors = 0;
    model = new();
    epoch = 0;
    gap_min = 4;
    gap_max = 40;
    plan = tier_plan(4, 4, 2, 256, 1000, 2);
    idle_inputs();
    rst_n = 1'b0;
    wait (start);
    repeat (5) @(posedge clk);
    reset_unit();
    @(posedge clk);

    // Cases outside the regression, run only by their plusargs
    if ($test$plusargs("TIERS_SKIP")) begin
      t_skip_tier();
    end else if ($test$plusargs("TIERS_WIDE")) begin
      for (int r = 0; r < 6; r++) begin
        t_random(300, (r % 2) ? 50 : 100, 1'b1);
        finish_test($sformatf("random wide %0d", r));
      end
    end else begin
      t_each_tier();
      t_boundary();
      t_same_time(0);
      t_same_time(1);
      t_switch_drop();
      t_overlap();
      t_storm();
      for (int r = 0; r < 3; r++) begin
        t_random(200, (r == 2) ? 40 : 95, 1'b0);
        finish_test($sformatf("random %0d", r));
      end
    end

    done = 1'b1;
  end

endmodule
