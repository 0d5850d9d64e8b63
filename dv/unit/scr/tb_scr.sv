// Time-scrunching against a reference written from the interface specification.
module tb_scr;

  import igz_pkg::*;

  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned TIERS = 4;
  localparam int unsigned CYCLE_LIMIT = 400_000;
  localparam longint unsigned WRAP_START = 64'h1_0000_0000 - 64'd160;  // crosses the 2^32 wrap

  // ==========================================================================
  // CLOCK, RESET AND UNIT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  plan_t plan = '0;
  logic in_valid = 1'b0;
  logic in_ready;
  samp_t in_samp = '0;
  int in_tiers = 1;  // tiers of the plan of the sample on the input, bench side only
  longint unsigned in_t_ext = 0;  // its time without wrapping
  logic out_valid;
  logic out_ready = 1'b0;
  samp_t out_samp;

  igz_scr #(
      .NCHAN(NCHAN),
      .TIERS(TIERS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_samp_valid(in_valid),
      .o_samp_ready(in_ready),
      .i_samp      (in_samp),
      .i_plan      (plan),
      .o_samp_valid(out_valid),
      .i_samp_ready(out_ready),
      .o_samp      (out_samp)
  );

  int unsigned run_cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) run_cycle <= run_cycle + 1;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", run_cycle, text);
  endtask

  // ==========================================================================
  // REFERENCE
  // ==========================================================================
  // Requantization of a tier sum, with the floor division written out
  function automatic q_t requantize(int tier, int sum);
    int scale;
    int frac;
    int numerator;
    int result;
    scale = (tier == 2) ? 1 : 181;
    frac = (tier == 1) ? 8 : (tier == 2) ? 1 : 9;
    numerator = sum * scale + (1 << (frac - 1));
    result = numerator / (1 << frac);
    if ((numerator < 0) && (result * (1 << frac) != numerator)) result = result - 1;
    if (result > 7) result = 7;
    if (result < -8) result = -8;
    return q_t'(result);
  endfunction

  samp_t expected[$];
  int sums[1:3][NCHAN];
  logic tier_fill[1:3];
  logic tier_restart[1:3];
  int ref_chan = 0;

  // Counts of what the run reached
  int unsigned n_passes[1:3] = '{0, 0, 0};
  int unsigned n_compared = 0;
  int unsigned n_clipped = 0;
  int unsigned n_in_held_by_pass = 0;
  int unsigned n_out_stalled = 0;
  int unsigned n_resets = 0;
  int unsigned n_tier_fill = 0;
  int unsigned n_tier_restart = 0;
  int unsigned n_wraps_seen = 0;

  // The reference follows the accepted input, channel by channel
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      samp_t tier_samp;
      expected.push_back(in_samp);
      if (in_samp.first) begin
        for (int k = 1; k <= 3; k++) begin
          if ((in_t_ext % (64'd1 << k)) == 0) begin
            tier_fill[k] = 1'b0;
            tier_restart[k] = 1'b0;
          end
          tier_fill[k] = tier_fill[k] | in_samp.fill;
          tier_restart[k] = tier_restart[k] | in_samp.restart;
        end
      end
      for (int k = 1; k <= 3; k++) begin
        if ((in_t_ext % (64'd1 << k)) == 0) sums[k][ref_chan] = 0;
        sums[k][ref_chan] += int'(in_samp.q);
      end
      if (in_samp.last) begin
        for (int k = 1; k < in_tiers; k++) begin
          if ((in_t_ext % (64'd1 << k)) == (64'd1 << k) - 1) begin
            n_passes[k]++;
            if (tier_fill[k]) n_tier_fill++;
            if (tier_restart[k]) n_tier_restart++;
            for (int c = 0; c < NCHAN; c++) begin
              tier_samp = '0;
              tier_samp.q = requantize(k, sums[k][c]);
              tier_samp.first = (c == 0);
              tier_samp.last = (c == NCHAN - 1);
              tier_samp.fill = tier_fill[k];
              tier_samp.restart = tier_restart[k];
              tier_samp.epoch = in_samp.epoch;
              tier_samp.tier = tier_t'(k);
              tier_samp.count = in_samp.count;
              tier_samp.t = time_t'(in_t_ext >> k);
              if ((tier_samp.q == 4'sd7) || (tier_samp.q == -4'sd8)) n_clipped++;
              expected.push_back(tier_samp);
            end
          end
        end
        ref_chan = 0;
      end else begin
        ref_chan++;
      end
    end
  end

  // Output check
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        samp_t want;
        want = expected.pop_front();
        n_compared++;
        if (out_samp !== want) begin
          fail($sformatf(
               "tier %0d t %0d first %0b: q %0d want %0d, fields %h want %h",
               want.tier,
               want.t,
               want.first,
               out_samp.q,
               want.q,
               out_samp,
               want
               ));
        end
      end
    end
    if (rst_n && in_valid && !in_ready && u_dut.pass_busy_r) n_in_held_by_pass++;
    if (rst_n && out_valid && !out_ready) n_out_stalled++;
  end

  // ==========================================================================
  // DRIVER
  // ==========================================================================
  int unsigned valid_pct = 100;
  int unsigned ready_pct = 100;

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
  end

  // Sends one tier-0 sample, channel by channel; gives up at a reset
  task automatic send_sample(longint unsigned t_ext, int tiers, logic epoch, count_t count,
                             logic fill, logic restart, output logic cut);
    cut = 1'b0;
    for (int c = 0; c < NCHAN; c++) begin
      while ($urandom_range(
          99
      ) >= valid_pct) begin
        in_valid <= 1'b0;
        @(posedge clk);
        if (!rst_n) begin
          cut = 1'b1;
          return;
        end
      end
      in_valid <= 1'b1;
      if ($urandom_range(9) == 0) in_samp.q <= ($urandom_range(1) != 0) ? 4'sd7 : -4'sd8;
      else in_samp.q <= q_t'($urandom_range(15));
      in_samp.power <= dpower_t'($urandom);
      in_samp.first <= (c == 0);
      in_samp.last <= (c == NCHAN - 1);
      in_samp.fill <= fill;
      in_samp.restart <= restart;
      in_samp.epoch <= epoch;
      in_samp.beam <= '0;
      in_samp.tier <= '0;
      in_samp.count <= count;
      in_samp.t <= time_t'(t_ext);
      in_tiers <= tiers;
      in_t_ext <= t_ext;
      do begin
        @(posedge clk);
        if (!rst_n) begin
          in_valid <= 1'b0;
          cut = 1'b1;
          return;
        end
      end while (!in_ready);
    end
  endtask

  // State of the stream after a reset: time from start, first plan of the given tiers
  longint unsigned drv_t_ext;
  logic drv_epoch;
  int drv_tiers;
  count_t drv_count;

  // Valid drops only where the driver goes idle, never between two samples.
  // Under Verilator 5.052 the first of two nonblocking writes of one variable
  // in a time step wins, which would put a gap in valid that the driver misses.
  task automatic idle();
    in_valid <= 1'b0;
  endtask

  // Sends samples up to (not including) time stop under the plan in force
  task automatic send_until(longint unsigned stop, int fill_pct, int restart_pct, output logic cut);
    cut = 1'b0;
    while (drv_t_ext < stop) begin
      send_sample(drv_t_ext, drv_tiers, drv_epoch, drv_count, $urandom_range(99) < fill_pct,
                  $urandom_range(99) < restart_pct, cut);
      if (cut) return;
      if (time_t'(drv_t_ext) == '1) n_wraps_seen++;
      drv_t_ext++;
      drv_count = drv_count + COUNT_W'($urandom_range(2, 1));
    end
  endtask

  // Switches the plan at the current time, which the caller has aligned. Every
  // epoch must carry a sample, as norm takes a plan only with one.
  task automatic switch_plan(int tiers);
    drv_epoch = !drv_epoch;
    plan.tiers <= TIERS_W'(tiers);
    drv_tiers = tiers;
  endtask

  // Next switch time allowed from now for a change between two tier counts
  function automatic longint unsigned switch_time(longint unsigned now, int tiers_a, int tiers_b);
    longint unsigned step;
    step = 64'd4 << (((tiers_a > tiers_b) ? tiers_a : tiers_b) - 1);
    return ((now + step - 1) / step) * step;
  endfunction

  task automatic reset_block(int cycles);
    in_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    expected.delete();
    ref_chan = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic start_stream(longint unsigned t_start, int tiers);
    drv_t_ext = t_start;
    drv_epoch = 1'b1;
    drv_count = COUNT_W'({$urandom, $urandom});
    switch_plan(tiers);
  endtask

  task automatic drain();
    int unsigned quiet;
    idle();
    quiet = 0;
    while ((expected.size() != 0) && (quiet < 5_000)) begin
      @(posedge clk);
      quiet++;
    end
    if (expected.size() != 0) fail($sformatf("%0d outputs never came", expected.size()));
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    logic cut;
    int tiers_now;
    int tiers_next;
    longint unsigned at;

    reset_block(4);

    // Steady flow, then the plan switch 4 -> 1 -> 4
    start_stream(0, 4);
    valid_pct = 100;
    ready_pct = 100;
    send_until(96, 0, 0, cut);
    switch_plan(1);
    send_until(160, 0, 0, cut);
    switch_plan(4);
    send_until(256, 5, 3, cut);
    drain();

    // Backpressure, stalls and random plan switches on aligned times
    valid_pct = 70;
    ready_pct = 60;
    tiers_now = 4;
    for (int round = 0; round < 12; round++) begin
      tiers_next = $urandom_range(TIERS, 1);
      at = switch_time(drv_t_ext + 1 + $urandom_range(40), tiers_now, tiers_next);
      send_until(at, 10, 5, cut);
      switch_plan(tiers_next);
      tiers_now = tiers_next;
    end
    send_until(drv_t_ext + 40, 10, 5, cut);
    drain();

    // Reset in mid-traffic, then a stream that crosses the wrap of t
    fork
      begin
        ready_pct = 50;
        send_until(drv_t_ext + 200, 10, 5, cut);
        idle();
      end
      begin
        repeat ($urandom_range(3000, 800)) @(posedge clk);
      end
    join_any
    reset_block($urandom_range(5, 1));
    disable fork;
    n_resets++;
    start_stream(WRAP_START, 4);
    valid_pct = 90;
    ready_pct = 80;
    send_until(WRAP_START + 64, 10, 5, cut);
    switch_plan(2);
    send_until(WRAP_START + 320, 10, 5, cut);
    drain();

    // Reset while a pass runs
    at = switch_time(drv_t_ext, 2, 4);
    send_until(at, 10, 5, cut);
    switch_plan(4);
    fork
      begin
        send_until(drv_t_ext + 64, 10, 5, cut);
        idle();
      end
      begin
        wait (u_dut.pass_busy_r && (u_dut.pass_tier_r == 2'd2));
        repeat ($urandom_range(20)) @(posedge clk);
      end
    join_any
    reset_block(2);
    disable fork;
    n_resets++;
    start_stream(0, 3);
    send_until(64, 10, 5, cut);
    drain();

    repeat (20) @(posedge clk);
    $display("compared %0d outputs, passes of tiers 1, 2, 3: %0d %0d %0d", n_compared, n_passes[1],
             n_passes[2], n_passes[3]);
    $display("clipped tier samples %0d, tier samples with fill %0d, with restart %0d", n_clipped,
             n_tier_fill, n_tier_restart);
    $display("input held by a pass %0d cycles, output stalled %0d cycles, resets %0d, wraps %0d",
             n_in_held_by_pass, n_out_stalled, n_resets, n_wraps_seen);
    if (n_passes[3] == 0) fail("no pass of tier 3");
    if (n_clipped == 0) fail("no tier sample was clipped");
    if (n_tier_fill == 0) fail("no tier sample carried a fill");
    if (n_tier_restart == 0) fail("no tier sample carried a restart");
    if (n_in_held_by_pass == 0) fail("input never held by a pass");
    if (n_wraps_seen == 0) fail("time never wrapped");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (run_cycle > CYCLE_LIMIT) begin
      $display("FAIL: cycle watchdog");
      $fatal(1, "cycle watchdog");
    end
  end

endmodule
