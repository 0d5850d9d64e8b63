module tb_dedisp;
  import igz_pkg::*;

  localparam string BENCH = "tb_dedisp";
  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned NDM_MAX = TEST_NDM;
  localparam int unsigned BEAMS = 1;
  localparam int unsigned TIERS = 1;
  localparam int unsigned NENG = NCHAN / CHAN_PER_BANK;
  localparam int unsigned CPS = (NENG < 4) ? NCHAN : 4 * CHAN_PER_BANK;
  localparam int unsigned REGION_DEPTH = DEPTH;
  localparam int unsigned MAX_PLANS = 32;
  localparam int unsigned MAX_CYCLES = 2_000_000;
  localparam int unsigned BIG_DELAY = DEPTH - DELAY_MARGIN;  // 2,040

  // Full build, occupancy only
  localparam int unsigned FULL_NENG = FULL_NCHAN / CHAN_PER_BANK;
  localparam int unsigned FULL_BEAM_NDM = FULL_NDM;
  localparam int unsigned SPECTRUM_CYCLES = 6144;
  localparam int unsigned FULL_SAMPLE_GAP = SPECTRUM_CYCLES / FULL_NCHAN;
  localparam int unsigned FULL_LIMIT = 12;  // largest delay of the full build's plan
  localparam longint unsigned FULL_WINDOW_FIRST = 1;
  localparam longint unsigned FULL_WINDOW_LAST = 64'hFFFF_FFFF;  // up to the last sweep seen

  `include "dedisp_bench.svh"

  // ==========================================================================
  // FOUR-BEAM BUILD, RUN ALONGSIDE
  // ==========================================================================
  bit four_done;
  int four_errors;
  bit tiers_done;  // the tiered bench sits at the end, so the seeds above stay
  int tiers_errors;

  tb_dedisp4 u_four (
      .o_done  (four_done),
      .o_errors(four_errors)
  );

  // ==========================================================================
  // SAMPLE SOURCE
  // ==========================================================================
  byte hist_x[$];  // [batch][channel][lane] since reset
  tags_t hist_tags[$];
  int hist_plan[$];
  int expect_q[$];  // batches waiting for their sweep
  byte build_x[NCHAN*LANES];
  tags_t build_tags;
  int src_chan = 0;
  int src_lane = 0;
  time_t src_t = 0;
  logic src_epoch = 1'b0;
  int src_plan = -1;
  int next_plan = -1;  // taken at the next batch boundary
  int seen_plan = -1;  // newest plan whose sweep has begun
  int unsigned src_valid_pct = 100;
  bit src_on = 1'b0;
  int pulse_at[longint];  // sample index * NCHAN + channel -> value
  longint unsigned accepted = 0;
  longint unsigned stall_cycles = 0;

  function automatic byte sample_value(int batch, int c, int k);
    longint key = (longint'(4 * batch + k)) * NCHAN + c;
    if (pulse_at.exists(key)) return byte'(pulse_at[key]);
    return byte'($urandom_range(15, 0)) - 8;
  endfunction

  task automatic present_sample();
    byte value;
    if ((src_chan == 0) && (src_lane == 0) && (next_plan >= 0)) begin
      src_plan    = next_plan;
      next_plan   = -1;
      src_epoch   = !src_epoch;
      shadow_plan = src_plan;
    end
    value = sample_value(hist_tags.size(), src_chan, src_lane);
    build_x[src_chan*LANES+src_lane] = value;
    drive_sample(value, src_chan, src_epoch, 0, count_t'(64'(src_t) * 3 + 64'h1234_0000_0000), src_t);
  endtask

  // Batch boundary bookkeeping after a transfer
  task automatic advance_source();
    if (src_chan == 0) begin
      build_tags.count[src_lane] = samp.count;
      build_tags.fill[src_lane]  = samp.fill;
      if (src_lane == 0) begin
        build_tags.t       = samp.t;
        build_tags.epoch   = samp.epoch;
        build_tags.restart = samp.restart;
      end else begin
        build_tags.restart = build_tags.restart | samp.restart;
      end
    end
    src_chan++;
    if (src_chan == NCHAN) begin
      src_chan = 0;
      src_lane++;
      src_t++;
      if (src_lane == LANES) begin
        src_lane = 0;
        foreach (build_x[i]) hist_x.push_back(build_x[i]);
        hist_tags.push_back(build_tags);
        hist_plan.push_back(src_plan);
        expect_q.push_back(hist_tags.size() - 1);
      end
    end
  endtask

  // In reset the source state restarts and a channel 0, lane 0 sample is
  // offered. It waits through the first cycle after reset and is taken in
  // the second.
  always @(posedge clk) begin
    bit holding;
    if (!rst_n) begin
      hist_x.delete();
      hist_tags.delete();
      hist_plan.delete();
      expect_q.delete();
      seen_plan = -1;
      if ((src_chan != 0) || (src_lane != 0)) begin
        src_chan = 0;
        src_lane = 0;
        src_t = (src_t + 7) & ~32'h3;
      end
      if (src_on) present_sample();
      else samp_valid <= 1'b0;
    end else begin
      holding = samp_valid && !samp_ready;
      if (holding) stall_cycles++;
      if (samp_valid && samp_ready) begin
        accepted++;
        advance_source();
      end
      if (!holding) begin
        if (src_on && ($urandom_range(99, 0) < src_valid_pct)) present_sample();
        else samp_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // SNR READY
  // ==========================================================================
  always @(posedge clk) drive_snr_ready();

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  int              cur_batch = -1;
  int              cur_index = 0;
  bit              cur_up = 1'b1;
  int              last_swept_plan = -1;
  int              sweeps_since_load = 0;
  longint unsigned checked = 0;
  longint unsigned unchecked = 0;
  longint unsigned beats = 0;
  longint unsigned sweeps_up = 0;
  longint unsigned sweeps_down = 0;
  longint unsigned deep_sweeps_up = 0;  // whole sweeps checked at the deepest delay
  longint unsigned deep_sweeps_down = 0;
  bit              cur_defined = 1'b0;
  int              pulse_batch = -1;
  int              pulse_lane = 0;
  int              pulse_dm = 0;
  bit              pulse_seen = 1'b0;

  function automatic int expected_sample(int m, int k, int p, int d, output bit defined);
    int total = 0;
    defined = 1'b1;
    for (int c = 0; c < NCHAN; c++) begin
      int j = 4 * m + k - delay_of(p, c, d);
      if (j < 0) begin
        defined = 1'b0;
      end else begin
        total += int'(hist_x[((j/4)*NCHAN+c)*LANES+(j%4)]);
      end
    end
    return total;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dd_valid) begin
      int p;
      int d;
      int ndm;
      beats++;
      if (dd.first_dm) begin
        if (cur_batch >= 0)
          fail($sformatf(
               "sweep of batch %0d cut short at trial %0d", cur_batch, cur_index));
        if (expect_q.size() == 0) $fatal(1, "tb_dedisp: a sweep with no staged batch");
        cur_batch = expect_q.pop_front();
        cur_index = 0;
        cur_defined = 1'b1;
        p = hist_plan[cur_batch];
        if (p != last_swept_plan) sweeps_since_load = 0;
        else sweeps_since_load++;
        last_swept_plan = p;
        cur_up = (sweeps_since_load % 2 == 0);
        if (cur_up) sweeps_up++;
        else sweeps_down++;
        seen_plan = p;
      end
      if (cur_batch < 0) begin
        fail("beat outside a sweep");
      end else begin
        p   = hist_plan[cur_batch];
        ndm = int'(plan_ndm[p]);
        d   = cur_up ? cur_index : ndm - 1 - cur_index;
        if (int'(dd.dm) != d)
          fail($sformatf(
               "batch %0d trial %0d has DM %0d, expected %0d",
               cur_batch,
               cur_index,
               dd.dm,
               d
               ));
        if (dd.first_dm != (cur_index == 0))
          fail($sformatf("first_dm wrong at DM %0d", d));
        if (dd.last_dm != (cur_index == ndm - 1))
          fail($sformatf("last_dm wrong at DM %0d", d));
        if (dd.tags != hist_tags[cur_batch])
          fail($sformatf("batch %0d tags differ", cur_batch));
        for (int k = 0; k < LANES; k++) begin
          bit defined;
          int want;
          want = expected_sample(cur_batch, k, p, d, defined);
          if (defined) begin
            checked++;
            if (int'(dd_t'(dd.sample[k])) != want) begin
              fail($sformatf(
                   "batch %0d DM %0d lane %0d: got %0d, expected %0d",
                   cur_batch,
                   d,
                   k,
                   dd_t'(dd.sample[k]),
                   want
                   ));
            end
          end else begin
            unchecked++;
            cur_defined = 1'b0;
          end
          if ((cur_batch == pulse_batch) && (k == pulse_lane) && (d == pulse_dm)) begin
            pulse_seen = 1'b1;
            if (int'(dd_t'(dd.sample[k])) != 7 * int'(NCHAN))
              fail("pulse across the wrap lost");
          end
        end
        cur_index++;
        if (cur_index == ndm) begin
          if (cur_defined && (plan_max[p] == BIG_DELAY)) begin
            if (cur_up) deep_sweeps_up++;
            else deep_sweeps_down++;
          end
          cur_batch = -1;
        end
      end
    end
    if (!rst_n) begin
      cur_batch = -1;
      last_swept_plan = -1;
    end
  end

  // ==========================================================================
  // SWEEP TIMING AND EVENTS
  // ==========================================================================
  longint unsigned stall_events = 0;
  longint unsigned last_start = 0;
  longint unsigned start_gap = 0;
  int              back_to_back_checks = 0;
  bit              expect_back_to_back = 1'b0;
  bit              back_to_back_armed = 1'b0;
  bit              stall_due = 1'b0;
  bit              rst_prev = 1'b1;

  longint unsigned aligned_reads = 0;
  longint unsigned unaligned_reads = 0;
  longint unsigned zero_delay_reads = 0;

  always @(posedge clk) begin
    if (rst_n && rd_valid) begin
      for (int e = 0; e < NENG; e++) begin
        if (rd_delay[e] == '0) zero_delay_reads++;
        if (rd_delay[e][1:0] == 2'b00) aligned_reads++;
        else unaligned_reads++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (stall) stall_events++;
      if (stall != stall_due)
        fail($sformatf("stall event %0b where %0b was due", stall, stall_due));
      if (sweep_event != sweep_start) fail("sweep event apart from the sweep start");
      if (sweep_start) begin
        start_gap = cycle - last_start;
        if (expect_back_to_back && back_to_back_armed) begin
          int want;
          want = int'(CPS) + 4 + 16 * int'(plan_ndm[last_swept_plan]);
          back_to_back_checks++;
          if (start_gap != longint'(want))
            fail($sformatf("sweeps %0d cycles apart, expected %0d", start_gap, want));
        end
        back_to_back_armed = expect_back_to_back;
        last_start = cycle;
      end
    end else begin
      back_to_back_armed = 1'b0;
    end
    // Ready may still be high at the edge that starts reset
    if (!rst_prev && samp_ready) fail("ready high in reset or in the cycle after it");
    rst_prev = rst_n;
    stall_due = rst_n && samp_valid && !samp_ready;
  end

  `include "dedisp_full.svh"

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  function automatic int fewest_batches();
    return hist_tags.size();
  endfunction

  function automatic bit all_swept();
    return expect_q.size() == 0;
  endfunction

  int resets_taken = 0;

  task automatic reset_and_take(int p);
    next_plan = p;
    do_reset($urandom_range(4, 1));
    @(posedge clk);
    if (samp_valid && samp_ready) fail("a sample was taken in the first cycle after reset");
    @(posedge clk);
    if (samp_valid && samp_ready) resets_taken++;
  endtask

  initial begin
    int p_zero;
    int p_wide;
    int p_mid;
    int p_deep;
    int p_deep_up;
    longint unsigned stalls_before;
    real occupancy;

    samp_valid = 1'b0;
    samp = '0;
    snr_ready = 1'b0;

    // Full build plan: NDM 1,024 with short delays, so that its few batches
    // are checked whole
    full_setup();

    p_zero = new_plan(16, 0, 60, 1'b0);
    p_wide = new_plan(64, $urandom_range(2000, 1), 40, 1'b0);
    p_mid = new_plan(32, $urandom_range(4000, 1), 120, 1'b1);
    p_deep = new_plan(16, 0, BIG_DELAY, 1'b1);
    p_deep_up = new_plan(16, $urandom_range(5000, 100), BIG_DELAY, 1'b1);

    leave_reset();

    // DM 0 with DM0 = 0, NDM 16, random gaps and snr ready
    next_plan = p_zero;
    src_valid_pct = 70;
    snr_ready_pct = 80;
    src_on = 1'b1;
    wait_batches(12);

    // Plan switches between batches, aligned and unaligned windows
    switch_plan(p_wide);
    wait_batches(6);
    switch_plan(p_mid);
    wait_batches(6);

    // Staging full: snr holds the sweeps off while the source keeps offering
    snr_ready_pct = 0;
    src_valid_pct = 100;
    stalls_before = stall_cycles;
    wait_cycles(3000);
    if (samp_ready) fail("staging not full after the stall");
    if (stall_cycles == stalls_before) fail("source never stalled");

    // Back to back: with staging full every sweep starts at the earliest cycle
    expect_back_to_back = 1'b1;
    snr_ready_pct = 100;
    src_on = 1'b0;
    wait_cycles(3 * (CPS + 8 + 16 * 32));
    expect_back_to_back = 1'b0;
    drain();
    if (back_to_back_checks < 3)
      fail($sformatf("only %0d back-to-back sweeps", back_to_back_checks));

    // Reset in the read phase, the plan load and the write phase, each with a
    // sample offered from the first cycle after it
    src_on = 1'b1;
    src_valid_pct = 100;
    snr_ready_pct = 100;
    wait_batches(2);
    while (!(busy && rd_valid)) @(posedge clk);
    wait_cycles($urandom_range(200, 20));
    reset_and_take(p_mid);
    while (!coef_rd_en) @(posedge clk);
    wait_cycles($urandom_range(250, 0));
    reset_and_take(p_wide);
    while (!sweep_start) @(posedge clk);
    wait_cycles($urandom_range(CPS + 2, 0));
    reset_and_take(p_deep);
    if (resets_taken != 3)
      fail($sformatf("%0d of 3 resets took a sample in the second cycle", resets_taken));

    // Deepest delay at NDM 16 over more than one lap of the buffer, with a
    // pulse whose track crosses the word wrap
    pulse_batch = WORDS + 8;
    pulse_lane = 1;
    pulse_dm = 11;
    for (int c = 0; c < NCHAN; c++) begin
      int j;
      j = 4 * pulse_batch + pulse_lane - delay_of(p_deep, c, pulse_dm);
      pulse_at[longint'(j)*NCHAN+c] = 7;
    end
    src_valid_pct = 90;
    snr_ready_pct = 90;
    wait_batches(WORDS + 16);
    switch_plan(p_deep_up);
    wait_batches(8);
    src_on = 1'b0;
    drain();
    if (!pulse_seen) fail("the pulse beat never came");

    // Full build measurement needs several batches at the real rate
    while (f_sweeps < 5) @(posedge clk);
    occupancy = full_occupancy();
    $display("tb_dedisp: full build sweep busy for %0d cycles per batch at %0d DMs", f_sweep_len,
             FULL_NDM);
    $display(
        "tb_dedisp: full build occupancy %0.2f%% (%0d of %0d cycles) at one spectrum per %0d cycles, target 70%%",
        occupancy, f_window_busy_end, f_window, SPECTRUM_CYCLES);
    if (occupancy > 70.0) fail("occupancy above the target");
    if (f_beats < (f_sweeps - 1) * FULL_NDM) fail("full build lost beats");
    $display("tb_dedisp: full build, %0d samples checked", f_checked);
    if (f_checked < 4 * FULL_NDM * 3) fail("too few full build samples checked");

    $display(
        "tb_dedisp: %0d samples taken, %0d beats, %0d samples checked, %0d undefined after reset",
        accepted, beats, checked, unchecked);
    $display("tb_dedisp: %0d sweeps up, %0d down, %0d back-to-back gaps checked, %0d stall events",
             sweeps_up, sweeps_down, back_to_back_checks, stall_events);
    $display("tb_dedisp: %0d aligned reads (%0d at delay 0), %0d unaligned", aligned_reads,
             zero_delay_reads, unaligned_reads);
    $display("tb_dedisp: deepest delay, whole sweeps checked: %0d up, %0d down", deep_sweeps_up,
             deep_sweeps_down);
    if (checked < 10000) fail("too few samples checked");
    if (zero_delay_reads == 0 || unaligned_reads == 0) fail("window cases missed");
    if (deep_sweeps_up < 3 || deep_sweeps_down < 3)
      fail("too few whole sweeps at the deepest delay");
    if (sweeps_down < 3 || sweeps_up < 3) fail("too few sweeps each way");
    wait (four_done);
    errors += four_errors;
    wait (tiers_done);
    errors += tiers_errors;
    if (errors != 0) $fatal(1, "tb_dedisp: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // TIERED BUILD, RUN ALONGSIDE
  // ==========================================================================
  tb_dedispt u_tiers (
      .o_done  (tiers_done),
      .o_errors(tiers_errors)
  );

endmodule
