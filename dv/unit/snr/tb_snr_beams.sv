// Boxcar and S/N units of the four-beam build, with the sweeps of the beams interleaved.
module tb_snr_beams
  import igz_pkg::*;
  import snr_ref_pkg::*;
(
    output bit o_done,
    output int o_errors
);

  localparam int unsigned BEAMS = BEAMS_LIMIT;
  localparam int unsigned NDM_MAX = TEST4_NDM;
  localparam int unsigned BEAM_NDM = NDM_MAX / BEAMS;
  localparam int unsigned BEAM_NGROUP = BEAM_NDM / DM_PER_GROUP;
  localparam int GROUP_BITS = $clog2(NDM_MAX / DM_PER_GROUP);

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
  logic      [BEAMS-1:0] blank;
  snr_ev_t               ev;

  always #5 clk = ~clk;

  igz_box #(
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS)
  ) u_box (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dd_valid (dd_valid),
      .i_dd       (dd),
      .o_box_valid(box_valid),
      .o_box      (box)
  );

  igz_snr #(
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS)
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
  int       beam_hits                  [BEAMS];
  int       beam_blanked               [BEAMS];
  int       beam_live                  [BEAMS];
  int       same_beam_back_to_back = 0;
  int       blank_while_other_live = 0;
  snr_model model;

  typedef struct {
    bit     known;
    longint b[LANES][WIDTHS];
  } box_exp_t;
  box_exp_t box_q[$];

  assign o_errors = errors;

  task automatic fail(string msg);
    errors++;
    $error("tb_snr_beams: %s", msg);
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
                fail($sformatf(
                     "box beam %0d dm %0d lane %0d width %0d: got %0d expected %0d",
                     box.tags.beam,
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
        if (longint'($signed(
                row[21:0]
            )) != e.mean || longint'(row[43:22]) != e.dev || longint'(row[66:44]) != e.thr_sigma ||
                longint'(row[82:67]) != e.recip || longint'(row[87:83]) != e.shift ||
                longint'(row[97:88]) != e.mean_low || longint'(row[107:98]) != e.dev_low) begin
          fail($sformatf(
               "stats w %0d beam %0d group %0d: got mean %0d dev %0d, expected %0d %0d",
               w,
               g / BEAM_NGROUP,
               g % BEAM_NGROUP,
               $signed(
                   row[21:0]
               ),
               row[43:22],
               e.mean,
               e.dev
               ));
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
        fail($sformatf(
             "expected hit beam %0d dm %0d t %0d, got batch event",
             item.hit.beam,
             item.hit.dm,
             item.hit.t
             ));
      end else if (hit !== item.hit) begin
        fail($sformatf(
             "hit: got beam %0d t %0d dm %0d w %0d snr %0h, expected beam %0d t %0d dm %0d w %0d snr %0h",
             hit.beam,
             hit.t,
             hit.dm,
             hit.width,
             hit.snr,
             item.hit.beam,
             item.hit.t,
             item.hit.dm,
             item.hit.width,
             item.hit.snr
             ));
      end else begin
        beam_hits[int'(hit.beam)]++;
      end
    end else if (!batch_valid) begin
      fail("expected batch event, got hit");
    end else begin
      if (batch.last != (item.kind == OUT_END)) fail("batch event: wrong last flag");
      if (batch.blanked != item.blanked) fail("batch event: wrong blanked flag");
      if (batch.tags !== item.tags) fail("batch event: wrong tags");
      if (item.kind == OUT_START) begin
        for (int b = 0; b < BEAMS; b++) begin
          if (blank[b] != model.blank[b]) begin
            fail($sformatf("o_blank[%0d] is %0b, model %0b", b, blank[b], model.blank[b]));
          end
        end
        if (item.blanked && (blank != '1)) blank_while_other_live++;
      end
    end
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  typedef struct {
    int beam;
    int t0;
    int width;
    int dm;
    int amp;
  } pulse_t;
  pulse_t pulses[$];

  int batch_index[BEAMS];
  bit epoch = 1'b0;
  int ndm = 32;
  int gap_max = 30;
  int last_beam = -1;

  function automatic int noise();
    int sum = 0;
    for (int i = 0; i < 8; i++) sum += int'($urandom_range(32)) - 16;
    return sum;
  endfunction

  function automatic int pulse_at(int beam, int dm, int t);
    int value = 0;
    foreach (pulses[i]) begin
      int offset = (dm > pulses[i].dm) ? dm - pulses[i].dm : pulses[i].dm - dm;
      if (pulses[i].beam == beam && t >= pulses[i].t0 && t < pulses[i].t0 + pulses[i].width &&
          offset <= 2) begin
        value += pulses[i].amp >> offset;
      end
    end
    return value;
  endfunction

  task automatic drive_beat(int beam, int dm, bit first_dm, bit last_dm, tags_t tags);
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
      int value = noise() + pulse_at(beam, dm, int'(tags.t) + k);
      if (value > 2047) value = 2047;
      if (value < -2048) value = -2048;
      samples[k] = value;
      beat.sample[k] = DD_W'(value);
    end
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

  // Every beam counts its own time, from its own origin
  function automatic time_t beam_time(int beam);
    return time_t'(32'h1000_0000 * beam + 4 * batch_index[beam]);
  endfunction

  // One upward sweep of a beam's batch; a reset can cut it after beat abort_at
  task automatic run_sweep(int beam, bit restart_tag = 0, int abort_at = -1);
    tags_t tags;
    tags = '0;
    tags.beam = beam_t'(beam);
    tags.t = beam_time(beam);
    for (int k = 0; k < LANES; k++) begin
      tags.count[k] = count_t'(48'h10_0000_0000 * (beam + 1) + batch_index[beam] * 4 + k);
      tags.fill[k]  = ($urandom_range(9) == 0);
    end
    tags.epoch   = epoch;
    tags.restart = restart_tag;
    if (beam == last_beam) same_beam_back_to_back++;
    last_beam = beam;
    for (int i = 0; i < ndm; i++) begin
      int spacing = ($urandom_range(7) == 0) ? 16 + $urandom_range(12) : 16;
      drive_beat(beam, i, i == 0, i == ndm - 1, tags);
      if (i == abort_at) begin
        apply_reset($urandom_range(4));
        batch_index[beam]++;
        return;
      end
      if (i != ndm - 1) repeat (spacing - 1) @(posedge clk);
    end
    batch_index[beam]++;
    if (model.sweep_blanked) beam_blanked[beam]++;
    else beam_live[beam]++;

    repeat (15) @(posedge clk);
    while (!ready) @(posedge clk);
    check_group_state();
    repeat ($urandom_range(gap_max)) @(posedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles + 1) @(posedge clk);
    model.reset();
    box_q.delete();
    last_beam = -1;
    rst_n <= 1'b1;
  endtask

  task automatic check_group_state();
    for (int beam = 0; beam < BEAMS; beam++) begin
      for (int g = 0; g < ndm / DM_PER_GROUP; g++) begin
        int index = beam * BEAM_NGROUP + g;
        int age_rtl = int'(u_snr.u_stats.group_age_r[index]);
        int run_rtl = int'(u_snr.u_stats.group_run_r[index]);
        if (age_rtl != model.age[index] || run_rtl != model.run[index]) begin
          fail($sformatf(
               "beam %0d group %0d: age %0d run %0d, expected %0d %0d",
               beam,
               g,
               age_rtl,
               run_rtl,
               model.age[index],
               model.run[index]
               ));
        end
        state_checked++;
      end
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

  task automatic add_pulses(int beam, int count, int batches);
    for (int i = 0; i < count; i++) begin
      pulse_t p;
      p.beam = beam;
      p.t0 = int'(beam_time(beam)) + 4 * (2 + $urandom_range(batches - 1)) + $urandom_range(3);
      p.width = 1 << $urandom_range(4);
      p.dm = $urandom_range(ndm - 1);
      p.amp = 80 + $urandom_range(200) + 600 / p.width;
      pulses.push_back(p);
    end
  endtask

  // Sweeps in random beam order among the beams allowed, same beam back to back included
  task automatic run_mixed(int sweeps, logic [BEAMS-1:0] allowed);
    for (int i = 0; i < sweeps; i++) begin
      int beam;
      do beam = $urandom_range(BEAMS - 1); while (!allowed[beam]);
      run_sweep(beam);
    end
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int seed;
    o_done = 0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed * 7 + 3));
    model = new(NDM_MAX, BEAMS);
    foreach (batch_index[b]) batch_index[b] = 0;

    // Beam 3 starts late, so its first sweep comes long after the plan switch
    set_plan(16'h05c3, 3, 1, 24, 32, 6);
    epoch = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_mixed(60, 4'b0111);
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 6, 30);
    run_mixed(160, 4'b1111);

    // Resynchronization of beam 1 blanks beam 1 alone
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_sweep(1, 1);
    run_mixed(80, 4'b1111);

    // One group per beam, back to back: a beam's next sweep reads the group
    // its last sweep has just updated. Beam 2 stays idle over two plan switches.
    gap_max = 0;
    set_plan(16'h0500, 2, 1, 8, 16, 7);
    epoch = !epoch;
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_mixed(60, 4'b1011);
    set_plan(16'h0480, 1, 1, 12, 32, 6);
    epoch = !epoch;
    run_mixed(40, 4'b1011);
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_mixed(120, 4'b1111);
    repeat (30) run_sweep(0);
    gap_max = 30;

    // Reset in mid-sweep
    run_sweep(2, 0, 10);
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_mixed(120, 4'b1111);

    repeat (60) @(posedge clk);
    finish();
  end

  task automatic finish();
    if (model.out_q.size() != 0) fail($sformatf("%0d outputs never came", model.out_q.size()));
    if (box_q.size() != 0) fail($sformatf("%0d box beats never came", box_q.size()));
    if (model.unknown_live) fail("model: a live hit depended on unknown data");
    if (hit_events != hits_seen) fail($sformatf("hit events %0d, hits %0d", hit_events, hits_seen));
    if (blank_events != model.blanked_batches) begin
      fail($sformatf("blanked events %0d, expected %0d", blank_events, model.blanked_batches));
    end
    for (int b = 0; b < BEAMS; b++) begin
      $display("tb_snr_beams: beam %0d hits %0d, blanked sweeps %0d, live sweeps %0d", b,
               beam_hits[b], beam_blanked[b], beam_live[b]);
      if (beam_hits[b] < 5) fail($sformatf("beam %0d: only %0d hits", b, beam_hits[b]));
      if (beam_blanked[b] < 3 || beam_live[b] < 20) fail($sformatf("beam %0d: too few sweeps", b));
    end
    if (stats_checked < 500) fail($sformatf("only %0d stats rows checked", stats_checked));
    if (same_beam_back_to_back < 40) fail("too few sweeps of one beam back to back");
    if (blank_while_other_live < 3) fail("no beam blanked while another was live");
    $display(
        "tb_snr_beams: box beats %0d, stats rows %0d, group states %0d, outputs %0d, hits %0d, blanked batches %0d, same beam back to back %0d",
        box_checked, stats_checked, state_checked, out_checked, hits_seen, blank_events,
        same_beam_back_to_back);
    o_done = 1;
  endtask

endmodule
