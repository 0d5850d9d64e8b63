// Tiered dedispersion bench at the testt build, run beside the single-beam bench.
module tb_dedispt (
    output bit o_done,
    output int o_errors
);
  import igz_pkg::*;

  localparam string BENCH = "tb_dedispt";
  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned NDM_MAX = TEST_NDM;
  localparam int unsigned BEAMS = 1;
  localparam int unsigned TIERS = TIERS_LIMIT;
  localparam int unsigned NENG = NCHAN / CHAN_PER_BANK;
  localparam int unsigned CPS = (NENG < 4) ? NCHAN : 4 * CHAN_PER_BANK;
  localparam int unsigned REGION_DEPTH = DEPTH;
  localparam int unsigned MAX_PLANS = 8;
  localparam longint unsigned MAX_CYCLES = 6_000_000;

  `include "dedisp_bench.svh"

  assign o_errors = errors;

  // Scrunch factors of tiers 1 to 3: q = (S * M + 2^(F-1)) >> F
  localparam int SCRUNCH_M[TIERS] = '{1, 181, 1, 181};
  localparam int SCRUNCH_F[TIERS] = '{0, 8, 1, 9};

  // ==========================================================================
  // TIER PLANS
  // ==========================================================================
  // COEF is shared by the tiers. With exact set, one channel takes the
  // largest COEF that brings a tier to its delay limit and keeps every other
  // tier within its own. A cap of zero puts a tier's limit at its region - 8.
  function automatic int tier_delay(int p, int k, int c, int d);
    longint product;
    product = longint'(plan_coef[p][c]) * longint'(tier_dm0[p][k] + d);
    return int'((product + 32768) >> 16);
  endfunction

  function automatic int coef_delay(longint coef, int last);
    return int'((coef * longint'(last) + 32768) >> 16);
  endfunction

  function automatic int new_tier_plan(int tiers, int ndm[TIERS], int dm0[TIERS], int region[TIERS], int cap,
                                       bit exact);
    int     p = plan_count;
    int     limit[TIERS];
    int     last[TIERS];
    longint top = 24'hFF_FFFF;
    longint chosen = 0;
    int     words = 0;
    int     rows = 0;
    plan_count++;
    if (plan_count > MAX_PLANS) $fatal(1, "%s: too many plans", BENCH);
    plan_tiers[p] = tiers;
    for (int k = 0; k < tiers; k++) begin
      tier_ndm[p][k] = ndm[k];
      tier_dm0[p][k] = dm0[k];
      tier_region[p][k] = region[k];
      words += region[k];
      rows += ndm[k];
      last[k] = dm0[k] + ndm[k] - 1;
      limit[k] = region[k] - DELAY_MARGIN;
      if (cap > 0 && cap < limit[k]) limit[k] = cap;
      if ((((longint'(limit[k]) << 16) - 32768) / last[k]) < top) top = ((longint'(limit[k]) << 16) - 32768) / last[k];
    end
    if (words > int'(DEPTH) || rows > int'(NDM_MAX)) $fatal(1, "%s: plan %0d does not fit", BENCH, p);
    for (int k = 0; k < tiers; k++) begin
      longint candidate = ((longint'(limit[k]) << 16) - 32768 + last[k] - 1) / last[k];
      bit     legal = 1'b1;
      for (int i = 0; i < tiers; i++) if (coef_delay(candidate, last[i]) > limit[i]) legal = 1'b0;
      if (legal && candidate > chosen) chosen = candidate;
    end
    if (chosen == 0) chosen = top;
    plan_ndm[p] = ndm[0];
    plan_dm0[p] = dm0[0];
    for (int c = 0; c < NCHAN; c++) begin
      plan_coef[p][c] = (c == NCHAN - 1) ? 0 : int'($urandom_range(int'(chosen), 0));
    end
    if (exact) plan_coef[p][$urandom_range(NCHAN-2, 0)] = int'(chosen);
    for (int k = 0; k < TIERS; k++) tier_max[p][k] = 0;
    for (int k = 0; k < tiers; k++) begin
      for (int c = 0; c < NCHAN; c++) begin
        int delay = tier_delay(p, k, c, ndm[k] - 1);
        if (delay > tier_max[p][k]) tier_max[p][k] = delay;
      end
      if (tier_max[p][k] > limit[k]) $fatal(1, "%s: plan %0d tier %0d refused", BENCH, p, k);
    end
    plan_max[p] = tier_max[p][0];
    $display("%s: plan %0d, %0d tiers, largest delays %0d %0d %0d %0d", BENCH, p, tiers, tier_max[p][0],
             tier_max[p][1], tier_max[p][2], tier_max[p][3]);
    return p;
  endfunction

  // The shadow plan changes ahead of the switch, as an accepted plan does
  task automatic apply_plan(int p);
    while (src_plan >= 0 && seen_plan != src_plan) @(posedge clk);
    shadow_plan = p;
    next_plan   = p;
    while (next_plan >= 0) @(posedge clk);
  endtask

  // ==========================================================================
  // TIER SAMPLE MODEL
  // ==========================================================================
  // Decimated samples come at tau = 0, 1, ... Each leaves as a tier-0 sample,
  // followed in ascending tier by every planned tier whose sample it
  // completes, its value scrunched from the tier-0 values of the channel.
  int          tau = 0;
  int          scrunch_sum[TIERS][NCHAN];
  int          pend_tier[$];
  int          pend_j[$];
  int          pend_plan[$];
  logic        pend_epoch[$];
  count_t      pend_count[$];
  byte         pend_x[$];  // [sample][channel]
  logic        src_epoch = 1'b0;
  int          src_plan = -1;
  int          next_plan = -1;
  int          seen_plan = -1;  // newest plan whose sweep has begun
  int unsigned src_valid_pct = 100;
  bit          src_on = 1'b0;
  bit          full_on = 1'b0;  // no full build in this bench
  int          switch_times[$];

  function automatic byte scrunch(int sum, int k);
    int value;
    value = (sum * SCRUNCH_M[k] + ((SCRUNCH_F[k] > 0) ? (1 << (SCRUNCH_F[k] - 1)) : 0)) >>> SCRUNCH_F[k];
    if (value > 7) value = 7;
    if (value < -8) value = -8;
    return byte'(value);
  endfunction

  function automatic count_t count_of(int at);
    return count_t'(64'(at) * 3 + 64'h55_0000_0000);
  endfunction

  function automatic void push_sample(int k, int j, byte x[NCHAN]);
    pend_tier.push_back(k);
    pend_j.push_back(j);
    pend_plan.push_back(src_plan);
    pend_epoch.push_back(src_epoch);
    pend_count.push_back(count_of(tau));
    for (int c = 0; c < NCHAN; c++) pend_x.push_back(x[c]);
  endfunction

  // A switch with several tiers on either side waits for a multiple of
  // 4 * 2^(T-1), T the larger tier count, so no tier batch straddles it
  function automatic void next_decimated();
    byte x0[NCHAN];
    byte xk[NCHAN];
    if (next_plan >= 0) begin
      int tiers = int'(plan_tiers[next_plan]);
      if (src_plan >= 0 && int'(plan_tiers[src_plan]) > tiers) tiers = int'(plan_tiers[src_plan]);
      if (tau % (4 << (tiers - 1)) == 0) begin
        src_plan  = next_plan;
        next_plan = -1;
        src_epoch = !src_epoch;
        switch_times.push_back(tau);
        for (int k = 0; k < TIERS; k++) for (int c = 0; c < NCHAN; c++) scrunch_sum[k][c] = 0;
      end
    end
    for (int c = 0; c < NCHAN; c++) begin
      x0[c] = byte'($urandom_range(15, 0)) - 8;
      for (int k = 1; k < TIERS; k++) scrunch_sum[k][c] += int'(x0[c]);
    end
    push_sample(0, tau, x0);
    for (int k = 1; k < int'(plan_tiers[src_plan]); k++) begin
      if ((tau + 1) % (1 << k) == 0) begin
        for (int c = 0; c < NCHAN; c++) begin
          xk[c] = scrunch(scrunch_sum[k][c], k);
          scrunch_sum[k][c] = 0;
        end
        push_sample(k, tau >> k, xk);
      end
    end
    tau++;
  endfunction

  // ==========================================================================
  // SAMPLE SOURCE
  // ==========================================================================
  byte   hist_x      [TIERS][$];  // [batch][channel][lane] since reset
  tags_t hist_tags   [TIERS][$];
  int    hist_plan   [TIERS][$];
  int    hist_from   [TIERS][$];  // first sample written under the batch's plan
  byte   build_x     [TIERS][NCHAN*LANES];
  tags_t build_tags  [TIERS];
  int    last_plan_of[TIERS];  // plan of the tier's last batch
  int    from_of     [TIERS];
  int    order_q     [$];  // tier * 2^20 + batch, in completion order
  int    expect_q    [$];
  int    src_chan = 0;
  longint unsigned accepted = 0;
  longint unsigned tier_batches[TIERS];

  task automatic present();
    int k;
    if (pend_tier.size() == 0) next_decimated();
    k = pend_tier[0];
    drive_sample(pend_x[src_chan], src_chan, pend_epoch[0], 0, pend_count[0], time_t'(pend_j[0]));
    samp.tier <= tier_t'(k);
  endtask

  task automatic advance();
    int k = int'(samp.tier);
    int lane = int'(samp.t[1:0]);
    build_x[k][src_chan*LANES+lane] = byte'(q_t'(samp.q));
    if (src_chan == 0) begin
      build_tags[k].count[lane] = samp.count;
      build_tags[k].fill[lane]  = samp.fill;
      build_tags[k].epoch       = samp.epoch;
      build_tags[k].beam        = '0;
      build_tags[k].tier        = tier_t'(k);
      if (lane == 0) begin
        build_tags[k].t       = samp.t;
        build_tags[k].restart = samp.restart;
        if (pend_plan[0] != last_plan_of[k]) from_of[k] = 4 * hist_tags[k].size();
        last_plan_of[k] = pend_plan[0];
      end else begin
        build_tags[k].restart = build_tags[k].restart | samp.restart;
      end
    end
    src_chan++;
    if (src_chan == NCHAN) begin
      src_chan = 0;
      void'(pend_tier.pop_front());
      void'(pend_j.pop_front());
      void'(pend_plan.pop_front());
      void'(pend_epoch.pop_front());
      void'(pend_count.pop_front());
      for (int c = 0; c < NCHAN; c++) void'(pend_x.pop_front());
      if (lane == LANES - 1) begin
        for (int i = 0; i < int'(NCHAN * LANES); i++) hist_x[k].push_back(build_x[k][i]);
        hist_tags[k].push_back(build_tags[k]);
        hist_plan[k].push_back(last_plan_of[k]);
        hist_from[k].push_back(from_of[k]);
        order_q.push_back((k << 20) + hist_tags[k].size() - 1);
        expect_q.push_back((k << 20) + hist_tags[k].size() - 1);
        tier_batches[k]++;
      end
    end
  endtask

  // Reset drops the sample in flight and the history, and the tier grids
  // start again at a multiple of 32 decimated samples
  task automatic clear_source();
    pend_tier.delete();
    pend_j.delete();
    pend_plan.delete();
    pend_epoch.delete();
    pend_count.delete();
    pend_x.delete();
    order_q.delete();
    expect_q.delete();
    src_chan = 0;
    tau = (tau + 31) & ~31;
    for (int k = 0; k < TIERS; k++) begin
      hist_x[k].delete();
      hist_tags[k].delete();
      hist_plan[k].delete();
      hist_from[k].delete();
      last_plan_of[k] = -1;
      for (int c = 0; c < NCHAN; c++) scrunch_sum[k][c] = 0;
    end
  endtask

  always @(posedge clk) begin
    bit holding;
    if (!rst_n) begin
      samp_valid <= 1'b0;
      clear_source();
    end else begin
      holding = samp_valid && !samp_ready;
      if (samp_valid && samp_ready) begin
        accepted++;
        advance();
      end
      if (!holding) begin
        if ((src_on || pend_tier.size() != 0) && ($urandom_range(99, 0) < src_valid_pct)) present();
        else samp_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // SNR READY
  // ==========================================================================
  always @(posedge clk) drive_snr_ready();

  // ==========================================================================
  // SWEEP ORDER
  // ==========================================================================
  // Every sweep takes the oldest completed batch, whatever its tier
  longint unsigned order_checks = 0;
  longint unsigned tier_changes = 0;
  int              last_swept_tier = -1;

  always @(posedge clk) begin
    if (rst_n && sweep_start) begin
      if (order_q.size() == 0) begin
        fail("sweep with no batch staged");
      end else begin
        automatic int k = order_q[0] >> 20;
        automatic int m = order_q[0] & 20'hF_FFFF;
        void'(order_q.pop_front());
        order_checks++;
        if (sweep_tags != hist_tags[k][m])
          fail($sformatf("sweep of tier %0d where tier %0d batch %0d completed first", sweep_tags.tier, k, m));
        if (k != last_swept_tier) tier_changes++;
        last_swept_tier = k;
        seen_plan = hist_plan[k][m];
      end
    end
  end

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  int              cur_tier = -1;
  int              cur_batch = -1;
  int              cur_index = 0;
  int              cur_plan = -1;
  bit              cur_up = 1'b1;
  bit              cur_defined = 1'b0;
  int              last_sweep_plan = -1;
  int              serpentine_count = 0;
  longint unsigned checked = 0;
  longint unsigned unchecked = 0;
  longint unsigned beats = 0;
  longint unsigned down_sweeps = 0;
  longint unsigned deep_sweeps[TIERS];
  longint unsigned tier_checked[TIERS];

  function automatic int expected_sample(int k, int m, int lane, int p, int d, output bit defined);
    int total = 0;
    defined = 1'b1;
    for (int c = 0; c < NCHAN; c++) begin
      int j = 4 * m + lane - tier_delay(p, k, c, d);
      if (j < hist_from[k][m]) defined = 1'b0;
      else total += int'(hist_x[k][((j/4)*NCHAN+c)*LANES+(j%4)]);
    end
    return total;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dd_valid) begin
      int p;
      int d;
      int ndm;
      int k;
      beats++;
      if (dd.first_dm) begin
        if (cur_batch >= 0) fail($sformatf("sweep of tier %0d cut short", cur_tier));
        if (expect_q.size() == 0) $fatal(1, "%s: beats with no batch", BENCH);
        cur_tier  = expect_q[0] >> 20;
        cur_batch = expect_q[0] & 20'hF_FFFF;
        void'(expect_q.pop_front());
        cur_index = 0;
        cur_defined = 1'b1;
        cur_plan = hist_plan[cur_tier][cur_batch];
        // One tier keeps the serpentine order from the plan load on
        if (cur_plan != last_sweep_plan) serpentine_count = 0;
        last_sweep_plan = cur_plan;
        cur_up = (plan_tiers[cur_plan] > 1) || (serpentine_count % 2 == 0);
        serpentine_count++;
        if (!cur_up) down_sweeps++;
      end
      if (cur_batch < 0) begin
        fail("beat outside a sweep");
      end else begin
        k   = cur_tier;
        p   = cur_plan;
        ndm = int'(tier_ndm[p][k]);
        d   = cur_up ? cur_index : ndm - 1 - cur_index;
        if (int'(dd.dm) != d)
          fail($sformatf("tier %0d batch %0d trial %0d has DM %0d, expected %0d", k, cur_batch, cur_index,
                         dd.dm, d));
        if (dd.first_dm != (cur_index == 0)) fail($sformatf("first_dm wrong at DM %0d", d));
        if (dd.last_dm != (cur_index == ndm - 1)) fail($sformatf("last_dm wrong at DM %0d", d));
        if (dd.tags != hist_tags[k][cur_batch]) fail($sformatf("tier %0d batch %0d tags differ", k, cur_batch));
        for (int lane = 0; lane < LANES; lane++) begin
          bit defined;
          int want;
          want = expected_sample(k, cur_batch, lane, p, d, defined);
          if (defined) begin
            checked++;
            tier_checked[k]++;
            if (int'(dd_t'(dd.sample[lane])) != want)
              fail($sformatf("tier %0d batch %0d DM %0d lane %0d: got %0d, expected %0d", k, cur_batch, d,
                             lane, dd_t'(dd.sample[lane]), want));
          end else begin
            unchecked++;
            cur_defined = 1'b0;
          end
        end
        cur_index++;
        if (cur_index == ndm) begin
          if (cur_defined && (tier_max[p][k] + DELAY_MARGIN == tier_region[p][k])) deep_sweeps[k]++;
          cur_batch = -1;
        end
      end
    end
    if (!rst_n) begin
      cur_batch = -1;
      last_sweep_plan = -1;
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  function automatic int fewest_batches();
    return int'(tier_batches[0]);
  endfunction

  function automatic bit all_swept();
    return (expect_q.size() == 0) && (pend_tier.size() == 0) && (src_chan == 0);
  endfunction

  task automatic run_decimated(int n);
    int target = tau + n;
    while (tau < target) @(posedge clk);
  endtask

  initial begin
    int ndm[TIERS];
    int dm0[TIERS];
    int region[TIERS];
    int p_rising;
    int p_one;
    int p_falling;
    int p_two;

    o_done = 1'b0;
    samp_valid = 1'b0;
    samp = '0;
    snr_ready = 1'b0;
    for (int k = 0; k < TIERS; k++) begin
      last_plan_of[k] = -1;
      from_of[k] = 0;
      tier_batches[k] = 0;
      deep_sweeps[k] = 0;
      tier_checked[k] = 0;
      for (int c = 0; c < NCHAN; c++) scrunch_sum[k][c] = 0;
    end

    // Regions 1:1:2:4 with the host's DM0 chain
    ndm = '{16, 16, 16, 16};
    dm0 = '{0, 8, 12, 14};
    region = '{256, 256, 512, 1024};
    p_rising = new_tier_plan(4, ndm, dm0, region, 0, 1'b1);

    // One tier over the whole line, as the release plan
    ndm = '{32, 0, 0, 0};
    dm0 = '{$urandom_range(40, 0), 0, 0, 0};
    region = '{2048, 0, 0, 0};
    p_one = new_tier_plan(1, ndm, dm0, region, 300, 1'b1);

    // Regions 4:2:1:1, every tier at its deepest delay
    ndm = '{16, 16, 16, 16};
    dm0 = '{112, 48, 16, 16};
    region = '{1024, 512, 256, 256};
    p_falling = new_tier_plan(4, ndm, dm0, region, 0, 1'b1);

    // Two tiers of unequal rows
    ndm = '{32, 16, 0, 0};
    dm0 = '{$urandom_range(20, 0), 24, 0, 0};
    region = '{512, 1024, 0, 0};
    p_two = new_tier_plan(2, ndm, dm0, region, 0, 1'b1);

    leave_reset();

    // Four tiers with random gaps and snr ready
    shadow_plan = p_rising;
    next_plan = p_rising;
    src_valid_pct = 60;
    snr_ready_pct = 70;
    src_on = 1'b1;
    run_decimated(600);

    // Four tiers to one and back, the shadow plan changed ahead of the switch
    apply_plan(p_one);
    src_valid_pct = 100;
    snr_ready_pct = 100;
    run_decimated(400);
    apply_plan(p_falling);

    // Staging full behind snr while every tier completes batches
    snr_ready_pct = 0;
    wait_cycles(int'(NCHAN * LANES) * 40);
    snr_ready_pct = 90;
    src_valid_pct = 80;
    run_decimated(2200);

    apply_plan(p_two);
    run_decimated(300);

    // Reset in a sweep, then the two tiers again from a new grid
    while (!rd_valid) @(posedge clk);
    wait_cycles($urandom_range(150, 10));
    do_reset($urandom_range(4, 1));
    run_decimated(300);
    src_on = 1'b0;
    drain();
    wait_cycles(50);

    $display("%s: %0d samples taken, %0d beats, %0d samples checked, %0d undefined after a switch or reset", BENCH,
             accepted, beats, checked, unchecked);
    $display("%s: batches per tier %0d %0d %0d %0d, samples checked %0d %0d %0d %0d", BENCH, tier_batches[0],
             tier_batches[1], tier_batches[2], tier_batches[3], tier_checked[0], tier_checked[1],
             tier_checked[2], tier_checked[3]);
    $display("%s: %0d sweeps in completion order, %0d changes of tier, %0d down sweeps of the one-tier plan",
             BENCH, order_checks, tier_changes, down_sweeps);
    $display("%s: whole sweeps at the deepest delay per tier %0d %0d %0d %0d, switches at %p", BENCH,
             deep_sweeps[0], deep_sweeps[1], deep_sweeps[2], deep_sweeps[3], switch_times);
    if (checked < 20000) fail("too few samples checked");
    for (int k = 0; k < TIERS; k++) begin
      if (deep_sweeps[k] < 2) fail($sformatf("tier %0d has too few whole sweeps at its deepest delay", k));
      if (tier_checked[k] == 0) fail($sformatf("no sample of tier %0d checked", k));
    end
    if (down_sweeps == 0) fail("the one-tier plan never swept down");
    if (switch_times.size() != 4) fail("a plan switch is missing");
    o_done = 1'b1;
  end

endmodule
