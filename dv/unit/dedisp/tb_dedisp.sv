module tb_dedisp;
  import igz_pkg::*;

  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned NDM_MAX = TEST_NDM;
  localparam int unsigned NENG = NCHAN / CHAN_PER_BANK;
  localparam int unsigned CPS = (NENG < 4) ? NCHAN : 4 * CHAN_PER_BANK;
  localparam int unsigned MAX_PLANS = 32;
  localparam int unsigned MAX_CYCLES = 2_000_000;
  localparam int unsigned BIG_DELAY = DEPTH - DELAY_MARGIN;  // 2,040

  // Full build, occupancy only
  localparam int unsigned FULL_NENG = FULL_NCHAN / CHAN_PER_BANK;
  localparam int unsigned SPECTRUM_CYCLES = 6144;
  localparam int unsigned FULL_SAMPLE_GAP = SPECTRUM_CYCLES / FULL_NCHAN;
  localparam int unsigned FULL_LIMIT = 12;  // largest delay of the full build's plan

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // ==========================================================================
  // CLOCK, RESET, WATCHDOG
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic full_rst_n = 1'b0;  // the full build is never reset in mid-run
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "tb_dedisp: watchdog, no end after %0d cycles", MAX_CYCLES);
    end
  end

  // ==========================================================================
  // TEST BUILD UNDER TEST
  // ==========================================================================
  logic                             samp_valid;
  logic                             samp_ready;
  samp_t                            samp;
  logic                             staged;
  tags_t                            stage_tags;
  logic                             sweep_start;
  logic                             write_done;
  logic                             rd_valid;
  logic     [NENG-1:0][DELAY_W-1:0] rd_delay;
  side_t                            rd_side;
  logic                             win_valid;
  logic     [NENG-1:0][       15:0] win;
  side_t                            win_side;
  logic                             stall;
  tags_t                            sweep_tags;
  logic                             snr_ready;
  plan_t                            plan;
  logic                             coef_rd_en;
  chan_t                            coef_rd_addr;
  coef_t                            coef_rd_data;
  logic                             busy;
  logic                             sweep_event;
  logic                             dd_valid;
  dd_beat_t                         dd;

  igz_dbuf #(
      .NCHAN(NCHAN)
  ) u_dbuf (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_samp_valid (samp_valid),
      .o_samp_ready (samp_ready),
      .i_samp       (samp),
      .o_staged     (staged),
      .o_stage_tags (stage_tags),
      .i_sweep_start(sweep_start),
      .o_write_done (write_done),
      .i_rd_valid   (rd_valid),
      .i_rd_delay   (rd_delay),
      .i_rd_side    (rd_side),
      .o_win_valid  (win_valid),
      .o_win        (win),
      .o_win_side   (win_side),
      .o_stall      (stall)
  );

  igz_dly #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX)
  ) u_dly (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_staged      (staged),
      .i_stage_tags  (stage_tags),
      .o_sweep_start (sweep_start),
      .i_write_done  (write_done),
      .o_rd_valid    (rd_valid),
      .o_rd_delay    (rd_delay),
      .o_rd_side     (rd_side),
      .o_sweep_tags  (sweep_tags),
      .i_snr_ready   (snr_ready),
      .i_plan        (plan),
      .o_coef_rd_en  (coef_rd_en),
      .o_coef_rd_addr(coef_rd_addr),
      .i_coef_rd_data(coef_rd_data),
      .o_busy        (busy),
      .o_sweep       (sweep_event)
  );

  igz_sum #(
      .NCHAN(NCHAN)
  ) u_sum (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_win_valid (win_valid),
      .i_win       (win),
      .i_win_side  (win_side),
      .i_sweep_tags(sweep_tags),
      .o_dd_valid  (dd_valid),
      .o_dd        (dd)
  );

  // ==========================================================================
  // FOUR-BEAM BUILD, RUN ALONGSIDE
  // ==========================================================================
  bit four_done;
  int four_errors;

  tb_dedisp4 u_four (
      .o_done  (four_done),
      .o_errors(four_errors)
  );

  // ==========================================================================
  // PLANS AND COEF PORT MODEL
  // ==========================================================================
  int unsigned plan_ndm                                                    [MAX_PLANS];
  int unsigned plan_dm0                                                    [MAX_PLANS];
  int unsigned plan_coef                                                   [MAX_PLANS] [NCHAN];
  int          plan_max                                                    [MAX_PLANS];

  int          plan_count = 0;
  int          shadow_plan = -1;  // plan shown on i_plan and the COEF port
  coef_t       coef_p1;

  always @(posedge clk) begin
    coef_p1      <= (coef_rd_en && shadow_plan >= 0) ? coef_t'(plan_coef[shadow_plan][coef_rd_addr]) : 'x;
    coef_rd_data <= coef_p1;
  end

  always_comb begin
    plan = '0;
    if (shadow_plan >= 0) begin
      plan.ndm = NDM_W'(plan_ndm[shadow_plan]);
      plan.dm0 = DM0_W'(plan_dm0[shadow_plan]);
    end
  end

  function automatic int delay_of(int p, int c, int d);
    longint product;
    product = longint'(plan_coef[p][c]) * longint'(plan_dm0[p] + d);
    return int'((product + 32768) >> 16);
  endfunction

  function automatic int max_delay_of(int p);
    int worst = 0;
    for (int c = 0; c < NCHAN; c++) begin
      for (int d = 0; d < int'(plan_ndm[p]); d += int'(plan_ndm[p]) - 1) begin
        if (delay_of(p, c, d) > worst) worst = delay_of(p, c, d);
      end
    end
    return worst;
  endfunction

  // Random COEF under a largest delay; with exact set, one channel hits it
  function automatic int new_plan(int ndm, int dm0, int limit, bit exact);
    int p = plan_count;
    longint last = longint'(dm0 + ndm - 1);
    longint top;
    plan_count++;
    if (plan_count > MAX_PLANS) $fatal(1, "tb_dedisp: too many plans");
    plan_ndm[p] = ndm;
    plan_dm0[p] = dm0;
    top = (last == 0) ? 0 : ((longint'(limit) << 16) - 32768) / last;
    if (top > 24'hFF_FFFF) top = 24'hFF_FFFF;
    for (int c = 0; c < NCHAN; c++) begin
      plan_coef[p][c] = (c == NCHAN - 1) ? 0 : int'($urandom_range(int'(top), 0));
    end
    if (exact && last != 0) begin
      plan_coef[p][$urandom_range(NCHAN-2, 0)] =
          int'(((longint'(limit) << 16) - 32768 + last - 1) / last);
    end
    plan_max[p] = max_delay_of(p);
    if (plan_max[p] + DELAY_MARGIN > DEPTH) $fatal(1, "tb_dedisp: plan %0d refused by the rule", p);
    if (exact && max_delay_of(p) != limit)
      $fatal(1, "tb_dedisp: plan %0d misses delay %0d", p, limit);
    return p;
  endfunction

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
  int seen_epoch_plan = -1;  // newest plan whose sweep has begun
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
    samp_valid   <= 1'b1;
    samp.q       <= q_t'(value);
    samp.power   <= dpower_t'($urandom);
    samp.first   <= (src_chan == 0);
    samp.last    <= (src_chan == NCHAN - 1);
    samp.fill    <= 1'($urandom_range(7, 0) == 0);
    samp.restart <= 1'($urandom_range(31, 0) == 0);
    samp.epoch   <= src_epoch;
    samp.count   <= count_t'(64'(src_t) * 3 + 64'h1234_0000_0000);
    samp.t       <= src_t;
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
      seen_epoch_plan = -1;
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
  int unsigned snr_ready_pct = 100;

  always @(posedge clk) begin
    snr_ready <= ($urandom_range(99, 0) < snr_ready_pct);
  end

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
               "tb_dedisp: sweep of batch %0d cut short at trial %0d", cur_batch, cur_index));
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
        seen_epoch_plan = p;
      end
      if (cur_batch < 0) begin
        fail("tb_dedisp: beat outside a sweep");
      end else begin
        p   = hist_plan[cur_batch];
        ndm = int'(plan_ndm[p]);
        d   = cur_up ? cur_index : ndm - 1 - cur_index;
        if (int'(dd.dm) != d)
          fail($sformatf(
               "tb_dedisp: batch %0d trial %0d has DM %0d, expected %0d",
               cur_batch,
               cur_index,
               dd.dm,
               d
               ));
        if (dd.first_dm != (cur_index == 0))
          fail($sformatf("tb_dedisp: first_dm wrong at DM %0d", d));
        if (dd.last_dm != (cur_index == ndm - 1))
          fail($sformatf("tb_dedisp: last_dm wrong at DM %0d", d));
        if (dd.tags != hist_tags[cur_batch])
          fail($sformatf("tb_dedisp: batch %0d tags differ", cur_batch));
        for (int k = 0; k < LANES; k++) begin
          bit defined;
          int want;
          want = expected_sample(cur_batch, k, p, d, defined);
          if (defined) begin
            checked++;
            if (int'(dd_t'(dd.sample[k])) != want) begin
              fail($sformatf(
                   "tb_dedisp: batch %0d DM %0d lane %0d: got %0d, expected %0d",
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
              fail("tb_dedisp: pulse across the wrap lost");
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
        fail($sformatf("tb_dedisp: stall event %0b where %0b was due", stall, stall_due));
      if (sweep_event != sweep_start) fail("tb_dedisp: sweep event apart from the sweep start");
      if (sweep_start) begin
        start_gap = cycle - last_start;
        if (expect_back_to_back && back_to_back_armed) begin
          int want;
          want = int'(CPS) + 4 + 16 * int'(plan_ndm[last_swept_plan]);
          back_to_back_checks++;
          if (start_gap != longint'(want))
            fail($sformatf("tb_dedisp: sweeps %0d cycles apart, expected %0d", start_gap, want));
        end
        back_to_back_armed = expect_back_to_back;
        last_start = cycle;
      end
    end else begin
      back_to_back_armed = 1'b0;
    end
    // Ready may still be high at the edge that starts reset
    if (!rst_prev && samp_ready) fail("tb_dedisp: ready high in reset or in the cycle after it");
    rst_prev = rst_n;
    stall_due = rst_n && samp_valid && !samp_ready;
  end

  // ==========================================================================
  // FULL BUILD OCCUPANCY
  // ==========================================================================
  logic                                     f_samp_valid;
  logic                                     f_samp_ready;
  samp_t                                    f_samp;
  logic                                     f_staged;
  tags_t                                    f_stage_tags;
  logic                                     f_sweep_start;
  logic                                     f_write_done;
  logic                                     f_rd_valid;
  logic        [FULL_NENG-1:0][DELAY_W-1:0] f_rd_delay;
  side_t                                    f_rd_side;
  logic                                     f_win_valid;
  logic        [FULL_NENG-1:0][       15:0] f_win;
  side_t                                    f_win_side;
  logic                                     f_stall;
  tags_t                                    f_sweep_tags;
  plan_t                                    f_plan;
  logic                                     f_coef_rd_en;
  chan_t                                    f_coef_rd_addr;
  coef_t                                    f_coef_rd_data;
  coef_t                                    f_coef_p1;
  logic                                     f_busy;
  logic                                     f_sweep_event;
  logic                                     f_dd_valid;
  dd_beat_t                                 f_dd;
  int unsigned                              f_coef         [FULL_NCHAN];
  int unsigned                              f_dm0;

  igz_dbuf #(
      .NCHAN(FULL_NCHAN)
  ) u_full_dbuf (
      .i_clk        (clk),
      .i_rst_n      (full_rst_n),
      .i_samp_valid (f_samp_valid),
      .o_samp_ready (f_samp_ready),
      .i_samp       (f_samp),
      .o_staged     (f_staged),
      .o_stage_tags (f_stage_tags),
      .i_sweep_start(f_sweep_start),
      .o_write_done (f_write_done),
      .i_rd_valid   (f_rd_valid),
      .i_rd_delay   (f_rd_delay),
      .i_rd_side    (f_rd_side),
      .o_win_valid  (f_win_valid),
      .o_win        (f_win),
      .o_win_side   (f_win_side),
      .o_stall      (f_stall)
  );

  igz_dly #(
      .NCHAN  (FULL_NCHAN),
      .NDM_MAX(FULL_NDM)
  ) u_full_dly (
      .i_clk         (clk),
      .i_rst_n       (full_rst_n),
      .i_staged      (f_staged),
      .i_stage_tags  (f_stage_tags),
      .o_sweep_start (f_sweep_start),
      .i_write_done  (f_write_done),
      .o_rd_valid    (f_rd_valid),
      .o_rd_delay    (f_rd_delay),
      .o_rd_side     (f_rd_side),
      .o_sweep_tags  (f_sweep_tags),
      .i_snr_ready   (1'b1),
      .i_plan        (f_plan),
      .o_coef_rd_en  (f_coef_rd_en),
      .o_coef_rd_addr(f_coef_rd_addr),
      .i_coef_rd_data(f_coef_rd_data),
      .o_busy        (f_busy),
      .o_sweep       (f_sweep_event)
  );

  igz_sum #(
      .NCHAN(FULL_NCHAN)
  ) u_full_sum (
      .i_clk       (clk),
      .i_rst_n     (full_rst_n),
      .i_win_valid (f_win_valid),
      .i_win       (f_win),
      .i_win_side  (f_win_side),
      .i_sweep_tags(f_sweep_tags),
      .o_dd_valid  (f_dd_valid),
      .o_dd        (f_dd)
  );

  always_comb begin
    f_plan     = '0;
    f_plan.ndm = NDM_W'(FULL_NDM);
    f_plan.dm0 = DM0_W'(f_dm0);
  end

  always @(posedge clk) begin
    f_coef_p1      <= coef_t'(f_coef[f_coef_rd_addr]);
    f_coef_rd_data <= f_coef_p1;
  end

  // One sample every SPECTRUM_CYCLES / NCHAN cycles is one spectrum per 6,144 cycles
  bit              full_on = 1'b0;
  int              f_gap = 0;
  int              f_chan = 0;
  time_t           f_t = 0;
  longint unsigned f_busy_cycles = 0;
  longint unsigned f_window_start = 0;
  longint unsigned f_window_busy = 0;
  longint unsigned f_sweeps = 0;
  longint unsigned f_beats = 0;
  longint unsigned f_sweep_len = 0;
  longint unsigned f_start_busy = 0;
  longint unsigned f_window = 0;
  longint unsigned f_window_busy_end = 0;
  byte             f_hist_x              [$];  // [sample][channel]
  int              f_sweep_index = -1;
  int              f_trial_index = 0;
  longint unsigned f_checked = 0;

  function automatic int full_delay(int c, int d);
    longint product;
    product = longint'(f_coef[c]) * longint'(f_dm0 + d);
    return int'((product + 32768) >> 16);
  endfunction

  // Bit-exact check of the full build; one plan, no reset, so sweep m is
  // batch m and even sweeps run up
  always @(posedge clk) begin
    if (full_rst_n && f_dd_valid) begin
      int d;
      if (f_dd.first_dm) begin
        f_sweep_index++;
        f_trial_index = 0;
      end
      d = (f_sweep_index % 2 == 0) ? f_trial_index : int'(FULL_NDM) - 1 - f_trial_index;
      if ((int'(f_dd.dm) != d) || (f_dd.last_dm != (f_trial_index == int'(FULL_NDM) - 1)))
        fail($sformatf(
             "tb_dedisp: full build sweep %0d trial %0d has DM %0d",
             f_sweep_index,
             f_trial_index,
             f_dd.dm
             ));
      if (f_dd.tags.t != time_t'(4 * f_sweep_index))
        fail($sformatf("tb_dedisp: full build sweep %0d tags time %0d", f_sweep_index, f_dd.tags.t
             ));
      for (int k = 0; k < LANES; k++) begin
        int total;
        bit defined;
        total   = 0;
        defined = 1'b1;
        for (int c = 0; c < FULL_NCHAN; c++) begin
          int j;
          j = 4 * f_sweep_index + k - full_delay(c, d);
          if (j < 0) defined = 1'b0;
          else total += int'(f_hist_x[j*FULL_NCHAN+c]);
        end
        if (defined) begin
          f_checked++;
          if (int'(dd_t'(f_dd.sample[k])) != total)
            fail($sformatf(
                 "tb_dedisp: full build batch %0d DM %0d lane %0d: got %0d, expected %0d",
                 f_sweep_index,
                 d,
                 k,
                 dd_t'(f_dd.sample[k]),
                 total
                 ));
        end
      end
      f_trial_index++;
    end
  end

  always @(posedge clk) begin
    if (!full_rst_n || !full_on) begin
      f_samp_valid <= 1'b0;
      f_gap = 0;
    end else begin
      if (f_samp_valid && f_samp_ready) begin
        f_samp_valid <= 1'b0;
        f_hist_x.push_back(byte'(f_samp.q));
        f_chan = (f_chan + 1) % FULL_NCHAN;
        if (f_chan == 0) f_t++;
      end
      f_gap++;
      if (f_gap == FULL_SAMPLE_GAP) begin
        f_gap = 0;
        if (f_samp_valid && !f_samp_ready) fail("tb_dedisp: full build staging stalled the source");
        f_samp_valid   <= 1'b1;
        f_samp.q       <= q_t'($urandom);
        f_samp.power   <= '0;
        f_samp.first   <= (f_chan == 0);
        f_samp.last    <= (f_chan == FULL_NCHAN - 1);
        f_samp.fill    <= 1'b0;
        f_samp.restart <= 1'b0;
        f_samp.epoch   <= 1'b1;
        f_samp.count   <= count_t'(f_t);
        f_samp.t       <= f_t;
      end
    end
  end

  always @(posedge clk) begin
    if (full_rst_n && full_on) begin
      if (f_busy) f_busy_cycles++;
      if (f_dd_valid) f_beats++;
      if (f_sweep_start) begin
        if (f_sweeps == 1) begin
          f_window_start = cycle;
          f_window_busy  = f_busy_cycles;
        end else if (f_sweeps > 1) begin
          f_window = cycle - f_window_start;
          f_window_busy_end = f_busy_cycles - f_window_busy;
        end
        if (f_sweeps >= 2) f_sweep_len = f_busy_cycles - f_start_busy;
        f_start_busy = f_busy_cycles;
        f_sweeps++;
      end
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_batches(int n);
    int target = hist_tags.size() + n;
    while (hist_tags.size() < target) @(posedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    while ((expect_q.size() != 0 || cur_batch >= 0 || busy) && guard < 400_000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 400_000) $fatal(1, "tb_dedisp: sweeps never drained");
  endtask

  // Switch plans at the next batch boundary once the last switch has been swept
  task automatic switch_plan(int p);
    while (src_plan >= 0 && seen_epoch_plan != src_plan) @(posedge clk);
    next_plan = p;
    while (next_plan >= 0) @(posedge clk);
  endtask

  int resets_taken = 0;

  task automatic reset_and_take(int p);
    next_plan = p;
    do_reset($urandom_range(4, 1));
    @(posedge clk);
    if (samp_valid && samp_ready) fail("tb_dedisp: a sample was taken in the first cycle after reset");
    @(posedge clk);
    if (samp_valid && samp_ready) resets_taken++;
  endtask

  task automatic do_reset(int n);
    rst_n <= 1'b0;
    wait_cycles(n);
    rst_n <= 1'b1;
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
    f_samp_valid = 1'b0;
    f_samp = '0;
    snr_ready = 1'b0;

    // Full build plan: NDM 1,024 with short delays, so that its few batches
    // are checked whole
    f_dm0 = 200;
    begin
      longint top;
      top = ((longint'(FULL_LIMIT) << 16) - 32768) / longint'(f_dm0 + FULL_NDM - 1);
      foreach (f_coef[c])
      f_coef[c] = (c == FULL_NCHAN - 1) ? 0 : int'((top * longint'(FULL_NCHAN - 1 - c)) / (FULL_NCHAN - 1));
    end

    p_zero = new_plan(16, 0, 60, 1'b0);
    p_wide = new_plan(64, $urandom_range(2000, 1), 40, 1'b0);
    p_mid = new_plan(32, $urandom_range(4000, 1), 120, 1'b1);
    p_deep = new_plan(16, 0, BIG_DELAY, 1'b1);
    p_deep_up = new_plan(16, $urandom_range(5000, 100), BIG_DELAY, 1'b1);

    wait_cycles(5);
    rst_n <= 1'b1;
    full_rst_n <= 1'b1;
    full_on = 1'b1;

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
    if (samp_ready) fail("tb_dedisp: staging not full after the stall");
    if (stall_cycles == stalls_before) fail("tb_dedisp: source never stalled");

    // Back to back: with staging full every sweep starts at the earliest cycle
    expect_back_to_back = 1'b1;
    snr_ready_pct = 100;
    src_on = 1'b0;
    wait_cycles(3 * (CPS + 8 + 16 * 32));
    expect_back_to_back = 1'b0;
    drain();
    if (back_to_back_checks < 3)
      fail($sformatf("tb_dedisp: only %0d back-to-back sweeps", back_to_back_checks));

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
      fail($sformatf("tb_dedisp: %0d of 3 resets took a sample in the second cycle", resets_taken));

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
    if (!pulse_seen) fail("tb_dedisp: the pulse beat never came");

    // Full build measurement needs several batches at the real rate
    while (f_sweeps < 5) @(posedge clk);
    begin
      longint unsigned window;
      longint unsigned window_busy;
      window = f_window;
      window_busy = f_window_busy_end;
      occupancy = 100.0 * real'(window_busy) / real'(window);
      $display("tb_dedisp: full build sweep busy for %0d cycles per batch at %0d DMs", f_sweep_len,
               FULL_NDM);
      $display(
          "tb_dedisp: full build occupancy %0.2f%% (%0d of %0d cycles) at one spectrum per %0d cycles, target 70%%",
          occupancy, window_busy, window, SPECTRUM_CYCLES);
      if (occupancy > 70.0) fail("tb_dedisp: occupancy above the target");
      if (f_beats < (f_sweeps - 1) * FULL_NDM) fail("tb_dedisp: full build lost beats");
      $display("tb_dedisp: full build, %0d samples checked", f_checked);
      if (f_checked < 4 * FULL_NDM * 3) fail("tb_dedisp: too few full build samples checked");
    end

    $display(
        "tb_dedisp: %0d samples taken, %0d beats, %0d samples checked, %0d undefined after reset",
        accepted, beats, checked, unchecked);
    $display("tb_dedisp: %0d sweeps up, %0d down, %0d back-to-back gaps checked, %0d stall events",
             sweeps_up, sweeps_down, back_to_back_checks, stall_events);
    $display("tb_dedisp: %0d aligned reads (%0d at delay 0), %0d unaligned", aligned_reads,
             zero_delay_reads, unaligned_reads);
    $display("tb_dedisp: deepest delay, whole sweeps checked: %0d up, %0d down", deep_sweeps_up,
             deep_sweeps_down);
    if (checked < 10000) fail("tb_dedisp: too few samples checked");
    if (zero_delay_reads == 0 || unaligned_reads == 0) fail("tb_dedisp: window cases missed");
    if (deep_sweeps_up < 3 || deep_sweeps_down < 3)
      fail("tb_dedisp: too few whole sweeps at the deepest delay");
    if (sweeps_down < 3 || sweeps_up < 3) fail("tb_dedisp: too few sweeps each way");
    wait (four_done);
    errors += four_errors;
    if (errors != 0) $fatal(1, "tb_dedisp: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
