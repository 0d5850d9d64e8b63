// Four-beam cases of the clusterer, one reference model per beam.
module clus_beams_bench
  import igz_pkg::*;
  import clus_ref_pkg::*;
(
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int BEAMS = 4;
  localparam int NDM = 32;  // trials per beam in the four-beam test build
  localparam longint COUNT_BASE = 48'h0567_0000_0000;
  localparam int QUIET_CYCLES = 400;  // batch ends of four beams can queue in the unit
  localparam string FAIL_PREFIX = "beams: ";

  // Random traffic: pulses, DMs per pulse, noise hits, odds of a noise burst
  // and its size
  localparam int RANDOM_PULSES = 2;
  localparam int RANDOM_PULSE_DMS = 5;
  localparam int RANDOM_NOISE = 4;
  localparam int RANDOM_BURST_ODDS = 30;
  localparam int RANDOM_BURST_MIN = 30;
  localparam int RANDOM_BURST_MAX = 100;

  `include "clus_bench.svh"

  // ==========================================================================
  // DRIVER
  // ==========================================================================
  time_t next_t[BEAMS];
  bit    plan_loaded;  // the unit's plan switch, tracked from the batch events sent
  bit    plan_epoch;
  int    want_plan_done;

  task automatic send_batch_event(int beam, time_t t, bit last);
    @(posedge clk);
    batch_valid <= 1'b1;
    batch <= make_batch(beam, t, last);
    // The limits are shared, so every beam's model switches here, also a beam
    // that sent nothing in the last epoch and would not see the bit change
    if (!plan_loaded || (plan_epoch != epoch)) begin
      plan_loaded = 1;
      plan_epoch  = epoch;
      want_plan_done++;
      for (int b = 0; b < BEAMS; b++) begin
        ref_model[b].loaded = 0;
        ref_model[b].plan_check(epoch, plan);
      end
    end
    if (last) ref_model[beam].batch_end(t, epoch, plan);
    else ref_model[beam].batch_start(t, count_of(beam, t), epoch, plan);
    @(posedge clk);
    batch_valid <= 1'b0;
  endtask

  // One upward sweep of one beam, as every four-beam sweep runs
  task automatic run_sweep(int beam, hit_t hits[$], int idle_slots = 0);
    time_t t;
    t = next_t[beam];
    sweep_order(hits, 0);
    send_batch_event(beam, t, 0);
    send_hits(beam, hits, idle_slots);
    repeat (4) @(posedge clk);
    send_batch_event(beam, t, 1);
    next_t[beam] = t + time_t'(LANES);
    repeat ($urandom_range(gap_max, gap_min)) @(posedge clk);
  endtask

  // One sweep of each beam in a random order, skipping a beam now and then
  task automatic run_round(ref hit_t hits[BEAMS][$], input bit skip = 0, input int idle_slots = 0);
    int order[$];
    for (int b = 0; b < BEAMS; b++) order.push_back(b);
    order.shuffle();
    foreach (order[i]) begin
      if (skip && (hits[order[i]].size() == 0) && ($urandom_range(5) == 0)) continue;
      run_sweep(order[i], hits[order[i]], idle_slots);
    end
  endtask

  task automatic do_reset();
    reset_unit();
    plan_loaded = 0;
    want_plan_done = 0;
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // Empty sweeps of every beam until the models hold nothing
  task automatic settle_models();
    hit_t none  [BEAMS][$];
    int   guard;
    guard = 0;
    while (!models_idle() && (guard < 400)) begin
      run_round(none);
      guard++;
    end
    run_round(none);
  endtask

  task automatic compare(string name);
    for (int b = 0; b < BEAMS; b++) compare_beam(name, b);
    if (n_plan_done != want_plan_done) begin
      fail($sformatf("%s: %0d plan switches, expected %0d", name, n_plan_done, want_plan_done));
    end
  endtask

  task automatic finish_test(string name);
    settle_models();
    ready_pct = 100;
    sink_hold = 0;
    drain(40000);
    compare(name);
    do_reset();
  endtask

  // Each record after the second goes to the next beam, cyclically, that still
  // has records to send (the first two leave the FIFOs before the sink stalls)
  task automatic check_round_robin(string name);
    int left [BEAMS];
    int next;
    for (int b = 0; b < BEAMS; b++) left[b] = 0;
    foreach (beam_order[i]) left[beam_order[i]]++;
    for (int i = 0; i + 1 < beam_order.size(); i++) begin
      left[beam_order[i]]--;
      if (i == 0) continue;
      next = beam_order[i];
      for (int step = 1; step <= BEAMS; step++) begin
        next = (beam_order[i] + step) % BEAMS;
        if (left[next] > 0) break;
      end
      if (beam_order[i+1] != next) begin
        fail($sformatf(
             "%s: record %0d from beam %0d after beam %0d, round-robin gives %0d",
             name,
             i + 1,
             beam_order[i+1],
             beam_order[i],
             next
             ));
        break;
      end
    end
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // Pulses in every beam, beams 0 and 1 with the same times and DMs
  task automatic t_interleaved();
    hit_t hits[BEAMS][$];
    new_plan(8, 4, 64, 1000, 2);
    for (int r = 0; r < 10; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if ((r == 1) || (r == 5)) begin
          for (int d = 10; d < 14; d++) hits[b].push_back(make_hit(b, next_t[b] + 1, d, 500 + d));
        end
        if ((r % (b + 2)) == 1) begin
          for (int l = 0; l < 4; l++) begin
            hits[b].push_back(make_hit(b, next_t[b] + l, 20 + 2 * b + l, 300 + 10 * b));
          end
        end
        if ((b == 3) && (r == 3)) hits[b].push_back(make_hit(b, next_t[b] + 2, NDM - 1, 900));
      end
      run_round(hits);
      check_quiet($sformatf("interleaved round %0d", r));
    end
    finish_test("beams interleaved");
  endtask

  // Beam 3 sends nothing for a whole plan, and the next plan brings the epoch
  // bit back to the value beam 3 last saw. The unit's limits are shared, so
  // beam 3 must still use the newest plan (DMWIN 0 keeps its hits apart).
  task automatic t_plan_skip();
    hit_t hits[$];
    new_plan(8, 4, 64, 1000, 2);
    for (int b = 0; b < BEAMS; b++) begin
      hits.delete();
      hits.push_back(make_hit(b, next_t[b] + 1, 10, 300));
      run_sweep(b, hits);
    end
    new_plan(2, 2, 64, 1000, 2);
    for (int b = 0; b < BEAMS - 1; b++) begin
      hits.delete();
      run_sweep(b, hits);
    end
    new_plan(4, 0, 64, 1000, 2);
    for (int b = BEAMS - 1; b >= 0; b--) begin
      hits.delete();
      hits.push_back(make_hit(b, next_t[b] + 2, 20, 200));
      hits.push_back(make_hit(b, next_t[b] + 2, 22, 210));
      run_sweep(b, hits);
    end
    check_quiet("plan skip");
    finish_test("beams plan skip");
  endtask

  // A storm in beam 2 while the others carry pulses
  task automatic t_storm_one_beam();
    hit_t hits[BEAMS][$];
    int saved_min;
    int saved_max;
    saved_min = gap_min;
    saved_max = gap_max;
    gap_min   = 0;
    gap_max   = 2;
    new_plan(4, 2, 64, 60, 2);
    for (int r = 0; r < 8; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if ((b == 2) && (r < 5)) begin
          for (int d = 0; d < NDM; d++) begin
            for (int l = 0; l < 4; l++) hits[b].push_back(make_hit(b, next_t[b] + l, d, 100 + d));
          end
        end else if ((b != 2) && ((r + b) % 3 == 0)) begin
          hits[b].push_back(make_hit(b, next_t[b] + 1, 3 + 5 * b, 400));
          hits[b].push_back(make_hit(b, next_t[b] + 2, 4 + 5 * b, 420));
        end
      end
      run_round(hits);
      check_quiet($sformatf("storm round %0d", r));
    end
    gap_min = saved_min;
    gap_max = saved_max;
    finish_test("beams storm");
  endtask

  // Beam 0 floods just under the storm limit while the sink is stalled. Its
  // FIFO fills and drops, and the other beams keep every record.
  task automatic t_stall_flood();
    hit_t hits[BEAMS][$];
    new_plan(1, 0, 64, 12, 2);
    sink_hold = 1;
    for (int r = 0; r < 8; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if (b == 0) begin
          for (int d = 0; d < 10; d++) begin
            hits[b].push_back(make_hit(b, next_t[b] + (d % 4), 3 * d + (r % 2), 100 + d));
          end
        end else if ((r + b) % 2 == 0) begin
          hits[b].push_back(make_hit(b, next_t[b] + b, 7 * b, 200 + r));
        end
      end
      run_round(hits);
    end
    settle_models();
    repeat (500) @(posedge clk);
    sink_hold = 0;
    drain(40000);
    for (int b = 1; b < BEAMS; b++) begin
      if (n_ev_fifo_drop[b] != 0) fail($sformatf("stall flood: beam %0d dropped records", b));
    end
    if (n_ev_fifo_drop[0] == 0) fail("stall flood: beam 0 never filled its FIFO");
    check_round_robin("stall flood");
    // Beam 0's next record carries OVERFLOW, whichever beam sends first
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        hits[b].push_back(make_hit(b, next_t[b] + 1, 5 + b, 250));
      end
      run_round(hits);
    end
    finish_test("beams stall flood");
  endtask

  // Every beam holds records behind a stalled sink, then they leave round-robin
  task automatic t_round_robin();
    hit_t hits[BEAMS][$];
    new_plan(1, 0, 64, 1000, 2);
    sink_hold = 1;
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        for (int d = 0; d < 2 + b; d++) hits[b].push_back(make_hit(b, next_t[b] + 1, 4 * d, 150));
      end
      run_round(hits);
    end
    settle_models();
    sink_hold = 0;
    drain(40000);
    check_round_robin("round robin");
    finish_test("beams round robin");
  endtask

  // Sixteen clusters of lanes 0 and 3 fire in each beam at an empty sweep but
  // stay open, so the batch ends come close together and the pulses of
  // several beams overlap
  task automatic t_trigger_burst();
    hit_t hits[BEAMS][$];
    int saved_min;
    int saved_max;
    saved_min = gap_min;
    saved_max = gap_max;
    new_plan(5, 0, 64, 1000, 2);
    for (int b = 0; b < BEAMS; b++) begin
      hits[b].delete();
      for (int d = 0; d < 16; d++) begin
        hits[b].push_back(make_hit(b, next_t[b], 2 * d, 100 + d));
        hits[b].push_back(make_hit(b, next_t[b] + 3, 2 * d, 110 + d));
      end
    end
    run_round(hits);
    gap_min = 0;
    gap_max = 0;
    for (int b = 0; b < BEAMS; b++) hits[b].delete();
    run_round(hits);
    check_quiet("trigger burst fire");
    run_round(hits);
    gap_min = saved_min;
    gap_max = saved_max;
    check_quiet("trigger burst");
    if (n_trig_together == 0) fail("trigger burst: no cycle with pulses of two beams");
    finish_test("beams trigger burst");
  endtask

  // Random sweeps of four beams with plan changes, storms and backpressure
  task automatic t_random(int rounds, int pct);
    hit_t hits[BEAMS][$];
    ready_pct = pct;
    new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(60, 20),
             $urandom_range(3, 1));
    for (int r = 0; r < rounds; r++) begin
      if ($urandom_range(25) == 0) begin
        new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(
                 60, 20), $urandom_range(3, 1));
      end
      for (int b = 0; b < BEAMS; b++) hits[b] = random_hits(b, next_t[b], NDM);
      // Now and then the sink stalls for a few rounds
      if (!sink_hold && ($urandom_range(30) == 0)) sink_hold = 1;
      else if (sink_hold && ($urandom_range(4) == 0)) sink_hold = 0;
      run_round(hits, 1, 2);
      if (r % 10 == 9) check_quiet($sformatf("beams random round %0d", r));
    end
    sink_hold = 0;
  endtask

  // Reset with clusters open and records queued in parked beams, then a clean
  // run that must see none of them
  task automatic t_reset_mid();
    hit_t hits[BEAMS][$];
    new_plan(6, 3, 40, 1000, 2);
    ready_pct = 20;
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        for (int d = 0; d < 5; d++) hits[b].push_back(make_hit(b, next_t[b] + (d % 4), 6 * d, 90));
      end
      run_round(hits);
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int b = 0; b < BEAMS; b++) ref_model[b].reset();
    plan_loaded = 0;
    want_plan_done = 0;
    clear_counts();
    ready_pct = 100;
    rst_n <= 1'b1;
    @(posedge clk);
    epoch = !epoch;
    for (int r = 0; r < 4; r++) begin
      for (int b = 0; b < BEAMS; b++) begin
        hits[b].delete();
        if ((r + b) % 2 == 0) hits[b].push_back(make_hit(b, next_t[b] + 2, 3 * b + r, 120));
      end
      run_round(hits);
      check_quiet($sformatf("reset round %0d", r));
    end
    finish_test("beams reset");
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    done = 0;
    errors = 0;
    epoch = 0;
    plan_loaded = 0;
    want_plan_done = 0;
    for (int b = 0; b < BEAMS; b++) ref_model[b] = new(b);
    // Beams 0 and 1 share their times, and beam 0 crosses the time wrap
    next_t[0] = 32'hFFFF_FF00;
    next_t[1] = 32'hFFFF_FF00;
    next_t[2] = 32'h1000_0000;
    next_t[3] = 32'h7FFF_FFF0;
    gap_min   = 8;
    gap_max   = 60;
    set_plan(8, 4, 64, 1000, 2);
    idle_inputs();
    rst_n = 1'b0;
    clear_counts();
    wait (start);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    t_interleaved();
    t_plan_skip();
    t_storm_one_beam();
    t_stall_flood();
    t_round_robin();
    t_trigger_burst();
    t_reset_mid();
    for (int r = 0; r < 3; r++) begin
      t_random(120, (r == 2) ? 30 : 90);
      finish_test($sformatf("beams random %0d", r));
    end
    done = 1;
  end

endmodule
