// Four-beam cases of the clusterer, one reference model per beam.
module clus_beams_bench
  import igz_pkg::*;
  import clus_ref_pkg::*;
(
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int BEAMS = 4;
  localparam int SLOT = 16;  // cycles per DM in a sweep
  localparam int NDM = 32;  // trials per beam in the four-beam test build
  localparam longint COUNT_BASE = 48'h0567_0000_0000;

  // ==========================================================================
  // DUT AND SINK
  // ==========================================================================
  logic                  rst_n;
  logic                  hit_valid;
  hit_t                  hit;
  logic                  batch_valid;
  batch_ev_t             batch;
  plan_t                 plan;
  logic                  cand_tvalid;
  logic                  cand_tready;
  logic      [     63:0] cand_tdata;
  logic                  cand_tlast;
  logic      [BEAMS-1:0] trig;
  logic      [BEAMS-1:0] trig_pending;
  logic                  plan_done;
  logic      [BEAMS-1:0] storm;
  clus_ev_t  [BEAMS-1:0] ev;

  igz_clus #(
      .BEAMS(BEAMS)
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

  // Sink with random backpressure, held off while sink_hold is set
  int ready_pct;
  bit sink_hold;

  initial begin
    cand_tready = 1'b0;
    ready_pct   = 100;
    sink_hold   = 0;
  end

  always @(posedge clk) begin
    cand_tready <= !sink_hold && ($urandom_range(99) < ready_pct);
  end

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  clus_ref ref_model[BEAMS];
  cand_t got[BEAMS][$];
  int beam_order[$];  // beam of every record received
  int n_trig[BEAMS];
  int n_ev_cluster[BEAMS];
  int n_ev_trigger[BEAMS];
  int n_ev_record[BEAMS];
  int n_ev_truncated[BEAMS];
  int n_ev_queue_drop[BEAMS];
  int n_ev_fifo_drop[BEAMS];
  int n_ev_storm[BEAMS];
  int n_ev_storm_hit[BEAMS];
  int n_ev_storm_start[BEAMS];
  int n_ev_storm_end[BEAMS];
  int n_ev_cand_avail[BEAMS];
  int n_plan_done;
  int n_trig_together;  // cycles with pulses of two or more beams
  logic [63:0] beat0;
  bit have_beat0;
  logic [BEAMS-1:0] trig_prev;
  bit rst_prev = 1;

  task automatic fail(input string msg);
    errors++;
    $error("beams: %s", msg);
  endtask

  function automatic void clear_counts();
    for (int b = 0; b < BEAMS; b++) begin
      got[b].delete();
      n_trig[b] = 0;
      n_ev_cluster[b] = 0;
      n_ev_trigger[b] = 0;
      n_ev_record[b] = 0;
      n_ev_truncated[b] = 0;
      n_ev_queue_drop[b] = 0;
      n_ev_fifo_drop[b] = 0;
      n_ev_storm[b] = 0;
      n_ev_storm_hit[b] = 0;
      n_ev_storm_start[b] = 0;
      n_ev_storm_end[b] = 0;
      n_ev_cand_avail[b] = 0;
    end
    beam_order.delete();
    n_plan_done = 0;
    n_trig_together = 0;
    have_beat0 = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (cand_tvalid && cand_tready) begin
        if (!have_beat0) begin
          if (cand_tlast) fail("tlast on beat 0");
          if (cand_tdata[63] != 0) fail("beat 0 bit 63 set");
          beat0 <= cand_tdata;
          have_beat0 <= 1;
        end else begin
          cand_t c;
          if (!cand_tlast) fail("no tlast on beat 1");
          if ((cand_tdata[39:37] != 0) || (cand_tdata[63:60] != 0)) begin
            fail("beat 1 reserved bits set");
          end
          c = decode(beat0, cand_tdata);
          got[c.beam].push_back(c);
          beam_order.push_back(c.beam);
          have_beat0 <= 0;
        end
      end
      if ($countones(trig) > 1) n_trig_together++;
      for (int b = 0; b < BEAMS; b++) begin
        if (trig[b]) n_trig[b]++;
        if (trig[b] && trig_prev[b]) fail($sformatf("o_trig[%0d] high two cycles in a row", b));
        n_ev_cluster[b] += ev[b].cluster;
        n_ev_trigger[b] += ev[b].trigger;
        n_ev_record[b] += ev[b].record;
        n_ev_truncated[b] += ev[b].truncated;
        n_ev_queue_drop[b] += ev[b].queue_drop;
        n_ev_fifo_drop[b] += ev[b].fifo_drop;
        n_ev_storm[b] += ev[b].storm;
        n_ev_storm_hit[b] += ev[b].storm_hit;
        n_ev_storm_start[b] += ev[b].storm_start;
        n_ev_storm_end[b] += ev[b].storm_end;
        n_ev_cand_avail[b] += ev[b].cand_avail;
      end
      trig_prev <= trig;
      n_plan_done += plan_done;
    end else begin
      trig_prev <= '0;
      if (!rst_prev && (cand_tvalid || (trig != '0) || (ev != '0))) fail("output active in reset");
    end
    rst_prev <= rst_n;
  end

  // ==========================================================================
  // DRIVER
  // ==========================================================================
  bit    epoch;
  time_t next_t                                                                     [BEAMS];
  int    gap_min;
  int    gap_max;
  bit    plan_loaded;  // the unit's plan switch, tracked from the batch events sent
  bit    plan_epoch;
  int    want_plan_done;

  task automatic idle_inputs();
    hit_valid <= 1'b0;
    batch_valid <= 1'b0;
    hit <= '0;
    batch <= '0;
  endtask

  function automatic count_t count_of(int beam, time_t t);
    return COUNT_BASE + (count_t'(beam) << 40) + count_t'(t);
  endfunction

  function automatic batch_ev_t make_batch(int beam, time_t t, bit last);
    batch_ev_t b;
    b = '0;
    b.last = last;
    b.tags.beam = beam_t'(beam);
    b.tags.t = t;
    for (int k = 0; k < LANES; k++) begin
      b.tags.count[k] = count_of(beam, t + time_t'(k));
    end
    b.tags.epoch = epoch;
    return b;
  endfunction

  task automatic send_batch_event(int beam, time_t t, bit last);
    @(posedge clk);
    batch_valid <= 1'b1;
    batch <= make_batch(beam, t, last);
    // The limits are shared, so every beam's model switches here, also a beam
    // that sent nothing in the last epoch and would not see the bit change
    if (!plan_loaded || (plan_epoch != epoch)) begin
      plan_loaded = 1;
      plan_epoch  = epoch;
      want_plan_done++;
      for (int b = 0; b < BEAMS; b++) begin
        ref_model[b].loaded = 0;
        ref_model[b].plan_check(epoch, plan);
      end
    end
    if (last) ref_model[beam].batch_end(t, epoch, plan);
    else ref_model[beam].batch_start(t, count_of(beam, t), epoch, plan);
    @(posedge clk);
    batch_valid <= 1'b0;
  endtask

  function automatic hit_t make_hit(int beam, time_t t, int dm, int snr);
    hit_t h;
    h.beam = beam_t'(beam);
    h.t = t;
    h.count = count_of(beam, t);
    h.dm = dm_t'(dm);
    h.width = width_t'($urandom_range(4));
    h.snr = snr_t'(snr);
    h.fill = ($urandom_range(15) == 0);
    h.epoch = epoch;
    return h;
  endfunction

  // Every four-beam sweep runs upward: DMs ascending, lanes in time order
  function automatic void sweep_up(ref hit_t hits[$]);
    hit_t sorted[$];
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
    hits = sorted;
  endfunction

  // One sweep of one beam: hits grouped by DM, at most four per 16-cycle slot
  task automatic run_sweep(int beam, hit_t hits[$], int idle_slots = 0);
    time_t t;
    int    k;
    int    slot_used;
    t = next_t[beam];
    sweep_up(hits);
    send_batch_event(beam, t, 0);
    k = 0;
    while (k < hits.size()) begin
      slot_used = 0;
      while ((k < hits.size()) && (slot_used < 4) &&
             ((slot_used == 0) || (hits[k].dm == hits[k-1].dm))) begin
        @(posedge clk);
        hit_valid <= 1'b1;
        hit <= hits[k];
        ref_model[beam].hit(hits[k]);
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
    send_batch_event(beam, t, 1);
    next_t[beam] = t + time_t'(LANES);
    repeat ($urandom_range(gap_max, gap_min)) @(posedge clk);
  endtask

  // One sweep of each beam in a random order, skipping a beam now and then
  task automatic run_round(ref hit_t hits[BEAMS][$], input bit skip = 0, input int idle_slots = 0);
    int order[$];
    for (int b = 0; b < BEAMS; b++) order.push_back(b);
    order.shuffle();
    foreach (order[i]) begin
      if (skip && (hits[order[i]].size() == 0) && ($urandom_range(5) == 0)) continue;
      run_sweep(order[i], hits[order[i]], idle_slots);
    end
  endtask

  task automatic set_plan(int w, int dmwin, int span_max, int storm_hits, int storm_batches);
    plan = '0;
    plan.clus_w = 8'(w);
    plan.clus_dmwin = dm_t'(dmwin);
    plan.span_max = 16'(span_max);
    plan.storm_hits = 16'(storm_hits);
    plan.storm_batches = 8'(storm_batches);
  endtask

  // A new plan takes effect with the next sweep of any beam, which carries the toggled epoch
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
    for (int b = 0; b < BEAMS; b++) ref_model[b].reset();
    plan_loaded = 0;
    want_plan_done = 0;
    clear_counts();
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  function automatic bit models_idle();
    for (int b = 0; b < BEAMS; b++) if (!ref_model[b].idle()) return 0;
    return 1;
  endfunction

  function automatic int records_seen();
    int n;
    n = 0;
    for (int b = 0; b < BEAMS; b++) n += got[b].size() + n_ev_fifo_drop[b];
    return n;
  endfunction

  function automatic int records_made();
    int n;
    n = 0;
    for (int b = 0; b < BEAMS; b++) n += ref_model[b].records.size();
    return n;
  endfunction

  // Empty sweeps of every beam until the models hold nothing
  task automatic settle_models();
    hit_t none  [BEAMS][$];
    int   guard;
    guard = 0;
    while (!models_idle() && (guard < 400)) begin
      run_round(none);
      guard++;
    end
    run_round(none);
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((records_seen() < records_made()) && (guard < 40000)) begin
      @(posedge clk);
      guard++;
    end
    repeat (100) @(posedge clk);
  endtask

  // Batch ends of four beams can queue in the unit, so this waits longer than
  // the single-beam bench
  task automatic check_quiet(string where);
    repeat (400) @(posedge clk);
    for (int b = 0; b < BEAMS; b++) begin
      if (n_trig[b] != ref_model[b].n_triggers) begin
        fail($sformatf(
             "%s: beam %0d %0d triggers, model %0d", where, b, n_trig[b], ref_model[b].n_triggers));
      end
      if (trig_pending[b] != ref_model[b].any_unfired()) begin
        fail($sformatf(
             "%s: o_trig_pending[%0d] %0b, model %0b",
             where,
             b,
             trig_pending[b],
             ref_model[b].any_unfired()
             ));
      end
      if (storm[b] != ref_model[b].storming) begin
        fail($sformatf("%s: o_storm[%0d] %0b, model %0b", where, b, storm[b], ref_model[b].storming
             ));
      end
    end
  endtask

  // Records of one beam against its model, as the single-beam bench does
  task automatic compare_beam(string name, int b);
    int fifo_drops;
    int j;
    bit skipped;
    bit skipped_overflow;
    cand_t want;
    clus_ref m;
    m = ref_model[b];
    fifo_drops = n_ev_fifo_drop[b];

    if (fifo_drops == 0) begin
      if (got[b].size() != m.records.size()) begin
        fail($sformatf(
             "%s: beam %0d %0d records, model %0d", name, b, got[b].size(), m.records.size()));
      end
      for (int i = 0; (i < got[b].size()) && (i < m.records.size()); i++) begin
        want = from_model(m.records[i]);
        if (got[b][i] != want) begin
          fail($sformatf(
               "%s: beam %0d record %0d\n  got  %s\n  want %s",
               name,
               b,
               i,
               show(
                   got[b][i]
               ),
               show(
                   want
               )
               ));
          break;
        end
      end
    end else begin
      if (got[b].size() + fifo_drops != m.records.size()) begin
        fail($sformatf(
             "%s: beam %0d %0d records + %0d dropped, model %0d",
             name,
             b,
             got[b].size(),
             fifo_drops,
             m.records.size()
             ));
      end
      j = 0;
      skipped = 0;
      skipped_overflow = 0;
      for (int i = 0; i < got[b].size(); i++) begin
        while ((j < m.records.size()) && !same_but_overflow(
            got[b][i], from_model(m.records[j])
        )) begin
          skipped = 1;
          skipped_overflow |= m.records[j].flags.overflow;
          j++;
        end
        if (j >= m.records.size()) begin
          fail($sformatf(
               "%s: beam %0d record %0d not in the model's order: %s", name, b, i, show(got[b][i])
               ));
          break;
        end
        want = from_model(m.records[j]);
        if (got[b][i].overflow != (want.overflow || skipped || skipped_overflow)) begin
          fail($sformatf(
               "%s: beam %0d record %0d OVERFLOW %0b, expected %0b",
               name,
               b,
               i,
               got[b][i].overflow,
               want.overflow || skipped || skipped_overflow
               ));
        end
        skipped = 0;
        skipped_overflow = 0;
        j++;
      end
    end

    if (n_trig[b] != m.n_triggers) begin
      fail($sformatf("%s: beam %0d %0d triggers, model %0d", name, b, n_trig[b], m.n_triggers));
    end
    if (n_ev_trigger[b] != n_trig[b]) begin
      fail($sformatf("%s: beam %0d trigger events %0d", name, b, n_ev_trigger[b]));
    end
    if (n_ev_cluster[b] != m.n_clusters) begin
      fail($sformatf("%s: beam %0d %0d clusters, model %0d", name, b, n_ev_cluster[b], m.n_clusters
           ));
    end
    if (n_ev_truncated[b] != m.n_truncated) begin
      fail($sformatf(
           "%s: beam %0d %0d truncated, model %0d", name, b, n_ev_truncated[b], m.n_truncated));
    end
    if (n_ev_queue_drop[b] != m.n_queue_drop) begin
      fail($sformatf(
           "%s: beam %0d %0d queue drops, model %0d", name, b, n_ev_queue_drop[b], m.n_queue_drop));
    end
    if (n_ev_record[b] != got[b].size()) begin
      fail($sformatf(
           "%s: beam %0d %0d record events, %0d received", name, b, n_ev_record[b], got[b].size()));
    end
    if (n_ev_cand_avail[b] != n_ev_record[b]) begin
      fail($sformatf("%s: beam %0d cand_avail events", name, b));
    end
    if ((n_ev_storm[b] != m.n_storms) || (n_ev_storm_start[b] != m.n_storms)) begin
      fail($sformatf("%s: beam %0d %0d storms, model %0d", name, b, n_ev_storm[b], m.n_storms));
    end
    if (n_ev_storm_end[b] != m.n_storm_ends) begin
      fail($sformatf(
           "%s: beam %0d %0d storm ends, model %0d", name, b, n_ev_storm_end[b], m.n_storm_ends));
    end
    if (n_ev_storm_hit[b] != m.n_storm_hits) begin
      fail($sformatf(
           "%s: beam %0d %0d storm hits, model %0d", name, b, n_ev_storm_hit[b], m.n_storm_hits));
    end
    if (trig_pending[b]) fail($sformatf("%s: o_trig_pending[%0d] high after flush", name, b));
    $display("%s beam %0d: %0d records (%0d fifo drops, %0d queue drops), %0d triggers, %0d storms",
             name, b, got[b].size(), fifo_drops, n_ev_queue_drop[b], n_trig[b], n_ev_storm[b]);
  endtask

  task automatic compare(string name);
    for (int b = 0; b < BEAMS; b++) compare_beam(name, b);
    if (n_plan_done != want_plan_done) begin
      fail($sformatf("%s: %0d plan switches, expected %0d", name, n_plan_done, want_plan_done));
    end
  endtask

  task automatic finish_test(string name);
    settle_models();
    ready_pct = 100;
    sink_hold = 0;
    drain();
    compare(name);
    do_reset();
  endtask

  // Each record after the second goes to the next beam, cyclically, that still
  // has records to send (the first two leave the FIFOs before the sink stalls)
  task automatic check_round_robin(string name);
    int left [BEAMS];
    int next;
    for (int b = 0; b < BEAMS; b++) left[b] = 0;
    foreach (beam_order[i]) left[beam_order[i]]++;
    for (int i = 0; i + 1 < beam_order.size(); i++) begin
      left[beam_order[i]]--;
      if (i == 0) continue;
      next = beam_order[i];
      for (int step = 1; step <= BEAMS; step++) begin
        next = (beam_order[i] + step) % BEAMS;
        if (left[next] > 0) break;
      end
      if (beam_order[i+1] != next) begin
        fail($sformatf(
             "%s: record %0d from beam %0d after beam %0d, round-robin gives %0d",
             name,
             i + 1,
             beam_order[i+1],
             beam_order[i],
             next
             ));
        break;
      end
    end
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // Pulses in every beam, beams 0 and 1 with the same times and DMs
  task automatic t_interleaved();
    hit_t hits[BEAMS][$];
    new_plan(8, 4, 64, 1000, 2);
    for (int r = 0; r < 10; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if ((r == 1) || (r == 5)) begin
          for (int d = 10; d < 14; d++) hits[b].push_back(make_hit(b, next_t[b] + 1, d, 500 + d));
        end
        if ((r % (b + 2)) == 1) begin
          for (int l = 0; l < 4; l++) begin
            hits[b].push_back(make_hit(b, next_t[b] + l, 20 + 2 * b + l, 300 + 10 * b));
          end
        end
        if ((b == 3) && (r == 3)) hits[b].push_back(make_hit(b, next_t[b] + 2, NDM - 1, 900));
      end
      run_round(hits);
      check_quiet($sformatf("interleaved round %0d", r));
    end
    finish_test("beams interleaved");
  endtask

  // Beam 3 sends nothing for a whole plan, and the next plan brings the epoch
  // bit back to the value beam 3 last saw. The unit's limits are shared, so
  // beam 3 must still use the newest plan (DMWIN 0 keeps its hits apart).
  task automatic t_plan_skip();
    hit_t hits[$];
    new_plan(8, 4, 64, 1000, 2);
    for (int b = 0; b < BEAMS; b++) begin
      hits.delete();
      hits.push_back(make_hit(b, next_t[b] + 1, 10, 300));
      run_sweep(b, hits);
    end
    new_plan(2, 2, 64, 1000, 2);
    for (int b = 0; b < BEAMS - 1; b++) begin
      hits.delete();
      run_sweep(b, hits);
    end
    new_plan(4, 0, 64, 1000, 2);
    for (int b = BEAMS - 1; b >= 0; b--) begin
      hits.delete();
      hits.push_back(make_hit(b, next_t[b] + 2, 20, 200));
      hits.push_back(make_hit(b, next_t[b] + 2, 22, 210));
      run_sweep(b, hits);
    end
    check_quiet("plan skip");
    finish_test("beams plan skip");
  endtask

  // A storm in beam 2 while the others carry pulses
  task automatic t_storm_one_beam();
    hit_t hits[BEAMS][$];
    int saved_min;
    int saved_max;
    saved_min = gap_min;
    saved_max = gap_max;
    gap_min   = 0;
    gap_max   = 2;
    new_plan(4, 2, 64, 60, 2);
    for (int r = 0; r < 8; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if ((b == 2) && (r < 5)) begin
          for (int d = 0; d < NDM; d++) begin
            for (int l = 0; l < 4; l++) hits[b].push_back(make_hit(b, next_t[b] + l, d, 100 + d));
          end
        end else if ((b != 2) && ((r + b) % 3 == 0)) begin
          hits[b].push_back(make_hit(b, next_t[b] + 1, 3 + 5 * b, 400));
          hits[b].push_back(make_hit(b, next_t[b] + 2, 4 + 5 * b, 420));
        end
      end
      run_round(hits);
      check_quiet($sformatf("storm round %0d", r));
    end
    gap_min = saved_min;
    gap_max = saved_max;
    finish_test("beams storm");
  endtask

  // Beam 0 floods just under the storm limit while the sink is stalled. Its
  // FIFO fills and drops, and the other beams keep every record.
  task automatic t_stall_flood();
    hit_t hits[BEAMS][$];
    new_plan(1, 0, 64, 12, 2);
    sink_hold = 1;
    for (int r = 0; r < 8; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if (b == 0) begin
          for (int d = 0; d < 10; d++) begin
            hits[b].push_back(make_hit(b, next_t[b] + (d % 4), 3 * d + (r % 2), 100 + d));
          end
        end else if ((r + b) % 2 == 0) begin
          hits[b].push_back(make_hit(b, next_t[b] + b, 7 * b, 200 + r));
        end
      end
      run_round(hits);
    end
    settle_models();
    repeat (500) @(posedge clk);
    sink_hold = 0;
    drain();
    for (int b = 1; b < BEAMS; b++) begin
      if (n_ev_fifo_drop[b] != 0) fail($sformatf("stall flood: beam %0d dropped records", b));
    end
    if (n_ev_fifo_drop[0] == 0) fail("stall flood: beam 0 never filled its FIFO");
    check_round_robin("stall flood");
    // Beam 0's next record carries OVERFLOW, whichever beam sends first
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        hits[b].push_back(make_hit(b, next_t[b] + 1, 5 + b, 250));
      end
      run_round(hits);
    end
    finish_test("beams stall flood");
  endtask

  // Every beam holds records behind a stalled sink, then they leave round-robin
  task automatic t_round_robin();
    hit_t hits[BEAMS][$];
    new_plan(1, 0, 64, 1000, 2);
    sink_hold = 1;
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        for (int d = 0; d < 2 + b; d++) hits[b].push_back(make_hit(b, next_t[b] + 1, 4 * d, 150));
      end
      run_round(hits);
    end
    settle_models();
    sink_hold = 0;
    drain();
    check_round_robin("round robin");
    finish_test("beams round robin");
  endtask

  // Sixteen clusters of lanes 0 and 3 fire in each beam at an empty sweep but
  // stay open, so the batch ends come close together and the pulses of
  // several beams overlap
  task automatic t_trigger_burst();
    hit_t hits[BEAMS][$];
    int saved_min;
    int saved_max;
    saved_min = gap_min;
    saved_max = gap_max;
    new_plan(5, 0, 64, 1000, 2);
    for (int b = 0; b < BEAMS; b++) begin
      hits[b].delete();
      for (int d = 0; d < 16; d++) begin
        hits[b].push_back(make_hit(b, next_t[b], 2 * d, 100 + d));
        hits[b].push_back(make_hit(b, next_t[b] + 3, 2 * d, 110 + d));
      end
    end
    run_round(hits);
    gap_min = 0;
    gap_max = 0;
    for (int b = 0; b < BEAMS; b++) hits[b].delete();
    run_round(hits);
    check_quiet("trigger burst fire");
    run_round(hits);
    gap_min = saved_min;
    gap_max = saved_max;
    check_quiet("trigger burst");
    if (n_trig_together == 0) fail("trigger burst: no cycle with pulses of two beams");
    finish_test("beams trigger burst");
  endtask

  // Random sweeps of four beams with plan changes, storms and backpressure
  task automatic t_random(int rounds, int pct);
    hit_t hits[BEAMS][$];
    ready_pct = pct;
    new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(60, 20),
             $urandom_range(3, 1));
    for (int r = 0; r < rounds; r++) begin
      if ($urandom_range(25) == 0) begin
        new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(
                 60, 20), $urandom_range(3, 1));
      end
      for (int b = 0; b < BEAMS; b++) begin
        int n_pulse;
        int noise;
        hits[b].delete();
        n_pulse = $urandom_range(2);
        noise   = $urandom_range(4);
        if ($urandom_range(30) == 0) noise = $urandom_range(100, 30);
        for (int p = 0; p < n_pulse; p++) begin
          int d0;
          int dw;
          d0 = $urandom_range(NDM - 1);
          dw = $urandom_range(5);
          for (int d = d0; (d < d0 + dw) && (d < NDM); d++) begin
            for (int l = 0; l < 4; l++) begin
              if ($urandom_range(2) == 0) begin
                hits[b].push_back(make_hit(b, next_t[b] + l, d, $urandom_range(400, 50)));
              end
            end
          end
        end
        for (int n = 0; n < noise; n++) begin
          hits[b].push_back(
              make_hit(
              b, next_t[b] + $urandom_range(3), $urandom_range(NDM - 1), $urandom_range(60, 40)));
        end
      end
      // Now and then the sink stalls for a few rounds
      if (!sink_hold && ($urandom_range(30) == 0)) sink_hold = 1;
      else if (sink_hold && ($urandom_range(4) == 0)) sink_hold = 0;
      run_round(hits, 1, 2);
      if (r % 10 == 9) check_quiet($sformatf("beams random round %0d", r));
    end
    sink_hold = 0;
  endtask

  // Reset with clusters open and records queued in parked beams, then a clean
  // run that must see none of them
  task automatic t_reset_mid();
    hit_t hits[BEAMS][$];
    new_plan(6, 3, 40, 1000, 2);
    ready_pct = 20;
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        for (int d = 0; d < 5; d++) hits[b].push_back(make_hit(b, next_t[b] + (d % 4), 6 * d, 90));
      end
      run_round(hits);
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int b = 0; b < BEAMS; b++) ref_model[b].reset();
    plan_loaded = 0;
    want_plan_done = 0;
    clear_counts();
    ready_pct = 100;
    rst_n <= 1'b1;
    @(posedge clk);
    epoch = !epoch;
    for (int r = 0; r < 4; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if ((r + b) % 2 == 0) hits[b].push_back(make_hit(b, next_t[b] + 2, 3 * b + r, 120));
      end
      run_round(hits);
      check_quiet($sformatf("reset round %0d", r));
    end
    finish_test("beams reset");
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    done = 0;
    errors = 0;
    epoch = 0;
    plan_loaded = 0;
    want_plan_done = 0;
    for (int b = 0; b < BEAMS; b++) ref_model[b] = new(b);
    // Beams 0 and 1 share their times, and beam 0 crosses the time wrap
    next_t[0] = 32'hFFFF_FF00;
    next_t[1] = 32'hFFFF_FF00;
    next_t[2] = 32'h1000_0000;
    next_t[3] = 32'h7FFF_FFF0;
    gap_min   = 8;
    gap_max   = 60;
    set_plan(8, 4, 64, 1000, 2);
    idle_inputs();
    rst_n = 1'b0;
    clear_counts();
    wait (start);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    t_interleaved();
    t_plan_skip();
    t_storm_one_beam();
    t_stall_flood();
    t_round_robin();
    t_trigger_burst();
    t_reset_mid();
    for (int r = 0; r < 3; r++) begin
      t_random(120, (r == 2) ? 30 : 90);
      finish_test($sformatf("beams random %0d", r));
    end
    done = 1;
  end

endmodule
