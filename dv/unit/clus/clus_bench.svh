localparam int SLOT = 16;  // cycles per DM in a sweep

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

// Sink with random backpressure. A stall window (stall_left) or a hold
// (sink_hold) keeps ready low without drawing a random number.
int     ready_pct;
longint stall_left;
bit     sink_hold;

initial begin
  cand_tready = 1'b0;
  ready_pct   = 100;
  stall_left  = 0;
  sink_hold   = 0;
end

always @(posedge clk) begin
  if (stall_left > 0) begin
    cand_tready <= 1'b0;
    stall_left--;
  end else begin
    cand_tready <= !sink_hold && ($urandom_range(99) < ready_pct);
  end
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
bit rst_prev = 1;  // outputs are checked from the second reset cycle on

task automatic fail(input string msg);
  errors++;
  $error("%s%s", FAIL_PREFIX, msg);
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

// Beat 0 carries the beam in bits 62:61 only with more than one beam
localparam int BEAT0_RESERVED_LOW = (BEAMS > 1) ? 63 : 61;

always @(posedge clk) begin
  if (rst_n) begin
    if (cand_tvalid && cand_tready) begin
      if (!have_beat0) begin
        if (cand_tlast) fail("tlast on beat 0");
        if (cand_tdata[63:BEAT0_RESERVED_LOW] != 0) fail("beat 0 reserved bits set");
        beat0 <= cand_tdata;
        have_beat0 <= 1;
      end else begin
        cand_t c;
        if (!cand_tlast) fail("no tlast on beat 1");
        if ((cand_tdata[39:37] != 0) || (cand_tdata[63:60] != 0)) begin
          fail("beat 1 reserved bits set");
        end
        c = decode(beat0, cand_tdata);
        got[int'(c.beam)%BEAMS].push_back(c);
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
bit epoch;
int gap_min;
int gap_max;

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
      if ((hits[i].dm < sorted[j].dm) || ((hits[i].dm == sorted[j].dm) && is_before(hits[i].t, sorted[j].t))) begin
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

// Hits of one sweep grouped by DM, at most four per 16-cycle slot, back to back
task automatic send_hits(int beam, hit_t hits[$], int idle_slots);
  int k;
  int slot_used;
  k = 0;
  while (k < hits.size()) begin
    slot_used = 0;
    while ((k < hits.size()) && (slot_used < 4) && ((slot_used == 0) || (hits[k].dm == hits[k-1].dm))) begin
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
endtask

// Random hits of one sweep: a few pulses over neighbouring DMs and lanes, and
// noise hits, now and then a burst of them
typedef hit_t hit_queue_t[$];

function automatic hit_queue_t random_hits(int beam, time_t t, int ndm);
  hit_t hits[$];
  int   n_pulse;
  int   noise;
  n_pulse = $urandom_range(RANDOM_PULSES);
  noise   = $urandom_range(RANDOM_NOISE);
  if ($urandom_range(RANDOM_BURST_ODDS) == 0) noise = $urandom_range(RANDOM_BURST_MAX, RANDOM_BURST_MIN);
  for (int p = 0; p < n_pulse; p++) begin
    int d0;
    int dw;
    d0 = $urandom_range(ndm - 1);
    dw = $urandom_range(RANDOM_PULSE_DMS);
    for (int d = d0; (d < d0 + dw) && (d < ndm); d++) begin
      for (int l = 0; l < 4; l++) begin
        if ($urandom_range(2) == 0) begin
          hits.push_back(make_hit(beam, t + time_t'(l), d, $urandom_range(400, 50)));
        end
      end
    end
  end
  for (int n = 0; n < noise; n++) begin
    hits.push_back(make_hit(beam, t + time_t'($urandom_range(3)), $urandom_range(ndm - 1), $urandom_range(60, 40)));
  end
  return hits;
endfunction

task automatic set_plan(int w, int dmwin, int span_max, int storm_hits, int storm_batches);
  plan = '0;
  plan.clus_w = 8'(w);
  plan.clus_dmwin = dm_t'(dmwin);
  plan.span_max = 16'(span_max);
  plan.storm_hits = 16'(storm_hits);
  plan.storm_batches = 8'(storm_batches);
endtask

// A new plan takes effect with the next batch of any beam, which carries the toggled epoch
task automatic new_plan(int w, int dmwin, int span_max, int storm_hits, int storm_batches);
  repeat (80) @(posedge clk);
  set_plan(w, dmwin, span_max, storm_hits, storm_batches);
  epoch = !epoch;
endtask

task automatic reset_unit();
  idle_inputs();
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  for (int b = 0; b < BEAMS; b++) ref_model[b].reset();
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

// Wait for the stream to deliver or drop every record of the models
task automatic drain(int guard_max);
  int guard;
  guard = 0;
  while ((records_seen() < records_made()) && (guard < guard_max)) begin
    @(posedge clk);
    guard++;
  end
  repeat (100) @(posedge clk);
endtask

// Quiet point after a batch end: triggers, pending and storm must match by now
task automatic check_quiet(string where);
  repeat (QUIET_CYCLES) @(posedge clk);
  for (int b = 0; b < BEAMS; b++) begin
    if (n_trig[b] != ref_model[b].n_triggers) begin
      fail($sformatf("%s: beam %0d %0d triggers, model %0d", where, b, n_trig[b], ref_model[b].n_triggers));
    end
    if (trig_pending[b] != ref_model[b].any_unfired()) begin
      fail($sformatf("%s: o_trig_pending[%0d] %0b, model %0b", where, b, trig_pending[b],
                     ref_model[b].any_unfired()));
    end
    if (storm[b] != ref_model[b].storming) begin
      fail($sformatf("%s: o_storm[%0d] %0b, model %0b", where, b, storm[b], ref_model[b].storming));
    end
  end
endtask

// Records and events of one beam against its model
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
      fail($sformatf("%s: beam %0d %0d records, model %0d", name, b, got[b].size(), m.records.size()));
    end
    for (int i = 0; (i < got[b].size()) && (i < m.records.size()); i++) begin
      want = from_model(m.records[i]);
      if (got[b][i] != want) begin
        fail($sformatf("%s: beam %0d record %0d\n  got  %s\n  want %s", name, b, i, show(got[b][i]),
                       show(want)));
        break;
      end
    end
  end else begin
    // Received records are the model's with exactly fifo_drops missing
    if (got[b].size() + fifo_drops != m.records.size()) begin
      fail($sformatf("%s: beam %0d %0d records + %0d dropped, model %0d", name, b, got[b].size(), fifo_drops,
                     m.records.size()));
    end
    j = 0;
    skipped = 0;
    skipped_overflow = 0;
    for (int i = 0; i < got[b].size(); i++) begin
      while ((j < m.records.size()) && !same_but_overflow(got[b][i], from_model(m.records[j]))) begin
        skipped = 1;
        skipped_overflow |= m.records[j].flags.overflow;
        j++;
      end
      if (j >= m.records.size()) begin
        fail($sformatf("%s: beam %0d record %0d not in the model's order: %s", name, b, i, show(got[b][i])));
        break;
      end
      want = from_model(m.records[j]);
      if (got[b][i].overflow != (want.overflow || skipped || skipped_overflow)) begin
        fail($sformatf("%s: beam %0d record %0d OVERFLOW %0b, expected %0b", name, b, i, got[b][i].overflow,
                       want.overflow || skipped || skipped_overflow));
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
    fail($sformatf("%s: beam %0d %0d clusters, model %0d", name, b, n_ev_cluster[b], m.n_clusters));
  end
  if (n_ev_truncated[b] != m.n_truncated) begin
    fail($sformatf("%s: beam %0d %0d truncated, model %0d", name, b, n_ev_truncated[b], m.n_truncated));
  end
  if (n_ev_queue_drop[b] != m.n_queue_drop) begin
    fail($sformatf("%s: beam %0d %0d queue drops, model %0d", name, b, n_ev_queue_drop[b], m.n_queue_drop));
  end
  if (n_ev_record[b] != got[b].size()) begin
    fail($sformatf("%s: beam %0d %0d record events, %0d received", name, b, n_ev_record[b], got[b].size()));
  end
  if (n_ev_cand_avail[b] != n_ev_record[b]) begin
    fail($sformatf("%s: beam %0d cand_avail events", name, b));
  end
  if ((n_ev_storm[b] != m.n_storms) || (n_ev_storm_start[b] != m.n_storms)) begin
    fail($sformatf("%s: beam %0d %0d storms, model %0d", name, b, n_ev_storm[b], m.n_storms));
  end
  if (n_ev_storm_end[b] != m.n_storm_ends) begin
    fail($sformatf("%s: beam %0d %0d storm ends, model %0d", name, b, n_ev_storm_end[b], m.n_storm_ends));
  end
  if (n_ev_storm_hit[b] != m.n_storm_hits) begin
    fail($sformatf("%s: beam %0d %0d storm hits, model %0d", name, b, n_ev_storm_hit[b], m.n_storm_hits));
  end
  if (trig_pending[b]) fail($sformatf("%s: o_trig_pending[%0d] high after flush", name, b));
  if (BEAMS == 1) begin
    $display("%s: %0d records (%0d fifo drops, %0d queue drops), %0d triggers, %0d clusters, %0d storms", name,
             got[b].size(), fifo_drops, n_ev_queue_drop[b], n_trig[b], n_ev_cluster[b], n_ev_storm[b]);
  end else begin
    $display("%s beam %0d: %0d records (%0d fifo drops, %0d queue drops), %0d triggers, %0d storms", name, b,
             got[b].size(), fifo_drops, n_ev_queue_drop[b], n_trig[b], n_ev_storm[b]);
  end
endtask
