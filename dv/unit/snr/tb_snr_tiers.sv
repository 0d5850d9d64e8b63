// Boxcar and S/N units of the tiered build, with the sweeps of the tiers interleaved.
module tb_snr_tiers
  import igz_pkg::*;
  import snr_ref_pkg::*;
(
    output bit o_done,
    output int o_errors
);

  localparam string BENCH = "tb_snr_tiers";
  localparam int unsigned BEAMS = 1;
  localparam int unsigned TIERS = TIERS_LIMIT;
  localparam int unsigned NDM_MAX = TEST4_NDM;  // room for unequal tiers
  localparam int unsigned BEAM_NGROUP = NDM_MAX / DM_PER_GROUP;
  localparam int GAP_MAX = 30;
  localparam int RESET_CYCLES_MAX = 4;
  localparam int PULSE_AMP = 80;

  typedef int tier_values_t[TIERS_LIMIT];

  `include "snr_bench.svh"

  assign o_errors = errors;

  // ==========================================================================
  // BLANKING RULE
  // ==========================================================================
  // Each tier's blanking is predicted here from its own restarts, delays and
  // batch times, apart from the reference model. A tier's batches follow
  // each other by four tier samples, so after a restart at T0 the batch at t
  // is blanked while t - T0 is below the stale window rounded up to a batch,
  // plus SNR_WARM batches.
  bit restart_due            [TIERS];
  int restart_time           [TIERS];
  int stale_len              [TIERS];
  int warm_batches = 0;
  bit expect_blank           [longint];
  int blank_rule_checked = 0;
  int stale_lengths_seen     [int];

  function automatic longint batch_key(int tier, time_t t);
    return (longint'(tier) << 32) | longint'(t);
  endfunction

  always @(posedge clk) begin
    if (rst_n && batch_valid && !batch.last) begin
      automatic longint key = batch_key(int'(batch.tags.tier), batch.tags.t);
      if (!expect_blank.exists(key)) begin
        fail($sformatf(
             "start event of tier %0d at %0d that was never swept", batch.tags.tier, batch.tags.t));
      end else if (batch.blanked != expect_blank[key]) begin
        fail($sformatf(
             "tier %0d batch at %0d: blanked %0b, the rule gives %0b",
             batch.tags.tier,
             batch.tags.t,
             batch.blanked,
             expect_blank[key]
             ));
      end else begin
        blank_rule_checked++;
      end
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  // The shadow plan changes ahead of the epoch, as it does when a plan is
  // accepted while old-epoch batches are still on their way. Rows are laid out
  // in tier order from row 0, as validation does.
  int           next_tiers;
  tier_values_t next_trials;
  tier_values_t next_delays;
  int           next_warm;

  task automatic load_plan(int thr, int warm, int tiers, tier_values_t trials, tier_values_t delays,
                           int rate = 6);
    int base = 0;
    plan.snr_thr   = 16'(thr);
    plan.snr_rate  = 4'(rate);
    plan.snr_warm  = 8'(warm);
    plan.snr_floor = 16'd1;
    plan.ndm       = NDM_W'(trials[0]);
    plan.max_delay = delay_t'(delays[0]);
    plan.tiers     = TIERS_W'(tiers);
    plan.tier      = '0;
    for (int k = 0; k < tiers; k++) begin
      plan.tier[k].ndm       = NDM_W'(trials[k]);
      plan.tier[k].dm0       = DM0_W'(trials[k] * k);
      plan.tier[k].region    = TIER_REGION_W'(256 << k);
      plan.tier[k].max_delay = delay_t'(delays[k]);
      plan.tier[k].row_base  = NDM_W'(base);
      base += trials[k];
    end
    next_tiers  = tiers;
    next_trials = trials;
    next_delays = delays;
    next_warm   = warm;
  endtask

  // The next batches carry the new epoch
  task automatic switch_epoch();
    for (int k = 0; k < TIERS; k++) begin
      tier_ndm[k]    = (k < next_tiers) ? next_trials[k] : 0;
      stale_len[k]   = next_delays[k] + 16;
      restart_due[k] = 1;
      if (k < next_tiers) stale_lengths_seen[stale_len[k]] = 1;
    end
    ndm          = next_trials[0];
    plan_tiers   = next_tiers;
    warm_batches = next_warm;
    epoch        = !epoch;
    going_up     = 1;
  endtask

  task automatic switch_plan(int thr, int warm, int tiers, tier_values_t trials,
                             tier_values_t delays, int rate = 6);
    load_plan(thr, warm, tiers, trials, delays, rate);
    switch_epoch();
  endtask

  task automatic run_tier(int tier, bit restart_tag = 0, int abort_at = -1);
    time_t t = beam_time(tier);
    if (restart_due[tier] || restart_tag) begin
      restart_due[tier]  = 0;
      restart_time[tier] = int'(t);
    end
    expect_blank[batch_key(tier, t)] = (int'(t) - restart_time[tier]) <
        4 * ((stale_len[tier] + 3) / 4) + 4 * warm_batches;
    run_sweep(tier, restart_tag, abort_at);
    if (abort_at >= 0) begin
      for (int k = 0; k < TIERS; k++) restart_due[k] = 1;
    end
  endtask

  // Sweeps in random tier order among the tiers allowed, same tier back to back included
  task automatic run_mixed(int sweeps, logic [TIERS-1:0] allowed);
    for (int i = 0; i < sweeps; i++) begin
      int tier;
      do tier = $urandom_range(TIERS - 1); while (!allowed[tier]);
      run_tier(tier);
    end
  endtask

  task automatic add_pulses(int tier, int count, int batches);
    add_random_pulses(tier, count, int'(beam_time(tier)) + 8, batches);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int seed;
    o_done = 0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed * 11 + 5));
    model = new(NDM_MAX, BEAMS, TIERS);
    foreach (batch_index[k]) batch_index[k] = 0;

    // Four tiers of unequal rows and delays, first beat in the first cycle after reset
    switch_plan(16'h05c3, 2, 4, '{32, 16, 48, 16}, '{40, 12, 60, 4});
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_mixed(80, 4'b1111);
    for (int k = 0; k < TIERS; k++) add_pulses(k, 6, 30);
    run_mixed(160, 4'b1111);

    // A restarted batch of tier 2 blanks tier 2 alone
    for (int k = 0; k < TIERS; k++) add_pulses(k, 4, 24);
    run_tier(2, 1);
    run_mixed(100, 4'b1111);

    // Down to one tier, which sweeps up and down in turn. Old-epoch batches
    // of every tier are swept after the new plan is loaded.
    load_plan(16'h0500, 1, 1, '{64, 0, 0, 0}, '{24, 0, 0, 0});
    run_mixed(6, 4'b1111);
    switch_epoch();
    add_pulses(0, 6, 30);
    repeat (50) run_tier(0);

    // Three tiers with the rows moved. Tier 1 stays idle for a while after the switch.
    load_plan(16'h0480, 1, 3, '{16, 64, 16, 0}, '{8, 30, 50, 0});
    repeat (3) run_tier(0);
    switch_epoch();
    run_mixed(30, 4'b0101);
    for (int k = 0; k < 3; k++) add_pulses(k, 4, 24);
    run_mixed(130, 4'b0111);

    // Four tiers again, sweeps back to back: a tier's next sweep may read the
    // group that the last sweep of another tier has just updated
    gap_max = 0;
    load_plan(16'h0520, 3, 4, '{16, 48, 16, 32}, '{20, 44, 6, 70}, 7);
    run_mixed(4, 4'b0111);
    switch_epoch();
    for (int k = 0; k < TIERS; k++) add_pulses(k, 4, 40);
    run_mixed(200, 4'b1111);
    gap_max = GAP_MAX;

    // Reset in mid-sweep
    run_tier(3, 0, 10);
    for (int k = 0; k < TIERS; k++) add_pulses(k, 4, 30);
    run_mixed(160, 4'b1111);

    repeat (60) @(posedge clk);
    finish();
  end

  task automatic finish();
    check_end();
    for (int k = 0; k < TIERS; k++) begin
      $display("tb_snr_tiers: tier %0d hits %0d, blanked sweeps %0d, live sweeps %0d", k,
               beam_hits[k], beam_blanked[k], beam_live[k]);
      if (beam_hits[k] < 5) fail($sformatf("tier %0d: only %0d hits", k, beam_hits[k]));
      if (beam_blanked[k] < 3 || beam_live[k] < 20) fail($sformatf("tier %0d: too few sweeps", k));
    end
    if (stats_checked < 500) fail($sformatf("only %0d stats rows checked", stats_checked));
    if (blank_rule_checked < 500) begin
      fail($sformatf("only %0d batches checked against the blanking rule", blank_rule_checked));
    end
    if (stale_lengths_seen.num() < 8) fail("too few different delays");
    if (same_beam_back_to_back < 40) fail("too few sweeps of one tier back to back");
    if (blank_while_other_live < 3) fail("no tier blanked while another was live");
    $display(
        "tb_snr_tiers: box beats %0d, stats rows %0d, group states %0d, outputs %0d, hits %0d, blanked batches %0d, blanking rule %0d, same tier back to back %0d",
        box_checked, stats_checked, state_checked, out_checked, hits_seen, blank_events,
        blank_rule_checked, same_beam_back_to_back);
    o_done = 1;
  endtask

endmodule
