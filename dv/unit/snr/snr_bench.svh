localparam real NOISE_SIGMA = 26.94;  // sum of 8 uniform integers in -16..16
localparam int GROUP_BITS = $clog2(NDM_MAX / DM_PER_GROUP);
localparam int unsigned CONTEXTS = BEAMS * TIERS;  // beams or tiers, each with its own blanking

// ==========================================================================
// CLOCK, RESET AND UNITS
// ==========================================================================
logic                  clk = 1'b0;
logic                  rst_n = 1'b0;
logic                  dd_valid = 1'b0;
dd_beat_t              dd = '0;
logic                  box_valid;
box_beat_t             box;
plan_t                 plan = '0;
logic                  ready;
logic                  hit_valid;
hit_t                  hit;
logic                  batch_valid;
batch_ev_t             batch;
logic [CONTEXTS-1:0] blank;
snr_ev_t             ev;

always #5 clk = ~clk;

igz_box #(
    .NDM_MAX(NDM_MAX),
    .BEAMS  (BEAMS),
    .TIERS  (TIERS)
) u_box (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_dd_valid (dd_valid),
    .i_dd       (dd),
    .i_plan     (plan),
    .o_box_valid(box_valid),
    .o_box      (box)
);

igz_snr #(
    .NDM_MAX(NDM_MAX),
    .BEAMS  (BEAMS),
    .TIERS  (TIERS)
) u_snr (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_box_valid  (box_valid),
    .i_box        (box),
    .i_plan       (plan),
    .o_ready      (ready),
    .o_hit_valid  (hit_valid),
    .o_hit        (hit),
    .o_batch_valid(batch_valid),
    .o_batch      (batch),
    .o_blank      (blank),
    .o_ev         (ev)
);

// ==========================================================================
// SCOREBOARD
// ==========================================================================
int       errors = 0;
int       box_checked = 0;
int       stats_checked = 0;
int       state_checked = 0;
int       out_checked = 0;
int       hits_seen = 0;
int       hit_events = 0;
int       blank_events = 0;
int       beam_hits                  [CONTEXTS];
int       beam_blanked               [CONTEXTS];
int       beam_live                  [CONTEXTS];
int       same_beam_back_to_back = 0;
int       blank_while_other_live = 0;
int       calib_count = 0;
real      calib_ratio_sum = 0.0;
real      calib_ratio_min = 10.0;
real      calib_ratio_max = 0.0;
bit       calib_on = 0;
snr_model model;

typedef struct {
  bit     known;
  longint b[LANES][WIDTHS];
} box_exp_t;
box_exp_t box_q[$];

task automatic fail(string msg);
  errors++;
  $error("%s: %s", BENCH, msg);
endtask

always @(posedge clk) begin
  if (rst_n && box_valid) begin
    box_exp_t exp_box;
    if (box_q.size() == 0) begin
      fail("box beat with nothing expected");
    end else begin
      exp_box = box_q.pop_front();
      if (exp_box.known) begin
        for (int k = 0; k < LANES; k++) begin
          for (int w = 0; w < WIDTHS; w++) begin
            if (longint'($signed(box.boxcar[k][w])) != exp_box.b[k][w]) begin
              fail($sformatf("box beam %0d tier %0d dm %0d lane %0d width %0d: got %0d expected %0d",
                             box.tags.beam, box.tags.tier, box.dm, k, w, $signed(box.boxcar[k][w]),
                             exp_box.b[k][w]));
            end
          end
        end
        box_checked++;
      end
    end
  end
end

// Every stats row written must equal the model's entry of its beam and group
always @(posedge clk) begin
  if (rst_n && u_snr.u_stats.u_stats_ram.i_en && u_snr.u_stats.u_stats_ram.i_we) begin
    int             w;
    int             g;
    logic   [107:0] row;
    entry_t         e;
    w   = int'(u_snr.u_stats.u_stats_ram.i_addr) >> GROUP_BITS;
    g   = int'(u_snr.u_stats.u_stats_ram.i_addr) & ((1 << GROUP_BITS) - 1);
    row = u_snr.u_stats.u_stats_ram.i_wdata;
    e   = model.entry[w][g];
    if (e.known) begin
      stats_checked++;
      if (longint'($signed(row[21:0])) != e.mean || longint'(row[43:22]) != e.dev ||
          longint'(row[66:44]) != e.thr_sigma || longint'(row[82:67]) != e.recip ||
          longint'(row[87:83]) != e.shift || longint'(row[97:88]) != e.mean_low ||
          longint'(row[107:98]) != e.dev_low) begin
        fail($sformatf({"stats w %0d beam %0d group %0d: got mean %0d dev %0d thr %0d recip %0d shift %0d",
                        " low %0d %0d, expected %0d %0d %0d %0d %0d low %0d %0d"}, w, g / BEAM_NGROUP,
                       g % BEAM_NGROUP, $signed(row[21:0]), row[43:22], row[66:44], row[82:67], row[87:83],
                       row[97:88], row[107:98], e.mean, e.dev, e.thr_sigma, e.recip, e.shift, e.mean_low,
                       e.dev_low));
      end
    end
  end
end

always @(posedge clk) begin
  if (rst_n) begin
    if (hit_valid && batch_valid) fail("hit and batch event in one cycle");
    if (ev.hit) hit_events++;
    if (ev.blanked) blank_events++;
    if (hit_valid || batch_valid) check_output();
  end
end

task automatic check_output();
  out_item_t item;
  if (model.out_q.size() == 0) begin
    fail("output with nothing expected");
    return;
  end
  item = model.out_q.pop_front();
  out_checked++;
  if (item.kind == OUT_HIT) begin
    hits_seen++;
    if (!hit_valid) begin
      fail($sformatf("expected hit beam %0d dm %0d t %0d, got batch event", item.hit.beam, item.hit.dm,
                     item.hit.t));
    end else if (hit !== item.hit) begin
      fail($sformatf({"hit: got beam %0d t %0d dm %0d w %0d snr %0h cnt %0d fill %0b ep %0b,",
                      " expected beam %0d t %0d dm %0d w %0d snr %0h cnt %0d fill %0b ep %0b"}, hit.beam, hit.t,
                     hit.dm, hit.width, hit.snr, hit.count, hit.fill, hit.epoch, item.hit.beam, item.hit.t,
                     item.hit.dm, item.hit.width, item.hit.snr, item.hit.count, item.hit.fill, item.hit.epoch));
    end else begin
      beam_hits[context_of(hit.beam, hit.tier)]++;
      if (calib_on) calibrate();
    end
  end else if (!batch_valid) begin
    fail("expected batch event, got hit");
  end else begin
    if (batch.last != (item.kind == OUT_END)) fail("batch event: wrong last flag");
    if (batch.blanked != item.blanked) fail("batch event: wrong blanked flag");
    if (batch.tags !== item.tags) fail("batch event: wrong tags");
    if (item.kind == OUT_START && CONTEXTS == 1) begin
      if (blank != item.blanked) fail("o_blank disagrees with model");
    end else if (item.kind == OUT_START) begin
      for (int b = 0; b < CONTEXTS; b++) begin
        if (blank[b] != (model.blank[b] && model.planned[b])) begin
          fail($sformatf("o_blank[%0d] is %0b, model %0b", b, blank[b], model.blank[b] && model.planned[b]));
        end
      end
      if (item.blanked && (blank != '1)) blank_while_other_live++;
    end
  end
endtask

// Beam or tier of a hit or batch, whichever the build has
function automatic int context_of(beam_t beam, tier_t tier);
  return (TIERS > 1) ? int'(tier) : int'(beam);
endfunction

// Hit S/N against the float S/N of its pulse
task automatic calibrate();
  real ideal;
  real ratio;
  ideal = pulse_snr(context_of(hit.beam, hit.tier), int'(hit.dm), int'(hit.t), int'(hit.width));
  if (ideal >= 10.0) begin
    ratio = (real'(hit.snr) / 256.0) / ideal;
    calib_count++;
    calib_ratio_sum += ratio;
    if (ratio < calib_ratio_min) calib_ratio_min = ratio;
    if (ratio > calib_ratio_max) calib_ratio_max = ratio;
  end
endtask

// ==========================================================================
// STIMULUS
// ==========================================================================
typedef struct {
  int beam;  // or tier
  int t0;  // first sample of the pulse
  int width;
  int dm;
  int amp;
} pulse_t;
pulse_t pulses[$];

int batch_index[CONTEXTS];
int tier_ndm[TIERS_LIMIT];  // trials of each tier in the plan
int plan_tiers = 1;
bit epoch = 1'b0;
bit last_epoch = 1'b0;
bit going_up = 1;
int last_beam = -1;
int ndm = 0;
int gap_max = GAP_MAX;
int flood_amp = 0;
int flood_values = 64;
bit boundary_on = 0;
int noise_half = 16;
int boundary_values = 0;
int plan_restarts = 0;

function automatic int noise();
  int sum = 0;
  for (int i = 0; i < 8; i++) sum += int'($urandom_range(2 * noise_half)) - noise_half;
  return sum;
endfunction

// Pulse contribution at one DM and sample, spread over neighbouring DMs
function automatic int pulse_at(int beam, int dm, int t);
  int value = 0;
  foreach (pulses[i]) begin
    int offset = (dm > pulses[i].dm) ? dm - pulses[i].dm : pulses[i].dm - dm;
    if (pulses[i].beam == beam && t >= pulses[i].t0 && t < pulses[i].t0 + pulses[i].width && offset <= 2) begin
      value += pulses[i].amp >> offset;
    end
  end
  return value;
endfunction

// Float S/N of a boxcar against the true noise: signal sum over sigma
function automatic real pulse_snr(int beam, int dm, int t, int width_code);
  int  samples = 1 << width_code;
  real signal = 0.0;
  for (int s = t - samples + 1; s <= t; s++) signal += real'(pulse_at(beam, dm, s));
  return signal / (NOISE_SIGMA * $sqrt(real'(samples)));
endfunction

task automatic drive_beat(int ctx, int dm, bit first_dm, bit last_dm, tags_t tags);
  longint    samples[LANES];
  longint    b[LANES][WIDTHS];
  box_beat_t mbeat;
  box_exp_t  exp_box;
  dd_beat_t  beat;
  beat = '0;
  beat.dm = dm_t'(dm);
  beat.first_dm = first_dm;
  beat.last_dm = last_dm;
  beat.tags = tags;
  for (int k = 0; k < LANES; k++) begin
    int value = noise() + pulse_at(ctx, dm, int'(tags.t) + k);
    if ((dm % 16) * LANES + k < flood_values) value += flood_amp;
    if (value > 2047) value = 2047;
    if (value < -2048) value = -2048;
    samples[k] = value;
  end

  // Put lane 0 exactly on the threshold where the width-1 entry allows it
  if (boundary_on && model.age[dm>>4] >= 2) begin
    longint level = model.entry[0][dm>>4].mean + model.entry[0][dm>>4].thr_sigma;
    if (level % 64 == 0 && level / 64 < 2048) begin
      samples[0] = level / 64;
      boundary_values++;
    end
  end
  for (int k = 0; k < LANES; k++) beat.sample[k] = DD_W'(samples[k]);
  mbeat = '0;
  mbeat.dm = beat.dm;
  mbeat.first_dm = first_dm;
  mbeat.last_dm = last_dm;
  mbeat.tags = tags;
  exp_box.known = model.beat(mbeat, plan, samples, b);
  exp_box.b = b;
  box_q.push_back(exp_box);
  dd <= beat;
  dd_valid <= 1'b1;
  @(posedge clk);
  dd_valid <= 1'b0;
endtask

// Pulses of random time, width and DM, starting within the given number of
// batches from sample first_t
task automatic add_random_pulses(int beam, int count, int first_t, int batches);
  for (int i = 0; i < count; i++) begin
    pulse_t p;
    p.beam = beam;
    p.t0 = first_t + 4 * $urandom_range(batches - 1) + $urandom_range(3);
    p.width = 1 << $urandom_range(4);
    p.dm = $urandom_range(((TIERS > 1) ? tier_ndm[beam] : ndm) - 1);
    p.amp = PULSE_AMP + $urandom_range(200) + 600 / p.width;
    pulses.push_back(p);
  end
endtask

// Every beam or tier counts its own time, from its own origin
function automatic time_t beam_time(int ctx);
  return time_t'(32'h1000_0000 * ctx + 4 * batch_index[ctx]);
endfunction

// One sweep of a beam's or tier's batch; a reset can cut it abort_delay
// cycles after beat abort_at. A plan of one beam and one tier sweeps up and
// down in turn, four beams or tiers always up.
task automatic run_sweep(int ctx = 0, bit restart_tag = 0, int abort_at = -1, int abort_delay = 0);
  tags_t tags;
  bit    plan_switch = (epoch != last_epoch);
  int    trials = (TIERS > 1) ? tier_ndm[ctx] : ndm;
  last_epoch = epoch;
  tags = '0;
  tags.beam = beam_t'((TIERS > 1) ? 0 : ctx);
  tags.tier = tier_t'((TIERS > 1) ? ctx : 0);
  tags.t = beam_time(ctx);
  for (int k = 0; k < LANES; k++) begin
    tags.count[k] = count_t'(48'h10_0000_0000 * (ctx + 1) + batch_index[ctx] * 4 + k);
    tags.fill[k]  = ($urandom_range(9) == 0);
  end
  tags.epoch   = epoch;
  tags.restart = restart_tag;
  if (ctx == last_beam) same_beam_back_to_back++;
  last_beam = ctx;
  for (int i = 0; i < trials; i++) begin
    int dm = going_up ? i : trials - 1 - i;
    int spacing = ($urandom_range(7) == 0) ? 16 + $urandom_range(12) : 16;
    drive_beat(ctx, dm, i == 0, i == trials - 1, tags);
    if (i == abort_at) begin
      repeat (abort_delay) @(posedge clk);
      apply_reset($urandom_range(RESET_CYCLES_MAX));
      batch_index[ctx]++;
      return;
    end
    if (i != trials - 1) repeat (spacing - 1) @(posedge clk);
  end
  batch_index[ctx]++;
  if (BEAMS == 1 && plan_tiers == 1) going_up = !going_up;
  if (model.sweep_blanked) beam_blanked[ctx]++;
  else beam_live[ctx]++;

  // The sweep start waits for the last beat to reach snr and for o_ready
  repeat (15) @(posedge clk);
  while (!ready) @(posedge clk);
  check_group_state();
  if (CONTEXTS == 1 && plan_switch) check_plan_restart();
  repeat ($urandom_range(gap_max)) @(posedge clk);
endtask

// Reset of both units; the first beat follows in the first cycle after it
task automatic apply_reset(int cycles);
  rst_n <= 1'b0;
  repeat (cycles + 1) @(posedge clk);
  model.reset();
  box_q.delete();
  going_up = 1;
  last_beam = -1;
  rst_n <= 1'b1;
endtask

// Ages and held runs of every group after every sweep. With tiers every
// group of the RAM is compared, so a restart that clears another tier's
// groups is seen.
task automatic check_group_state();
  if (TIERS > 1) begin
    for (int index = 0; index < NDM_MAX / DM_PER_GROUP; index++) begin
      int age_rtl = int'(u_snr.u_stats.group_age_r[index]);
      int run_rtl = int'(u_snr.u_stats.group_run_r[index]);
      if (age_rtl != model.age[index] || run_rtl != model.run[index]) begin
        fail($sformatf("group %0d: age %0d run %0d, expected %0d %0d", index, age_rtl, run_rtl,
                       model.age[index], model.run[index]));
      end
      state_checked++;
    end
    return;
  end
  for (int beam = 0; beam < BEAMS; beam++) begin
    for (int g = 0; g < ndm / DM_PER_GROUP; g++) begin
      int index = beam * BEAM_NGROUP + g;
      int age_rtl = int'(u_snr.u_stats.group_age_r[index]);
      int run_rtl = int'(u_snr.u_stats.group_run_r[index]);
      if (age_rtl != model.age[index] || run_rtl != model.run[index]) begin
        fail($sformatf("beam %0d group %0d: age %0d run %0d, expected %0d %0d", beam, g, age_rtl, run_rtl,
                       model.age[index], model.run[index]));
      end
      state_checked++;
    end
  end
endtask

// Every group of the first sweep of a plan has had exactly one update
task automatic check_plan_restart();
  for (int g = 0; g < ndm / DM_PER_GROUP; g++) begin
    if (u_snr.u_stats.group_age_r[g] != 1 || u_snr.u_stats.group_run_r[g] != 0) begin
      fail($sformatf("group %0d after a plan switch: age %0d run %0d, expected 1 0", g,
                     u_snr.u_stats.group_age_r[g], u_snr.u_stats.group_run_r[g]));
    end
  end
  plan_restarts++;
endtask

task automatic set_plan(int thr, int warm, int floor_dev, int max_delay, int new_ndm, int rate = 6);
  plan.snr_thr   = 16'(thr);
  plan.snr_rate  = 4'(rate);
  plan.snr_warm  = 8'(warm);
  plan.snr_floor = 16'(floor_dev);
  plan.max_delay = delay_t'(max_delay);
  plan.ndm       = NDM_W'(new_ndm);
  plan.tiers     = TIERS_W'(1);
  plan.tier      = '0;
  plan.tier[0]   = '{
      ndm: NDM_W'(new_ndm),
      dm0: '0,
      region: TIER_REGION_W'(2048),
      max_delay: delay_t'(max_delay),
      row_base: '0,
      word_base: '0
  };
  ndm            = new_ndm;
  plan_tiers     = 1;
  tier_ndm       = '{default: 0};
  tier_ndm[0]    = new_ndm;
endtask

// Outputs and beats owed at the end, and the event counts against the model
task automatic check_end();
  if (model.out_q.size() != 0) fail($sformatf("%0d outputs never came", model.out_q.size()));
  if (box_q.size() != 0) fail($sformatf("%0d box beats never came", box_q.size()));
  if (model.unknown_live) fail("model: a live hit depended on unknown data");
  if (hit_events != hits_seen) fail($sformatf("hit events %0d, hits %0d", hit_events, hits_seen));
  if (blank_events != model.blanked_batches) begin
    fail($sformatf("blanked events %0d, expected %0d", blank_events, model.blanked_batches));
  end
endtask
