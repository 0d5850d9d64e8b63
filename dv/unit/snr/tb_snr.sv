module tb_snr;

  import igz_pkg::*;
  import snr_ref_pkg::*;

  parameter int unsigned NDM_MAX = TEST_NDM;
  localparam int CYCLE_LIMIT = 8_000_000;
  localparam real NOISE_SIGMA = 26.94;  // sum of 8 uniform integers in -16..16

  // ==========================================================================
  // CLOCK, RESET AND UNITS
  // ==========================================================================
  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      dd_valid = 1'b0;
  dd_beat_t  dd = '0;
  logic      box_valid;
  box_beat_t box;
  plan_t     plan = '0;
  logic      ready;
  logic      hit_valid;
  hit_t      hit;
  logic      batch_valid;
  batch_ev_t batch;
  logic      blank;
  snr_ev_t   ev;

  always #5 clk = ~clk;

  igz_box #(
      .NDM_MAX(NDM_MAX)
  ) u_box (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dd_valid (dd_valid),
      .i_dd       (dd),
      .o_box_valid(box_valid),
      .o_box      (box)
  );

  igz_snr #(
      .NDM_MAX(NDM_MAX)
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

  // Four-beam build, run alongside
  bit beams_done;
  int beams_errors;

  tb_snr_beams u_beams (
      .o_done  (beams_done),
      .o_errors(beams_errors)
  );

  // ==========================================================================
  // WATCHDOG AND SCOREBOARD STATE
  // ==========================================================================
  int       cycle = 0;
  int       errors = 0;
  int       box_checked = 0;
  int       out_checked = 0;
  int       hits_seen = 0;
  int       hit_events = 0;
  int       blank_events = 0;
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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // ==========================================================================
  // MONITORS
  // ==========================================================================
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
                fail($sformatf(
                     "box dm %0d lane %0d width %0d: got %0d expected %0d",
                     box.dm,
                     k,
                     w,
                     $signed(
                         box.boxcar[k][w]
                     ),
                     exp_box.b[k][w]
                     ));
              end
            end
          end
          box_checked++;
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

  // Every stats row written must equal the model's entry
  localparam int GROUP_BITS = $clog2(NDM_MAX / 16);
  int stats_checked = 0;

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
        if (longint'($signed(
                row[21:0]
            )) != e.mean || longint'(row[43:22]) != e.dev || longint'(row[66:44]) != e.thr_sigma ||
                longint'(row[82:67]) != e.recip || longint'(row[87:83]) != e.shift ||
                longint'(row[97:88]) != e.mean_low || longint'(row[107:98]) != e.dev_low) begin
          fail($sformatf(
               "stats w %0d g %0d: got mean %0d dev %0d thr %0d recip %0d shift %0d low %0d %0d, expected %0d %0d %0d %0d %0d low %0d %0d",
               w,
               g,
               $signed(
                   row[21:0]
               ),
               row[43:22],
               row[66:44],
               row[82:67],
               row[87:83],
               row[97:88],
               row[107:98],
               e.mean,
               e.dev,
               e.thr_sigma,
               e.recip,
               e.shift,
               e.mean_low,
               e.dev_low
               ));
        end
      end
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
        fail($sformatf("expected hit dm %0d t %0d, got batch event", item.hit.dm, item.hit.t));
      end else if (hit !== item.hit) begin
        fail($sformatf(
             "hit: got t %0d dm %0d w %0d snr %0h cnt %0d fill %0b ep %0b, expected t %0d dm %0d w %0d snr %0h cnt %0d fill %0b ep %0b",
             hit.t,
             hit.dm,
             hit.width,
             hit.snr,
             hit.count,
             hit.fill,
             hit.epoch,
             item.hit.t,
             item.hit.dm,
             item.hit.width,
             item.hit.snr,
             item.hit.count,
             item.hit.fill,
             item.hit.epoch
             ));
      end else if (calib_on) begin
        real ideal;
        real ratio;
        ideal = pulse_snr(int'(hit.dm), int'(hit.t), int'(hit.width));
        if (ideal >= 10.0) begin
          ratio = (real'(hit.snr) / 256.0) / ideal;
          calib_count++;
          calib_ratio_sum += ratio;
          if (ratio < calib_ratio_min) calib_ratio_min = ratio;
          if (ratio > calib_ratio_max) calib_ratio_max = ratio;
        end
      end
    end else begin
      if (!batch_valid) begin
        fail("expected batch event, got hit");
      end else begin
        if (batch.last != (item.kind == OUT_END)) fail("batch event: wrong last flag");
        if (batch.blanked != item.blanked) fail("batch event: wrong blanked flag");
        if (batch.tags !== item.tags) fail("batch event: wrong tags");
        if (item.kind == OUT_START && blank != item.blanked) fail("o_blank disagrees with model");
      end
    end
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  typedef struct {
    int t0;  // first sample of the pulse
    int width;
    int dm;
    int amp;
  } pulse_t;
  pulse_t pulses              [$];

  int     batch_index = 0;
  bit     epoch = 1'b0;
  bit     going_up = 1;
  int     ndm = 64;
  int     gap_max = 40;
  int     flood_amp = 0;
  int     flood_values = 64;
  bit     boundary_on = 0;
  int     noise_half = 16;
  int     boundary_values = 0;

  function automatic int noise();
    int sum = 0;
    for (int i = 0; i < 8; i++) sum += int'($urandom_range(2 * noise_half)) - noise_half;
    return sum;
  endfunction

  // Pulse contribution at one DM and sample, spread over neighbouring DMs
  function automatic int pulse_at(int dm, int t);
    int value = 0;
    foreach (pulses[i]) begin
      int offset = (dm > pulses[i].dm) ? dm - pulses[i].dm : pulses[i].dm - dm;
      if (t >= pulses[i].t0 && t < pulses[i].t0 + pulses[i].width && offset <= 2) begin
        value += pulses[i].amp >> offset;
      end
    end
    return value;
  endfunction

  // Float S/N of a boxcar against the true noise: signal sum over sigma
  function automatic real pulse_snr(int dm, int t, int width_code);
    int  samples = 1 << width_code;
    real signal = 0.0;
    for (int s = t - samples + 1; s <= t; s++) signal += real'(pulse_at(dm, s));
    return signal / (NOISE_SIGMA * $sqrt(real'(samples)));
  endfunction

  task automatic drive_beat(int dm, bit first_dm, bit last_dm, tags_t tags);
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
      int value = noise() + pulse_at(dm, int'(tags.t) + k);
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

  // One sweep of a batch; a reset can cut it abort_delay cycles after beat abort_at
  task automatic run_sweep(bit restart_tag = 0, int abort_at = -1, int abort_delay = 0);
    tags_t tags;
    bit    plan_switch = (epoch != last_epoch);
    last_epoch = epoch;
    tags.t = time_t'(batch_index * 4);
    for (int k = 0; k < LANES; k++) begin
      tags.count[k] = count_t'(48'h10_0000_0000 + batch_index * 4 + k);
      tags.fill[k]  = ($urandom_range(9) == 0);
    end
    tags.epoch   = epoch;
    tags.beam    = '0;
    tags.restart = restart_tag;
    for (int i = 0; i < ndm; i++) begin
      int dm = going_up ? i : ndm - 1 - i;
      int spacing = ($urandom_range(7) == 0) ? 16 + $urandom_range(12) : 16;
      drive_beat(dm, i == 0, i == ndm - 1, tags);
      if (i == abort_at) begin
        repeat (abort_delay) @(posedge clk);
        apply_reset($urandom_range(6));
        batch_index++;
        return;
      end
      if (i != ndm - 1) repeat (spacing - 1) @(posedge clk);
    end
    batch_index++;
    going_up = !going_up;

    // The sweep start waits for the last beat to reach snr and for o_ready
    repeat (15) @(posedge clk);
    while (!ready) @(posedge clk);
    check_group_state();
    if (plan_switch) check_plan_restart();
    repeat ($urandom_range(gap_max)) @(posedge clk);
  endtask

  // Reset of both units; the first beat follows in the first cycle after it
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles + 1) @(posedge clk);
    model.reset();
    box_q.delete();
    going_up = 1;
    rst_n <= 1'b1;
  endtask

  // Ages and held runs after every sweep; a plan switch must bring them to zero
  int state_checked = 0;
  int plan_restarts = 0;
  bit last_epoch = 1'b0;

  // Every group of the first sweep of a plan has had exactly one update
  task automatic check_plan_restart();
    for (int g = 0; g < ndm / 16; g++) begin
      if (u_snr.u_stats.group_age_r[g] != 1 || u_snr.u_stats.group_run_r[g] != 0) begin
        fail($sformatf(
             "group %0d after a plan switch: age %0d run %0d, expected 1 0",
             g,
             u_snr.u_stats.group_age_r[g],
             u_snr.u_stats.group_run_r[g]
             ));
      end
    end
    plan_restarts++;
  endtask

  task automatic check_group_state();
    for (int g = 0; g < ndm / 16; g++) begin
      int age_rtl = int'(u_snr.u_stats.group_age_r[g]);
      int run_rtl = int'(u_snr.u_stats.group_run_r[g]);
      if (age_rtl != model.age[g] || run_rtl != model.run[g]) begin
        fail($sformatf(
             "group %0d: age %0d run %0d, expected %0d %0d",
             g,
             age_rtl,
             run_rtl,
             model.age[g],
             model.run[g]
             ));
      end
      state_checked++;
    end
  endtask

  task automatic set_plan(int thr, int warm, int floor_dev, int max_delay, int new_ndm,
                          int rate = 6);
    plan.snr_thr   = 16'(thr);
    plan.snr_rate  = 4'(rate);
    plan.snr_warm  = 8'(warm);
    plan.snr_floor = 16'(floor_dev);
    plan.max_delay = delay_t'(max_delay);
    plan.ndm       = NDM_W'(new_ndm);
    ndm            = new_ndm;
  endtask

  task automatic add_pulse(int batch, int dm, int width_code);
    pulse_t p;
    p.t0 = batch * 4 + $urandom_range(3);
    p.width = 1 << width_code;
    p.dm = dm;
    p.amp = 60 + $urandom_range(200) + 600 / p.width;
    pulses.push_back(p);
  endtask

  // The model's noise estimate after noise alone, against the true sigma.
  // This noise has lighter tails than Gaussian, so fewer values are censored
  // and the censored estimator settles 1.7% high (fixed point of its update).
  localparam real CENSOR_BIAS = 1.017;

  task automatic check_noise_estimate();
    for (int w = 0; w < WIDTHS; w++) begin
      real sigma = NOISE_SIGMA * $sqrt(real'(1 << w)) * CENSOR_BIAS;
      for (int g = 0; g < ndm / 16; g++) begin
        real dev = real'(model.entry[w][g].dev) / 64.0;
        real mean = real'(model.entry[w][g].mean) / 64.0;
        // About four standard deviations of the estimate, which widens with the width
        real dev_tol = 0.06 + 0.03 * w;
        real mean_tol = 0.15 + 0.05 * w;
        if (model.age[g] < 2 || dev < (1.0 - dev_tol) * sigma || dev > (1.0 + dev_tol) * sigma ||
            mean > mean_tol * sigma || mean < -mean_tol * sigma) begin
          fail($sformatf(
               "noise estimate width %0d group %0d: mean %.2f dev %.2f, sigma %.2f",
               w,
               g,
               mean,
               dev,
               sigma
               ));
        end
      end
    end
  endtask

  task automatic add_pulses(int count, int first_batch, int batches);
    for (int i = 0; i < count; i++) begin
      pulse_t p;
      p.t0 = (first_batch + $urandom_range(batches - 1)) * 4 + $urandom_range(3);
      p.width = 1 << $urandom_range(4);
      p.dm = $urandom_range(ndm - 1);
      p.amp = 60 + $urandom_range(200) + 600 / p.width;
      pulses.push_back(p);
    end
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new(NDM_MAX);

    // Plan A, first cycle after reset carries a beat
    set_plan(16'h05c3, 3, 1, 24, 64, 6);
    epoch = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // The censored estimator pulls an error back at about a third of the
    // weight, so the estimate is checked well after the age cap
    repeat (200) run_sweep();
    check_noise_estimate();

    // Sparse pulses against the float S/N, then dense ones
    for (int i = 0; i < 12; i++) add_pulse(batch_index + 2 + 12 * i, 16 * (i % 4) + 8, i % 4);
    calib_on = 1;
    repeat (150) run_sweep();
    calib_on = 0;
    add_pulses(40, batch_index + 2, 40);
    repeat (44) run_sweep();

    // Values exactly on the threshold are no hit
    boundary_on = 1;
    repeat (120) run_sweep();
    boundary_on = 0;

    // Bright pulse over every DM and lane: every value passes at every width
    flood_amp   = 1500;
    repeat (2) run_sweep();
    flood_amp = 0;
    repeat (4) run_sweep();

    // Floods over exactly half of each group's values, which hold the entry
    // three times and then force an update, then over one more, which updates it
    flood_amp    = 1500;
    flood_values = 32;
    repeat (5) run_sweep();
    flood_values = 33;
    repeat (2) run_sweep();
    flood_amp    = 0;
    flood_values = 64;
    repeat (4) run_sweep();

    // Resynchronization, then sweeps back to back. Pulses in the first two
    // batches after it reach groups at age 0 and 1, which update regardless.
    gap_max = 0;
    for (int g = 0; g < ndm / 16; g++) begin
      add_pulse(batch_index, 16 * g + 8, 0);
      add_pulse(batch_index + 1, 16 * g + 4, 0);
    end
    run_sweep(1);
    add_pulses(10, batch_index + 10, 15);
    repeat (30) run_sweep();
    gap_max = 40;

    // Plan switch to fewer DMs, no warm-up, lower threshold
    set_plan(16'h0433, 0, 1, 8, 32, 7);
    epoch = !epoch;
    going_up = 1;
    add_pulses(10, batch_index + 6, 20);
    repeat (30) run_sweep();

    // A floor above every deviation gives no hit
    set_plan(16'h04a7, 1, 4000, 8, 32, 8);
    epoch = !epoch;
    going_up = 1;
    add_pulses(10, batch_index + 8, 15);
    repeat (25) run_sweep();

    // Without noise the deviation is zero: a floor of zero lets every pulse
    // through at full scale, and equal S/N at several widths goes to the narrowest
    set_plan(16'h0400, 1, 0, 8, 32);
    epoch = !epoch;
    going_up = 1;
    noise_half = 0;
    add_pulses(10, batch_index + 6, 15);
    repeat (25) run_sweep();
    noise_half = 16;

    // Reset in mid-sweep, plan B again after it
    set_plan(16'h0511, 2, 1, 12, 48);
    run_sweep(0, 20);
    add_pulses(10, batch_index + 8, 20);
    repeat (30) run_sweep();

    // Reset while a group update is being computed and written back
    for (int delay = 14; delay <= 34; delay += 4) begin
      run_sweep(0, 15, delay);
      repeat (16) run_sweep();
    end

    // Slowest weight. A source in eight values of every group is not held while
    // the group is young, is held three times in a row and forced on the fourth
    // once it is older, and again once the age has reached its cap of 1024.
    set_plan(16'h0500, 1, 1, 8, 32, 10);
    epoch = !epoch;
    going_up = 1;
    gap_max = 0;
    repeat (12) run_sweep();
    flood_amp    = 1500;
    flood_values = 8;
    repeat (2) run_sweep();
    flood_amp = 0;
    repeat (200) run_sweep();
    flood_amp = 1500;
    repeat (6) run_sweep();
    flood_amp = 0;
    repeat (830) run_sweep();
    flood_amp = 1500;
    repeat (6) run_sweep();
    flood_amp    = 0;
    flood_values = 64;
    repeat (4) run_sweep();
    gap_max = 40;

    repeat (60) @(posedge clk);
    finish_test();
  end

  task automatic finish_test();
    wait (beams_done);
    if (beams_errors != 0) fail($sformatf("%0d errors in the four-beam build", beams_errors));
    if (model.out_q.size() != 0) fail($sformatf("%0d outputs never came", model.out_q.size()));
    if (box_q.size() != 0) fail($sformatf("%0d box beats never came", box_q.size()));
    if (model.unknown_live) fail("model: a live hit depended on unknown data");
    if (hit_events != hits_seen) fail($sformatf("hit events %0d, hits %0d", hit_events, hits_seen));
    if (blank_events != model.blanked_batches) begin
      fail($sformatf("blanked events %0d, expected %0d", blank_events, model.blanked_batches));
    end
    if (hits_seen < 20) fail($sformatf("only %0d hits: the test lost its reach", hits_seen));
    if (calib_count > 0) begin
      real mean_ratio = calib_ratio_sum / calib_count;
      $display("calibration: %0d hits, S/N over float S/N mean %.3f min %.3f max %.3f",
               calib_count, mean_ratio, calib_ratio_min, calib_ratio_max);
      if (mean_ratio < 0.85 || mean_ratio > 1.15) fail("S/N calibration off by more than 15%");
    end else begin
      fail("no hit for the calibration check");
    end
    if (stats_checked < 1000) fail($sformatf("only %0d stats rows checked", stats_checked));
    if (boundary_values < 20) fail($sformatf("only %0d values on the threshold", boundary_values));
    $display(
        "group updates: %0d held (%0d below the cap), %0d too young, %0d forced, %0d moved, %0d young with values far, %0d restarted, %0d at 32, %0d at 33, %0d capped, %0d all censored, rate up to %0d",
        model.held_updates, model.held_below_cap, model.early_far, model.forced_updates,
        model.moved_updates, model.young_updates, model.restart_updates, model.half_held,
        model.half_moved, model.capped_updates, model.all_censored, model.max_rate_seen);
    $display("censored values %0d, group states checked %0d", model.censored_values, state_checked);
    if (model.held_updates < 10) fail("too few held updates");
    if (model.forced_updates < 2) fail("too few forced updates");
    if (model.moved_updates < 5) fail("too few updates with over half the values far");
    if (model.young_updates < 5) fail("too few young updates with values far");
    if (model.restart_updates < 5) fail("too few updates restarted under the floor");
    if (model.half_held == 0 || model.half_moved == 0) fail("no update with 32 or 33 values far");
    if (model.all_censored == 0) fail("no update with every value censored");
    if (model.max_rate_seen != 10) fail("the weight never reached 2^-10");
    if (model.early_far < 2) fail("no group too young to hold met a source");
    if (model.held_below_cap < 2) fail("no hold below the age cap");
    if (model.censored_values < 1000) fail("too few censored values");
    if (plan_restarts < 4) fail($sformatf("only %0d plan switches checked", plan_restarts));
    $display(
        "box beats %0d, stats rows %0d, outputs %0d, hits %0d, blanked batches %0d, values on the threshold %0d",
        box_checked, stats_checked, out_checked, hits_seen, blank_events, boundary_values);
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d errors", errors);
    $finish;
  endtask

endmodule
