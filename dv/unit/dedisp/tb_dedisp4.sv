// Four-beam dedispersion bench at the test4 build, run beside the single-beam bench.
module tb_dedisp4 (
    output bit o_done,
    output int o_errors
);
  import igz_pkg::*;

  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned NDM_MAX = TEST4_NDM;
  localparam int unsigned BEAMS = 4;
  localparam int unsigned NENG = NCHAN / CHAN_PER_BANK;
  localparam int unsigned CPS = (NENG < 4) ? NCHAN : 4 * CHAN_PER_BANK;
  localparam int unsigned REGION_DEPTH = DEPTH / BEAMS;
  localparam int unsigned REGION_WORDS = WORDS / BEAMS;
  localparam int unsigned BIG_DELAY = REGION_DEPTH - DELAY_MARGIN;  // 504
  localparam int unsigned MAX_PLANS = 16;
  localparam longint unsigned MAX_CYCLES = 4_000_000;

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  assign o_errors = errors;

  // ==========================================================================
  // CLOCK, RESET, WATCHDOG
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "tb_dedisp4: watchdog, no end after %0d cycles", MAX_CYCLES);
    end
  end

  // ==========================================================================
  // UNITS UNDER TEST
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
  logic     [BEAMS-1:0]             slot_free;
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
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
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
      .o_stall      (stall),
      .o_slot_free  (slot_free)
  );

  igz_dly #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS)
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
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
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
  // PLANS AND COEF PORT MODEL
  // ==========================================================================
  int unsigned plan_ndm [MAX_PLANS];
  int unsigned plan_dm0 [MAX_PLANS];
  int unsigned plan_coef[MAX_PLANS][NCHAN];
  int          plan_max [MAX_PLANS];
  int          plan_count = 0;
  int          shadow_plan = -1;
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
      if (delay_of(p, c, int'(plan_ndm[p]) - 1) > worst) worst = delay_of(p, c, int'(plan_ndm[p]) - 1);
    end
    return worst;
  endfunction

  // Random COEF under a largest delay; with exact set, one channel hits it
  function automatic int new_plan(int ndm, int dm0, int limit, bit exact);
    int p = plan_count;
    longint last = longint'(dm0 + ndm - 1);
    longint top;
    plan_count++;
    if (plan_count > MAX_PLANS) $fatal(1, "tb_dedisp4: too many plans");
    if (ndm > int'(NDM_MAX / BEAMS)) $fatal(1, "tb_dedisp4: NDM %0d refused by the rule", ndm);
    plan_ndm[p] = ndm;
    plan_dm0[p] = dm0;
    top = (last == 0) ? 0 : ((longint'(limit) << 16) - 32768) / last;
    if (top > 24'hFF_FFFF) top = 24'hFF_FFFF;
    for (int c = 0; c < NCHAN; c++) begin
      plan_coef[p][c] = (c == NCHAN - 1) ? 0 : int'($urandom_range(int'(top), 0));
    end
    if (exact && last != 0) begin
      plan_coef[p][$urandom_range(NCHAN-2, 0)] = int'(((longint'(limit) << 16) - 32768 + last - 1) / last);
    end
    plan_max[p] = max_delay_of(p);
    if (plan_max[p] + DELAY_MARGIN > REGION_DEPTH) $fatal(1, "tb_dedisp4: plan %0d refused by the rule", p);
    if (exact && plan_max[p] != limit) $fatal(1, "tb_dedisp4: plan %0d misses delay %0d", p, limit);
    return p;
  endfunction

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
    samp_valid   <= 1'b1;
    samp.q       <= q_t'(value);
    samp.power   <= dpower_t'($urandom);
    samp.first   <= (src_chan == 0);
    samp.last    <= (src_chan == NCHAN - 1);
    samp.fill    <= 1'($urandom_range(7, 0) == 0);
    samp.restart <= 1'($urandom_range(31, 0) == 0);
    samp.epoch   <= src_epoch;
    samp.beam    <= beam_t'(b);
    samp.count   <= count_t'((64'(b) << 40) + 64'(t_of[b]) * 5 + 64'h77);
    samp.t       <= t_of[b];
  endtask

  task automatic advance();
    int b = src_beam;
    int k = lane_of[b];
    if (src_chan == 0) begin
      build_tags[b].count[k] = samp.count;
      build_tags[b].fill[k]  = samp.fill;
      build_tags[b].epoch    = samp.epoch;
      build_tags[b].beam     = beam_t'(b);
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
      if (stall != stall_due) fail($sformatf("tb_dedisp4: stall event %0b where %0b was due", stall, stall_due));
      if (samp_valid && samp_ready) begin
        accepted++;
        advance();
      end
      for (int b = 0; b < BEAMS; b++) begin
        if (slot_free[b]) outstanding[b]--;
        if (outstanding[b] < 0) fail($sformatf("tb_dedisp4: beam %0d freed more slots than it filled", b));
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
  int unsigned snr_ready_pct = 100;

  always @(posedge clk) begin
    snr_ready <= ($urandom_range(99, 0) < snr_ready_pct);
  end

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
          fail($sformatf("tb_dedisp4: beam %0d offered for a sweep where beam %0d was due", stage_tags.beam, pred_prev));
      end
      if (sweep_start) begin
        int b;
        int m;
        b = int'(sweep_tags.beam);
        if (waiting_q[b].size() == 0) begin
          fail($sformatf("tb_dedisp4: sweep of beam %0d with no batch staged", b));
        end else begin
          m = waiting_q[b].pop_front();
          if (sweep_tags != hist_tags[b][m]) fail($sformatf("tb_dedisp4: beam %0d sweep not of its oldest batch %0d", b, m));
          // Old plan first, checked over every staged batch
          for (int c = 0; c < BEAMS; c++) begin
            for (int i = 0; i < waiting_q[c].size(); i++) begin
              if (hist_plan[c][waiting_q[c][i]] < hist_plan[b][m])
                fail($sformatf("tb_dedisp4: new-plan batch of beam %0d swept before an old one of beam %0d", b, c));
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
                fail($sformatf("tb_dedisp4: beam %0d waited %0d sweeps", c, wait_sweeps[c]));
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
          fail($sformatf("tb_dedisp4: slot_free[%0d] %0b with write_done %0b for beam %0d", b, slot_free[b],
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
        if (cur_batch >= 0) fail($sformatf("tb_dedisp4: sweep of beam %0d cut short", cur_beam));
        b = int'(dd.tags.beam);
        if (expect_q[b].size() == 0) $fatal(1, "tb_dedisp4: beats of beam %0d with no batch", b);
        cur_beam = b;
        cur_batch = expect_q[b].pop_front();
        cur_index = 0;
        cur_defined = 1'b1;
      end
      if (cur_batch < 0) begin
        fail("tb_dedisp4: beat outside a sweep");
      end else begin
        b   = cur_beam;
        p   = hist_plan[b][cur_batch];
        ndm = int'(plan_ndm[p]);
        d   = cur_index;  // every sweep runs up
        if (int'(dd.dm) != d)
          fail($sformatf("tb_dedisp4: beam %0d batch %0d trial %0d has DM %0d", b, cur_batch, cur_index, dd.dm));
        if (dd.first_dm != (cur_index == 0)) fail($sformatf("tb_dedisp4: first_dm wrong at DM %0d", d));
        if (dd.last_dm != (cur_index == ndm - 1)) fail($sformatf("tb_dedisp4: last_dm wrong at DM %0d", d));
        if (dd.tags != hist_tags[b][cur_batch]) fail($sformatf("tb_dedisp4: beam %0d batch %0d tags differ", b, cur_batch));
        for (int k = 0; k < LANES; k++) begin
          bit defined;
          int want;
          want = expected_sample(b, cur_batch, k, p, d, defined);
          if (defined) begin
            checked++;
            if (int'(dd_t'(dd.sample[k])) != want)
              fail($sformatf("tb_dedisp4: beam %0d batch %0d DM %0d lane %0d: got %0d, expected %0d", b, cur_batch, d,
                             k, dd_t'(dd.sample[k]), want));
          end else begin
            unchecked++;
            cur_defined = 1'b0;
          end
          if ((b == pulse_beam) && (cur_batch == pulse_batch) && (k == pulse_lane) && (d == pulse_dm) && (p == pulse_plan)) begin
            pulse_seen = 1'b1;
            if (int'(dd_t'(dd.sample[k])) != 7 * int'(NCHAN)) fail("tb_dedisp4: pulse across the region wrap lost");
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
      if (sweep_event != sweep_start) fail("tb_dedisp4: sweep event apart from the sweep start");
      if (sweep_start) begin
        if (expect_back_to_back && back_to_back_armed) begin
          int want;
          want = int'(CPS) + 4 + 16 * int'(plan_ndm[seen_plan]);
          back_to_back_checks++;
          beams_back_to_back[sweep_tags.beam]++;
          if (cycle - last_start != longint'(want))
            fail($sformatf("tb_dedisp4: sweeps %0d cycles apart, expected %0d", cycle - last_start, want));
        end
        back_to_back_armed = expect_back_to_back;
        last_start = cycle;
      end
    end else begin
      back_to_back_armed = 1'b0;
    end
  end

  // ==========================================================================
  // FULL FOUR-BEAM BUILD OCCUPANCY
  // ==========================================================================
  // Each beam sends one spectrum per 6,144 cycles, the beams in turn, with
  // NDM 256 per beam and delays of at most 12 samples, so every batch is
  // checked whole.
  localparam int unsigned FULL_NENG = FULL_NCHAN / CHAN_PER_BANK;
  localparam int unsigned FULL_NDM4 = FULL_NDM / BEAMS;
  localparam int unsigned SPECTRUM_CYCLES = 6144;
  localparam int unsigned FULL_SAMPLE_GAP = SPECTRUM_CYCLES / (BEAMS * FULL_NCHAN);
  localparam int unsigned FULL_LIMIT = 12;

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
  logic        [    BEAMS-1:0]              f_slot_free;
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
      .NCHAN(FULL_NCHAN),
      .BEAMS(BEAMS)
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
      .o_stall      (f_stall),
      .o_slot_free  (f_slot_free)
  );

  igz_dly #(
      .NCHAN  (FULL_NCHAN),
      .NDM_MAX(FULL_NDM),
      .BEAMS  (BEAMS)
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
      .NCHAN(FULL_NCHAN),
      .BEAMS(BEAMS)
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
    f_plan.ndm = NDM_W'(FULL_NDM4);
    f_plan.dm0 = DM0_W'(f_dm0);
  end

  always @(posedge clk) begin
    f_coef_p1      <= coef_t'(f_coef[f_coef_rd_addr]);
    f_coef_rd_data <= f_coef_p1;
  end

  logic            full_rst_n = 1'b0;
  bit              full_on = 1'b0;
  int              f_gap = 0;
  int              f_chan = 0;
  int              f_beam = 0;
  time_t           f_t[BEAMS];
  byte             f_hist_x[BEAMS][$];  // [sample][channel]
  int              f_batch_of[BEAMS];  // sweeps seen per beam
  int              f_beam_cur = 0;
  int              f_trial_index = 0;
  int              f_batch_cur = 0;
  longint unsigned f_checked = 0;
  longint unsigned f_sweeps = 0;
  longint unsigned f_busy_cycles = 0;
  longint unsigned f_window_start = 0;
  longint unsigned f_window_busy = 0;
  longint unsigned f_window = 0;
  longint unsigned f_window_busy_end = 0;
  longint unsigned f_sweep_len = 0;
  longint unsigned f_start_busy = 0;

  function automatic int full_delay(int c, int d);
    longint product;
    product = longint'(f_coef[c]) * longint'(f_dm0 + d);
    return int'((product + 32768) >> 16);
  endfunction

  always @(posedge clk) begin
    if (full_rst_n && f_dd_valid) begin
      int d;
      if (f_dd.first_dm) begin
        f_beam_cur = int'(f_dd.tags.beam);
        f_batch_cur = f_batch_of[f_beam_cur];
        f_batch_of[f_beam_cur]++;
        f_trial_index = 0;
      end
      d = f_trial_index;
      if ((int'(f_dd.dm) != d) || (f_dd.last_dm != (f_trial_index == int'(FULL_NDM4) - 1)))
        fail($sformatf("tb_dedisp4: full build beam %0d trial %0d has DM %0d", f_beam_cur, f_trial_index, f_dd.dm));
      if (f_dd.tags.t != time_t'(4 * f_batch_cur))
        fail($sformatf("tb_dedisp4: full build beam %0d batch %0d tags time %0d", f_beam_cur, f_batch_cur,
                       f_dd.tags.t));
      for (int k = 0; k < LANES; k++) begin
        int total;
        bit defined;
        total   = 0;
        defined = 1'b1;
        for (int c = 0; c < FULL_NCHAN; c++) begin
          int j;
          j = 4 * f_batch_cur + k - full_delay(c, d);
          if (j < 0) defined = 1'b0;
          else total += int'(f_hist_x[f_beam_cur][j*FULL_NCHAN+c]);
        end
        if (defined) begin
          f_checked++;
          if (int'(dd_t'(f_dd.sample[k])) != total)
            fail($sformatf("tb_dedisp4: full build beam %0d batch %0d DM %0d lane %0d: got %0d, expected %0d",
                           f_beam_cur, f_batch_cur, d, k, dd_t'(f_dd.sample[k]), total));
        end
      end
      f_trial_index++;
    end
  end

  // One channel every FULL_SAMPLE_GAP cycles, the beams' samples in turn
  always @(posedge clk) begin
    if (!full_rst_n || !full_on) begin
      f_samp_valid <= 1'b0;
      f_gap = 0;
    end else begin
      if (f_samp_valid && f_samp_ready) begin
        f_samp_valid <= 1'b0;
        f_hist_x[f_beam].push_back(byte'(f_samp.q));
        f_chan = (f_chan + 1) % FULL_NCHAN;
        if (f_chan == 0) begin
          f_t[f_beam]++;
          f_beam = (f_beam + 1) % BEAMS;
        end
      end
      f_gap++;
      if (f_gap == FULL_SAMPLE_GAP) begin
        f_gap = 0;
        if (f_samp_valid && !f_samp_ready) fail("tb_dedisp4: full build staging stalled the source");
        f_samp_valid   <= 1'b1;
        f_samp.q       <= q_t'($urandom);
        f_samp.power   <= '0;
        f_samp.first   <= (f_chan == 0);
        f_samp.last    <= (f_chan == FULL_NCHAN - 1);
        f_samp.fill    <= 1'b0;
        f_samp.restart <= 1'b0;
        f_samp.epoch   <= 1'b1;
        f_samp.beam    <= beam_t'(f_beam);
        f_samp.count   <= count_t'(f_t[f_beam]);
        f_samp.t       <= f_t[f_beam];
      end
    end
  end

  // Busy cycles per sweep, and over sweeps 8 to 24 (four periods of the
  // four beams) once the plan load has been caught up
  always @(posedge clk) begin
    if (full_rst_n && full_on) begin
      if (f_busy) f_busy_cycles++;
      if (f_sweep_start) begin
        if (f_sweeps == 8) begin
          f_window_start = cycle;
          f_window_busy  = f_busy_cycles;
        end else if (f_sweeps == 24) begin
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

  function automatic int fewest_batches();
    int least = 1 << 30;
    for (int b = 0; b < BEAMS; b++) if (beam_on[b] && hist_tags[b].size() < least) least = hist_tags[b].size();
    return least;
  endfunction

  task automatic wait_batches(int n);
    int target = fewest_batches() + n;
    while (fewest_batches() < target) @(posedge clk);
  endtask

  function automatic bit all_swept();
    for (int b = 0; b < BEAMS; b++) if (expect_q[b].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain();
    int guard = 0;
    while ((!all_swept() || cur_batch >= 0 || busy) && guard < 400_000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 400_000) $fatal(1, "tb_dedisp4: sweeps never drained");
  endtask

  // Switch at the next batch boundary of any beam once the last switch has been swept
  task automatic switch_plan(int p);
    while (src_plan >= 0 && seen_plan != src_plan) @(posedge clk);
    next_plan = p;
    while (next_plan >= 0) @(posedge clk);
  endtask

  task automatic do_reset(int n);
    rst_n <= 1'b0;
    wait_cycles(n);
    rst_n <= 1'b1;
  endtask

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
    f_dm0 = 200;
    begin
      longint top;
      top = ((longint'(FULL_LIMIT) << 16) - 32768) / longint'(f_dm0 + FULL_NDM4 - 1);
      foreach (f_coef[c]) f_coef[c] = (c == FULL_NCHAN - 1) ? 0 : int'((top * longint'(FULL_NCHAN - 1 - c)) / (FULL_NCHAN - 1));
    end
    for (int b = 0; b < BEAMS; b++) begin
      f_t[b] = '0;
      f_batch_of[b] = 0;
    end
    f_samp_valid = 1'b0;
    f_samp = '0;

    p_first = new_plan(16, 0, 60, 1'b0);
    p_second = new_plan(32, $urandom_range(3000, 1), 200, 1'b1);
    p_third = new_plan(16, $urandom_range(3000, 1), 120, 1'b1);
    p_deep = new_plan(16, 0, BIG_DELAY, 1'b1);
    p_deep_wide = new_plan(32, $urandom_range(5000, 100), BIG_DELAY, 1'b1);

    wait_cycles(5);
    rst_n <= 1'b1;
    full_rst_n <= 1'b1;
    full_on = 1'b1;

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
        fail($sformatf("tb_dedisp4: beam %0d has %0d of %0d slots in use", b, outstanding[b], STAGE_SLOTS));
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
    if (stall_events == 0) fail("tb_dedisp4: no stall event while beam 0 was refused");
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
      occupancy = 100.0 * real'(f_window_busy_end) / real'(f_window);
      $display("tb_dedisp4: full build sweep busy for %0d cycles per batch at %0d DMs per beam", f_sweep_len, FULL_NDM4);
      $display("tb_dedisp4: full build occupancy %0.2f%% (%0d of %0d cycles), four beams at one spectrum per %0d cycles each, target 70%%",
               occupancy, f_window_busy_end, f_window, SPECTRUM_CYCLES);
      $display("tb_dedisp4: full build, %0d samples checked", f_checked);
      if (occupancy > 70.0) fail("tb_dedisp4: full build occupancy above the target");
      if (f_sweep_len != longint'(4 * CHAN_PER_BANK + 4 + 16 * FULL_NDM4))
        fail($sformatf("tb_dedisp4: full build sweep of %0d cycles", f_sweep_len));
      if (f_checked < 4 * FULL_NDM4 * 12) fail("tb_dedisp4: too few full build samples checked");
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
    if (ready_low != 0) fail($sformatf("tb_dedisp4: staging refused %0d offers within credit", ready_low));
    for (int b = 0; b < BEAMS; b++) begin
      if (frees_of[b] != sweeps_of[b]) fail($sformatf("tb_dedisp4: beam %0d swept %0d times, freed %0d slots", b,
                                                      sweeps_of[b], frees_of[b]));
      if (beams_back_to_back[b] == 0) fail($sformatf("tb_dedisp4: beam %0d never swept back to back", b));
    end
    if (checked < 20000) fail("tb_dedisp4: too few samples checked");
    if (old_first_checks == 0) fail("tb_dedisp4: no old-epoch batch waited beside a new one");
    if (mixed_batches == 0) fail("tb_dedisp4: no batch was caught by a switch in mid-batch");
    if (back_to_back_checks < 3) fail("tb_dedisp4: too few back-to-back sweeps");
    if (deep_sweeps < 8) fail("tb_dedisp4: too few whole sweeps at the deepest delay");
    if (hist_tags[1].size() <= int'(REGION_WORDS)) fail("tb_dedisp4: beam 1 region never wrapped");
    if (!pulse_seen) fail("tb_dedisp4: the pulse beat never came");
    o_done = 1'b1;
  end

endmodule
