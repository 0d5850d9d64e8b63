module tb_snr;

  import igz_pkg::*;
  import snr_ref_pkg::*;

  localparam string BENCH = "tb_snr";
  parameter int unsigned NDM_MAX = TEST_NDM;
  localparam int unsigned BEAMS = 1;
  localparam int unsigned TIERS = 1;
  localparam int unsigned BEAM_NGROUP = NDM_MAX / DM_PER_GROUP;
  localparam int CYCLE_LIMIT = 8_000_000;
  localparam int GAP_MAX = 40;
  localparam int RESET_CYCLES_MAX = 6;
  localparam int PULSE_AMP = 60;

  `include "snr_bench.svh"

  // Four-beam build, run alongside
  bit beams_done;
  int beams_errors;

  tb_snr_beams u_beams (
      .o_done  (beams_done),
      .o_errors(beams_errors)
  );

  // Tiered build, run alongside
  bit tiers_done;
  int tiers_errors;

  tb_snr_tiers u_tiers (
      .o_done  (tiers_done),
      .o_errors(tiers_errors)
  );

  // ==========================================================================
  // WATCHDOG
  // ==========================================================================
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  task automatic add_pulse(int batch, int dm, int width_code);
    pulse_t p;
    p.beam = 0;
    p.t0 = batch * 4 + $urandom_range(3);
    p.width = 1 << width_code;
    p.dm = dm;
    p.amp = PULSE_AMP + $urandom_range(200) + 600 / p.width;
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
    add_random_pulses(0, count, 4 * first_batch, batches);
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
    for (int i = 0; i < 12; i++) add_pulse(batch_index[0] + 2 + 12 * i, 16 * (i % 4) + 8, i % 4);
    calib_on = 1;
    repeat (150) run_sweep();
    calib_on = 0;
    add_pulses(40, batch_index[0] + 2, 40);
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
      add_pulse(batch_index[0], 16 * g + 8, 0);
      add_pulse(batch_index[0] + 1, 16 * g + 4, 0);
    end
    run_sweep(0, 1);
    add_pulses(10, batch_index[0] + 10, 15);
    repeat (30) run_sweep();
    gap_max = 40;

    // Plan switch to fewer DMs, no warm-up, lower threshold
    set_plan(16'h0433, 0, 1, 8, 32, 7);
    epoch = !epoch;
    going_up = 1;
    add_pulses(10, batch_index[0] + 6, 20);
    repeat (30) run_sweep();

    // A floor above every deviation gives no hit
    set_plan(16'h04a7, 1, 4000, 8, 32, 8);
    epoch = !epoch;
    going_up = 1;
    add_pulses(10, batch_index[0] + 8, 15);
    repeat (25) run_sweep();

    // Without noise the deviation is zero: a floor of zero lets every pulse
    // through at full scale, and equal S/N at several widths goes to the narrowest
    set_plan(16'h0400, 1, 0, 8, 32);
    epoch = !epoch;
    going_up = 1;
    noise_half = 0;
    add_pulses(10, batch_index[0] + 6, 15);
    repeat (25) run_sweep();
    noise_half = 16;

    // Reset in mid-sweep, plan B again after it
    set_plan(16'h0511, 2, 1, 12, 48);
    run_sweep(0, 0, 20);
    add_pulses(10, batch_index[0] + 8, 20);
    repeat (30) run_sweep();

    // Reset while a group update is being computed and written back
    for (int delay = 14; delay <= 34; delay += 4) begin
      run_sweep(0, 0, 15, delay);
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
    wait (tiers_done);
    if (tiers_errors != 0) fail($sformatf("%0d errors in the tiered build", tiers_errors));
    check_end();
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
