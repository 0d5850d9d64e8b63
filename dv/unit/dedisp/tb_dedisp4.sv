// Four-beam dedispersion bench at the test4 build, run beside the single-beam bench.
module tb_dedisp4 (
    output bit o_done,
    output int o_errors
);
  import igz_pkg::*;

  localparam string BENCH = "tb_dedisp4";
  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned NDM_MAX = TEST4_NDM;
  localparam int unsigned BEAMS = 4;
  localparam int unsigned TIERS = 1;
  localparam int unsigned NENG = NCHAN / CHAN_PER_BANK;
  localparam int unsigned CPS = (NENG < 4) ? NCHAN : 4 * CHAN_PER_BANK;
  localparam int unsigned REGION_DEPTH = DEPTH / BEAMS;
  localparam int unsigned REGION_WORDS = WORDS / BEAMS;
  localparam int unsigned BIG_DELAY = REGION_DEPTH - DELAY_MARGIN;  // 504
  localparam int unsigned MAX_PLANS = 16;
  localparam longint unsigned MAX_CYCLES = 4_000_000;

  // Full four-beam build: NDM 256 per beam
  localparam int unsigned FULL_NENG = FULL_NCHAN / CHAN_PER_BANK;
  localparam int unsigned FULL_BEAM_NDM = FULL_NDM / BEAMS;
  localparam int unsigned SPECTRUM_CYCLES = 6144;
  localparam int unsigned FULL_SAMPLE_GAP = SPECTRUM_CYCLES / (BEAMS * FULL_NCHAN);
  localparam int unsigned FULL_LIMIT = 12;
  localparam longint unsigned FULL_WINDOW_FIRST = 8;  // four periods of the four beams,
  localparam longint unsigned FULL_WINDOW_LAST = 24;  // once the plan load has caught up

  `include "dedisp_bench.svh"

  assign o_errors = errors;

  // ==========================================================================
  // SAMPLE SOURCE
  // ==========================================================================
  // Norm's credit rule is modelled: a beam starts a batch only while fewer
  // than four of its batches are between the source and a freed slot.
  byte   hist_x          [BEAMS][$];  // [batch][channel][lane] since reset
  tags_t hist_tags       [BEAMS][$];
  int    hist_plan       [BEAMS][$];
  int    expect_q        [BEAMS][$];  // batches waiting for their beats
  int    waiting_q       [BEAMS][$];  // staged batches not yet swept
  byte   build_x         [BEAMS][NCHAN*LANES];
  tags_t build_tags      [BEAMS];
  int    build_plan      [BEAMS];
  int    build_first_plan[BEAMS];
  int    lane_of         [BEAMS];
  time_t t_of            [BEAMS];
  int    outstanding     [BEAMS];
  bit    beam_on         [BEAMS];
  bit    over_credit     [BEAMS];  // batch in flight started past the credit
  int    src_beam = -1;  // beam of the sample in flight
  int    src_chan = 0;
  logic  src_epoch = 1'b0;
  int    src_plan = -1;
  int    next_plan = -1;
  int    seen_plan = -1;  // newest plan whose sweep has begun
  int unsigned src_valid_pct = 100;
  bit    src_on = 1'b0;
  int    pulse_at[longint];  // (beam, sample, channel) -> value
  longint unsigned accepted = 0;
  longint unsigned mixed_batches = 0;
  longint unsigned ready_low = 0;
  longint unsigned refused_over = 0;
  longint unsigned stall_events = 0;
  bit    credit_on = 1'b1;
  bit    stall_due = 1'b0;
  bit    rst_prev = 1'b0;
  bit    live = 1'b0;

  function automatic longint pulse_key(int b, int j, int c);
    return (longint'(b) << 40) | (longint'(j) * NCHAN + c);
  endfunction

  function automatic byte sample_value(int b, int c, int k);
    longint key = pulse_key(b, 4 * hist_tags[b].size() + k, c);
    if (pulse_at.exists(key)) return byte'(pulse_at[key]);
    return byte'($urandom_range(15, 0)) - 8;
  endfunction

  function automatic int pick_source_beam();
    int choices[$];
    for (int b = 0; b < BEAMS; b++) begin
      if (beam_on[b] && ((lane_of[b] != 0) || (outstanding[b] < int'(STAGE_SLOTS)) || !credit_on))
        choices.push_back(b);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1, 0)];
  endfunction

  task automatic present(int b);
    byte value;
    int  k;
    k = lane_of[b];
    // The plan switches at the first batch boundary of any beam
    if ((src_chan == 0) && (k == 0) && (next_plan >= 0)) begin
      src_plan    = next_plan;
      next_plan   = -1;
      src_epoch   = !src_epoch;
      shadow_plan = src_plan;
    end
    if ((src_chan == 0) && (k == 0)) over_credit[b] = (outstanding[b] >= int'(STAGE_SLOTS));
    value = sample_value(b, src_chan, k);
    build_x[b][src_chan*LANES+k] = value;
    drive_sample(value, src_chan, src_epoch, b, count_t'((64'(b) << 40) + 64'(t_of[b]) * 5 + 64'h77), t_of[b]);
  endtask

  task automatic advance();
    int b = src_beam;
    int k = lane_of[b];
    if (src_chan == 0) begin
      build_tags[b].count[k] = samp.count;
      build_tags[b].fill[k]  = samp.fill;
      build_tags[b].epoch    = samp.epoch;
      build_tags[b].beam     = beam_t'(b);
      build_tags[b].tier     = '0;
      build_plan[b]          = src_plan;
      if (k == 0) begin
        build_tags[b].t       = samp.t;
        build_tags[b].restart = samp.restart;
        build_first_plan[b]   = src_plan;
        outstanding[b]++;
      end else begin
        build_tags[b].restart = build_tags[b].restart | samp.restart;
      end
    end
    src_chan++;
    if (src_chan == NCHAN) begin
      src_chan = 0;
      src_beam = -1;
      lane_of[b]++;
      t_of[b]++;
      if (lane_of[b] == LANES) begin
        lane_of[b] = 0;
        for (int i = 0; i < int'(NCHAN * LANES); i++) hist_x[b].push_back(build_x[b][i]);
        hist_tags[b].push_back(build_tags[b]);
        hist_plan[b].push_back(build_plan[b]);
        expect_q[b].push_back(hist_tags[b].size() - 1);
        if (build_first_plan[b] != build_plan[b]) mixed_batches++;
        batch_staged(b, hist_tags[b].size() - 1);
      end
    end
  endtask

  always @(posedge clk) begin
    bit holding;
    if (!rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        hist_x[b].delete();
        hist_tags[b].delete();
        hist_plan[b].delete();
        expect_q[b].delete();
        waiting_q[b].delete();
        if (lane_of[b] != 0) t_of[b] = (t_of[b] + 7) & ~32'h3;
        lane_of[b] = 0;
        outstanding[b] = 0;
      end
      src_beam = -1;
      src_chan = 0;
      seen_plan = -1;
      samp_valid <= 1'b0;
      live = 1'b0;
    end else begin
      holding = samp_valid && !samp_ready;
      if (samp_valid && live && !samp_ready) begin
        if (over_credit[src_beam]) refused_over++;
        else ready_low++;
      end
      if (stall) stall_events++;
      if (stall != stall_due) fail($sformatf("stall event %0b where %0b was due", stall, stall_due));
      if (samp_valid && samp_ready) begin
        accepted++;
        advance();
      end
      for (int b = 0; b < BEAMS; b++) begin
        if (slot_free[b]) outstanding[b]--;
        if (outstanding[b] < 0) fail($sformatf("beam %0d freed more slots than it filled", b));
      end
      if (!holding) begin
        if (src_beam < 0 && src_on) src_beam = pick_source_beam();
        if (src_beam >= 0 && ($urandom_range(99, 0) < src_valid_pct)) present(src_beam);
        else samp_valid <= 1'b0;
      end
      live = 1'b1;
    end
    stall_due = rst_n && samp_valid && !samp_ready;
  end

  // ==========================================================================
  // SNR READY
  // ==========================================================================
  always @(posedge clk) drive_snr_ready();

  // ==========================================================================
  // SWEEP ORDER
  // ==========================================================================
  // A mirror of the choice: among the beams with a staged batch, those of
  // the front plan first, then round robin from the last beam swept.
  int              last_beam = BEAMS - 1;
  int              front_plan = -1;
  bit              copying = 1'b0;
  int              pred_prev = -1;
  bit              shown = 1'b0;
  int              sweep_beam = -1;
  int              wait_sweeps[BEAMS];
  longint unsigned order_checks = 0;
  longint unsigned old_first_checks = 0;
  longint unsigned sweeps_of[BEAMS];
  longint unsigned frees_of[BEAMS];
  int              worst_wait = 0;

  // A slot being copied stays staged until the end of its write phase
  function automatic bit nothing_staged();
    for (int b = 0; b < BEAMS; b++) if (waiting_q[b].size() != 0) return 1'b0;
    return !copying && !write_done;
  endfunction

  function automatic void batch_staged(int b, int m);
    if (nothing_staged()) front_plan = hist_plan[b][m];
    if (waiting_q[b].size() == 0) wait_sweeps[b] = 0;
    waiting_q[b].push_back(m);
  endfunction

  function automatic int predict();
    bit front_waiting = 1'b0;
    for (int b = 0; b < BEAMS; b++) begin
      if (waiting_q[b].size() != 0 && hist_plan[b][waiting_q[b][0]] == front_plan) front_waiting = 1'b1;
    end
    for (int step = 1; step <= BEAMS; step++) begin
      int b = (last_beam + step) % BEAMS;
      if (waiting_q[b].size() != 0 && (!front_waiting || hist_plan[b][waiting_q[b][0]] == front_plan))
        return b;
    end
    return -1;
  endfunction

  // The choice is registered from the state of the cycle before it is shown
  int pred_cur = -1;

  always @(negedge clk) begin
    pred_prev = pred_cur;
    pred_cur  = predict();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // A sweep cut by reset in its write phase frees no slot
      if (copying) sweeps_of[sweep_beam]--;
      last_beam = BEAMS - 1;
      front_plan = -1;
      copying = 1'b0;
      shown = 1'b0;
      sweep_beam = -1;
    end else begin
      if (staged && !shown) begin
        shown = 1'b1;
        order_checks++;
        if (int'(stage_tags.beam) != pred_prev)
          fail($sformatf("beam %0d offered for a sweep where beam %0d was due", stage_tags.beam, pred_prev));
      end
      if (sweep_start) begin
        int b;
        int m;
        b = int'(sweep_tags.beam);
        if (waiting_q[b].size() == 0) begin
          fail($sformatf("sweep of beam %0d with no batch staged", b));
        end else begin
          m = waiting_q[b].pop_front();
          if (sweep_tags != hist_tags[b][m]) fail($sformatf("beam %0d sweep not of its oldest batch %0d", b, m));
          // Old plan first, checked over every staged batch
          for (int c = 0; c < BEAMS; c++) begin
            for (int i = 0; i < waiting_q[c].size(); i++) begin
              if (hist_plan[c][waiting_q[c][i]] < hist_plan[b][m])
                fail($sformatf("new-plan batch of beam %0d swept before an old one of beam %0d", b, c));
              else if (hist_plan[c][waiting_q[c][i]] > hist_plan[b][m])
                old_first_checks++;
            end
          end
          // Fairness: a beam with a staged batch of the same plan waits at most three sweeps
          for (int c = 0; c < BEAMS; c++) begin
            if (c != b && waiting_q[c].size() != 0 && hist_plan[c][waiting_q[c][0]] == hist_plan[b][m]) begin
              wait_sweeps[c]++;
              if (wait_sweeps[c] > worst_wait) worst_wait = wait_sweeps[c];
              if (wait_sweeps[c] > int'(BEAMS) - 1)
                fail($sformatf("beam %0d waited %0d sweeps", c, wait_sweeps[c]));
            end
          end
          wait_sweeps[b] = 0;
          front_plan = hist_plan[b][m];
          seen_plan = hist_plan[b][m];
        end
        last_beam = b;
        sweep_beam = b;
        copying = 1'b1;
        shown = 1'b0;
        sweeps_of[b]++;
      end
      if (write_done) copying = 1'b0;

      // One slot freed per sweep, for the beam swept, with the write phase's end
      for (int b = 0; b < BEAMS; b++) begin
        if (slot_free[b]) frees_of[b]++;
        if (slot_free[b] != (write_done && (b == sweep_beam)))
          fail($sformatf("slot_free[%0d] %0b with write_done %0b for beam %0d", b, slot_free[b],
                         write_done, sweep_beam));
      end
    end
  end

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  int              cur_beam = -1;
  int              cur_batch = -1;
  int              cur_index = 0;
  bit              cur_defined = 1'b0;
  longint unsigned checked = 0;
  longint unsigned unchecked = 0;
  longint unsigned beats = 0;
  longint unsigned deep_sweeps = 0;
  int              pulse_beam = -1;
  int              pulse_batch = -1;
  int              pulse_lane = 0;
  int              pulse_dm = 0;
  int              pulse_plan = -1;
  bit              pulse_seen = 1'b0;

  function automatic int expected_sample(int b, int m, int k, int p, int d, output bit defined);
    int total = 0;
    defined = 1'b1;
    for (int c = 0; c < NCHAN; c++) begin
      int j = 4 * m + k - delay_of(p, c, d);
      if (j < 0) defined = 1'b0;
      else total += int'(hist_x[b][((j/4)*NCHAN+c)*LANES+(j%4)]);
    end
    return total;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dd_valid) begin
      int p;
      int d;
      int ndm;
      int b;
      beats++;
      if (dd.first_dm) begin
        if (cur_batch >= 0) fail($sformatf("sweep of beam %0d cut short", cur_beam));
        b = int'(dd.tags.beam);
        if (expect_q[b].size() == 0) $fatal(1, "tb_dedisp4: beats of beam %0d with no batch", b);
        cur_beam = b;
        cur_batch = expect_q[b].pop_front();
        cur_index = 0;
        cur_defined = 1'b1;
      end
      if (cur_batch < 0) begin
        fail("beat outside a sweep");
      end else begin
        b   = cur_beam;
        p   = hist_plan[b][cur_batch];
        ndm = int'(plan_ndm[p]);
        d   = cur_index;  // every sweep runs up
        if (int'(dd.dm) != d)
          fail($sformatf("beam %0d batch %0d trial %0d has DM %0d", b, cur_batch, cur_index, dd.dm));
        if (dd.first_dm != (cur_index == 0)) fail($sformatf("first_dm wrong at DM %0d", d));
        if (dd.last_dm != (cur_index == ndm - 1)) fail($sformatf("last_dm wrong at DM %0d", d));
        if (dd.tags != hist_tags[b][cur_batch]) fail($sformatf("beam %0d batch %0d tags differ", b, cur_batch));
        for (int k = 0; k < LANES; k++) begin
          bit defined;
          int want;
          want = expected_sample(b, cur_batch, k, p, d, defined);
          if (defined) begin
            checked++;
            if (int'(dd_t'(dd.sample[k])) != want)
              fail($sformatf("beam %0d batch %0d DM %0d lane %0d: got %0d, expected %0d", b, cur_batch, d,
                             k, dd_t'(dd.sample[k]), want));
          end else begin
            unchecked++;
            cur_defined = 1'b0;
          end
          if ((b == pulse_beam) && (cur_batch == pulse_batch) && (k == pulse_lane) && (d == pulse_dm) && (p == pulse_plan)) begin
            pulse_seen = 1'b1;
            if (int'(dd_t'(dd.sample[k])) != 7 * int'(NCHAN)) fail("pulse across the region wrap lost");
          end
        end
        cur_index++;
        if (cur_index == ndm) begin
          if (cur_defined && (plan_max[p] == BIG_DELAY)) deep_sweeps++;
          cur_batch = -1;
        end
      end
    end
    if (!rst_n) cur_batch = -1;
  end

  // ==========================================================================
  // SWEEP TIMING
  // ==========================================================================
  bit              expect_back_to_back = 1'b0;
  bit              back_to_back_armed = 1'b0;
  longint unsigned last_start = 0;
  int              back_to_back_checks = 0;
  int              beams_back_to_back[BEAMS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (sweep_event != sweep_start) fail("sweep event apart from the sweep start");
      if (sweep_start) begin
        if (expect_back_to_back && back_to_back_armed) begin
          int want;
          want = int'(CPS) + 4 + 16 * int'(plan_ndm[seen_plan]);
          back_to_back_checks++;
          beams_back_to_back[sweep_tags.beam]++;
          if (cycle - last_start != longint'(want))
            fail($sformatf("sweeps %0d cycles apart, expected %0d", cycle - last_start, want));
        end
        back_to_back_armed = expect_back_to_back;
        last_start = cycle;
      end
    end else begin
      back_to_back_armed = 1'b0;
    end
  end

  `include "dedisp_full.svh"

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  function automatic int fewest_batches();
    int least = 1 << 30;
    for (int b = 0; b < BEAMS; b++) if (beam_on[b] && hist_tags[b].size() < least) least = hist_tags[b].size();
    return least;
  endfunction

  function automatic bit all_swept();
    for (int b = 0; b < BEAMS; b++) if (expect_q[b].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    int p_first;
    int p_second;
    int p_third;
    int p_deep;
    int p_deep_wide;
    int staged_before;

    o_done = 1'b0;
    samp_valid = 1'b0;
    samp = '0;
    snr_ready = 1'b0;
    for (int b = 0; b < BEAMS; b++) begin
      beam_on[b] = 1'b1;
      t_of[b] = time_t'($urandom_range(1000, 0) * 4);
      lane_of[b] = 0;
      outstanding[b] = 0;
      over_credit[b] = 1'b0;
      wait_sweeps[b] = 0;
      sweeps_of[b] = 0;
      frees_of[b] = 0;
      beams_back_to_back[b] = 0;
    end

    // Full build plan: a quarter of NDM_MAX per beam with short delays
    full_setup();

    p_first = new_plan(16, 0, 60, 1'b0);
    p_second = new_plan(32, $urandom_range(3000, 1), 200, 1'b1);
    p_third = new_plan(16, $urandom_range(3000, 1), 120, 1'b1);
    p_deep = new_plan(16, 0, BIG_DELAY, 1'b1);
    p_deep_wide = new_plan(32, $urandom_range(5000, 100), BIG_DELAY, 1'b1);

    leave_reset();

    // Interleaved beams with random gaps and snr ready
    next_plan = p_first;
    src_valid_pct = 50;
    snr_ready_pct = 80;
    src_on = 1'b1;
    wait_batches(10);
    src_on = 1'b0;
    drain();

    // Batches staged in every beam behind snr, then a plan switch: batches of
    // both epochs wait in several beams, and the old ones must go first
    src_on = 1'b1;
    snr_ready_pct = 0;
    src_valid_pct = 100;
    wait_batches(2);
    switch_plan(p_second);
    wait_cycles(int'(NCHAN * LANES) * 12);
    snr_ready_pct = 100;
    wait_batches(4);

    // Back to back: staging full in all beams, sweeps start at the earliest cycle
    snr_ready_pct = 0;
    wait_cycles(int'(NCHAN * LANES) * 20);
    for (int b = 0; b < BEAMS; b++) begin
      if (outstanding[b] != int'(STAGE_SLOTS))
        fail($sformatf("beam %0d has %0d of %0d slots in use", b, outstanding[b], STAGE_SLOTS));
    end
    expect_back_to_back = 1'b1;
    snr_ready_pct = 100;
    src_on = 1'b0;
    wait_cycles(6 * (int'(CPS) + 8 + 16 * 32));
    expect_back_to_back = 1'b0;
    src_on = 1'b1;
    src_valid_pct = 80;

    // Beams stop and restart
    switch_plan(p_third);
    beam_on[2] = 1'b0;
    wait_batches(5);
    beam_on[0] = 1'b0;
    beam_on[2] = 1'b1;
    wait_batches(5);
    beam_on[0] = 1'b1;
    wait_batches(4);

    // Beam 0 alone and past its credit: staging refuses its next batch until
    // a sweep frees one of its slots
    for (int b = 1; b < BEAMS; b++) beam_on[b] = 1'b0;
    credit_on = 1'b0;
    snr_ready_pct = 0;
    src_valid_pct = 100;
    while (refused_over < 200) @(posedge clk);
    if (stall_events == 0) fail("no stall event while beam 0 was refused");
    snr_ready_pct = 100;
    wait_cycles(2000);
    credit_on = 1'b1;
    for (int b = 1; b < BEAMS; b++) beam_on[b] = 1'b1;
    wait_batches(2);

    // Reset during a sweep, with the source running on
    while (!rd_valid) @(posedge clk);
    wait_cycles($urandom_range(150, 10));
    do_reset($urandom_range(4, 1));

    // Deepest delay over more than one lap of every region, and a pulse in
    // beam 1 whose track crosses its region's word 0
    pulse_beam = 1;
    pulse_batch = REGION_WORDS + 6;
    pulse_lane = 2;
    pulse_dm = 9;
    pulse_plan = p_deep;
    for (int c = 0; c < NCHAN; c++) begin
      int j;
      j = 4 * pulse_batch + pulse_lane - delay_of(p_deep, c, pulse_dm);
      pulse_at[pulse_key(pulse_beam, j, c)] = 7;
    end
    switch_plan(p_deep);
    src_valid_pct = 90;
    snr_ready_pct = 90;
    wait_batches(REGION_WORDS + 12);
    switch_plan(p_deep_wide);
    wait_batches(6);
    src_on = 1'b0;
    drain();
    wait_cycles(50);

    // Full build measurement over whole periods of the four beams
    while (f_sweeps < 25) @(posedge clk);
    begin
      real occupancy;
      occupancy = full_occupancy();
      $display("tb_dedisp4: full build sweep busy for %0d cycles per batch at %0d DMs per beam", f_sweep_len, FULL_BEAM_NDM);
      $display("tb_dedisp4: full build occupancy %0.2f%% (%0d of %0d cycles), four beams at one spectrum per %0d cycles each, target 70%%",
               occupancy, f_window_busy_end, f_window, SPECTRUM_CYCLES);
      $display("tb_dedisp4: full build, %0d samples checked", f_checked);
      if (occupancy > 70.0) fail("full build occupancy above the target");
      if (f_sweep_len != longint'(4 * CHAN_PER_BANK + 4 + 16 * FULL_BEAM_NDM))
        fail($sformatf("full build sweep of %0d cycles", f_sweep_len));
      if (f_checked < 4 * FULL_BEAM_NDM * 12) fail("too few full build samples checked");
    end

    $display("tb_dedisp4: %0d samples taken, %0d beats, %0d samples checked, %0d undefined after reset", accepted,
             beats, checked, unchecked);
    $display("tb_dedisp4: sweeps per beam %0d %0d %0d %0d, slots freed %0d %0d %0d %0d", sweeps_of[0], sweeps_of[1],
             sweeps_of[2], sweeps_of[3], frees_of[0], frees_of[1], frees_of[2], frees_of[3]);
    $display("tb_dedisp4: %0d choices checked, %0d old-before-new pairs, longest wait %0d sweeps, %0d mixed-epoch batches",
             order_checks, old_first_checks, worst_wait, mixed_batches);
    $display("tb_dedisp4: %0d offers past the credit refused, %0d stall events", refused_over, stall_events);
    $display("tb_dedisp4: %0d back-to-back gaps checked, %0d whole sweeps at the deepest delay, %0d batches in beam 1",
             back_to_back_checks, deep_sweeps, hist_tags[1].size());
    if (ready_low != 0) fail($sformatf("staging refused %0d offers within credit", ready_low));
    for (int b = 0; b < BEAMS; b++) begin
      if (frees_of[b] != sweeps_of[b]) fail($sformatf("beam %0d swept %0d times, freed %0d slots", b,
                                                      sweeps_of[b], frees_of[b]));
      if (beams_back_to_back[b] == 0) fail($sformatf("beam %0d never swept back to back", b));
    end
    if (checked < 20000) fail("too few samples checked");
    if (old_first_checks == 0) fail("no old-epoch batch waited beside a new one");
    if (mixed_batches == 0) fail("no batch was caught by a switch in mid-batch");
    if (back_to_back_checks < 3) fail("too few back-to-back sweeps");
    if (deep_sweeps < 8) fail("too few whole sweeps at the deepest delay");
    if (hist_tags[1].size() <= int'(REGION_WORDS)) fail("beam 1 region never wrapped");
    if (!pulse_seen) fail("the pulse beat never came");
    o_done = 1'b1;
  end

endmodule
