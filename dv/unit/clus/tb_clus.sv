// Unit testbench of the clusterer against the event-level reference model.
module tb_clus;
  import igz_pkg::*;
  import clus_ref_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int BEAMS = 1;
  localparam int CLOCK_NS = 10;
  localparam longint CYCLE_LIMIT = 4_000_000;
  localparam longint COUNT_BASE = 48'h1234_0000_0000;
  localparam int QUIET_CYCLES = 100;
  localparam string FAIL_PREFIX = "";

  // Random traffic: pulses, DMs per pulse, noise hits, odds of a noise burst
  // and its size
  localparam int RANDOM_PULSES = 3;
  localparam int RANDOM_PULSE_DMS = 6;
  localparam int RANDOM_NOISE = 6;
  localparam int RANDOM_BURST_ODDS = 15;
  localparam int RANDOM_BURST_MIN = 40;
  localparam int RANDOM_BURST_MAX = 120;

  logic clk;
  int   errors;

  `include "clus_bench.svh"

  // Four-beam cases on a BEAMS = 4 unit of their own, run after the single-beam ones
  logic beams_start;
  logic beams_done;
  int   beams_errors;

  clus_beams_bench u_beams (
      .clk   (clk),
      .start (beams_start),
      .done  (beams_done),
      .errors(beams_errors)
  );

  // Tiered cases on a TIERS = 4 unit of their own, run last
  logic tiers_start;
  logic tiers_done;
  int   tiers_errors;

  clus_tiers_bench u_tiers (
      .clk   (clk),
      .start (tiers_start),
      .done  (tiers_done),
      .errors(tiers_errors)
  );

  // ==========================================================================
  // CLOCK AND WATCHDOG
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(CLOCK_NS / 2) clk = ~clk;
  end

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ==========================================================================
  // DRIVER
  // ==========================================================================
  time_t next_t;

  task automatic set_ready_pct(int pct);
    ready_pct = pct;
  endtask

  task automatic stall(longint cycles);
    stall_left = cycles;
  endtask

  task automatic send_batch_event(time_t t, bit last, bit release_reset = 0);
    @(posedge clk);
    if (release_reset) begin
      rst_n <= 1'b1;
      @(posedge clk);
    end
    batch_valid <= 1'b1;
    batch <= make_batch(0, t, last);
    if (last) ref_model[0].batch_end(t, epoch, plan);
    else ref_model[0].batch_start(t, count_of(0, t), epoch, plan);
    @(posedge clk);
    batch_valid <= 1'b0;
  endtask

  // One sweep: hits grouped by DM, at most four per 16-cycle slot, back to back
  task automatic run_batch(hit_t hits[$], int idle_slots = 0, bit release_reset = 0);
    time_t t;
    t = next_t;
    send_batch_event(t, 0, release_reset);
    send_hits(0, hits, idle_slots);
    repeat (4) @(posedge clk);
    send_batch_event(t, 1);
    next_t = t + time_t'(LANES);
    repeat ($urandom_range(gap_max, gap_min)) @(posedge clk);
  endtask

  task automatic do_reset();
    reset_unit();
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // Empty batches until the model holds nothing, then wait for the stream
  task automatic flush();
    hit_t none  [$];
    int   guard;
    guard = 0;
    while (!models_idle() && (guard < 600)) begin
      run_batch(none);
      guard++;
    end
    run_batch(none);
    set_ready_pct(100);
    drain(20000);
  endtask

  task automatic compare(string name);
    compare_beam(name, 0);
    if (n_plan_done != ref_model[0].n_plan_done) begin
      fail($sformatf("%s: %0d plan switches, model %0d", name, n_plan_done, ref_model[0].n_plan_done));
    end
  endtask

  task automatic finish_test(string name);
    flush();
    compare(name);
    do_reset();
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // Two separate pulses and a pulse that spans batches
  task automatic t_basic();
    hit_t hits[$];
    new_plan(8, 4, 64, 1000, 2);
    for (int b = 0; b < 8; b++) begin
      hits.delete();
      if (b == 1) begin
        for (int d = 10; d < 14; d++) hits.push_back(make_hit(0, next_t + 1, d, 500 + d));
        hits.push_back(make_hit(0, next_t + 2, 40, 900));
      end
      if ((b == 2) || (b == 3)) begin
        for (int l = 0; l < 4; l++) hits.push_back(make_hit(0, next_t + l, 12 + l, 600));
      end
      sweep_order(hits, b[0]);
      run_batch(hits);
      check_quiet($sformatf("basic batch %0d", b));
    end
    finish_test("basic");
  endtask

  // More than 16 unrelated hits at one time (DMs 0, 20, 40, ...)
  task automatic t_table_full();
    hit_t hits[$];
    new_plan(4, 2, 64, 1000, 2);
    for (int d = 0; d < 20; d++) hits.push_back(make_hit(0, next_t + 2, 20 * d, 300 + d));
    run_batch(hits);
    check_quiet("table full");
    // Same again with equal S/N and two batches back to back
    hits.delete();
    for (int d = 0; d < 24; d++) hits.push_back(make_hit(0, next_t + (d % 4), 20 * d, 400));
    sweep_order(hits, 1);
    run_batch(hits);
    check_quiet("table full 2");
    finish_test("table_full");
  endtask

  // 33 unrelated hits in one batch: 17 early closes fill the release queue
  task automatic t_queue_overflow();
    hit_t hits[$];
    new_plan(2, 1, 64, 1000, 2);
    for (int d = 0; d < 36; d++) hits.push_back(make_hit(0, next_t + 3 - (d % 4), 10 * d, 300 + d));
    run_batch(hits);
    check_quiet("queue overflow");
    finish_test("queue_overflow");
  endtask

  // Two fired clusters bridged by one hit, and unfired clusters merged
  task automatic t_merge();
    hit_t hits[$];
    new_plan(6, 10, 200, 1000, 2);
    // A at DM 10 and B at DM 30, each with a hit per batch so they stay open
    for (int b = 0; b < 3; b++) begin
      hits.delete();
      hits.push_back(make_hit(0, next_t + 1, 10, 100 + b));
      hits.push_back(make_hit(0, next_t + 2, 30, 200 + b));
      run_batch(hits);
    end
    check_quiet("merge setup");
    // DM 20 is a friend of both fired clusters and joins A, the older one
    hits.delete();
    hits.push_back(make_hit(0, next_t + 1, 10, 50));
    hits.push_back(make_hit(0, next_t + 1, 20, 999));
    hits.push_back(make_hit(0, next_t + 2, 30, 60));
    // C and D, unfired, at DMs 100 and 118
    hits.push_back(make_hit(0, next_t + 3, 100, 70));
    hits.push_back(make_hit(0, next_t + 3, 118, 80));
    sweep_order(hits, 0);
    run_batch(hits);
    check_quiet("merge fired");
    // The bridge at DM 109 merges C and D before either fires, with a tie on S/N
    hits.delete();
    hits.push_back(make_hit(0, next_t, 109, 80));
    hits.push_back(make_hit(0, next_t + 1, 30, 61));
    sweep_order(hits, 1);
    run_batch(hits);
    check_quiet("merge unfired");
    // E opens unfired next to the fired A-B cluster and is bridged into it
    hits.delete();
    hits.push_back(make_hit(0, next_t, 50, 10));
    hits.push_back(make_hit(0, next_t + 2, 40, 13));
    hits.push_back(make_hit(0, next_t + 3, 30, 12));
    sweep_order(hits, 1);
    run_batch(hits);
    check_quiet("merge fired and unfired");
    finish_test("merge");
  endtask

  // Early close of unfired clusters fires them at their close
  task automatic t_early_fire();
    hit_t hits[$];
    new_plan(40, 1, 200, 1000, 2);
    for (int d = 0; d < 16; d++) hits.push_back(make_hit(0, next_t, 8 * d, 100 + d));
    run_batch(hits);
    check_quiet("early fire setup");
    hits.delete();
    for (int d = 0; d < 5; d++) hits.push_back(make_hit(0, next_t + 1, 500 + 8 * d, 100));
    run_batch(hits);
    check_quiet("early fire");
    finish_test("early_fire");
  endtask

  // A long pulse at one DM truncated by SPAN_MAX
  task automatic t_span();
    hit_t hits[$];
    new_plan(6, 2, 16, 1000, 2);
    for (int b = 0; b < 14; b++) begin
      hits.delete();
      for (int l = 0; l < 4; l++) hits.push_back(make_hit(0, next_t + l, 77, 100 + 7 * b + l));
      run_batch(hits);
      check_quiet($sformatf("span batch %0d", b));
    end
    finish_test("span");
  endtask

  // Sixteen clusters fire at one batch end
  task automatic t_trigger_burst();
    hit_t hits[$];
    new_plan(3, 0, 64, 1000, 2);
    for (int d = 0; d < 16; d++) hits.push_back(make_hit(0, next_t + 3, 5 * d, 100 + d));
    run_batch(hits);
    hits.delete();
    run_batch(hits);
    check_quiet("trigger burst");
    finish_test("trigger_burst");
  endtask

  // Storm lead-in at four hits per DM on every DM, back to back, the storm and its quiet end
  task automatic t_storm();
    hit_t hits[$];
    int saved_min;
    int saved_max;
    saved_min = gap_min;
    saved_max = gap_max;
    gap_min   = 0;
    gap_max   = 2;
    new_plan(4, 2, 64, 200, 2);
    for (int b = 0; b < 7; b++) begin
      hits.delete();
      if (b < 4) begin
        for (int d = 0; d < 64; d++) begin
          for (int l = 0; l < 4; l++) begin
            hits.push_back(make_hit(0, next_t + l, d * (1 + b % 2) * 3, 100 + d + l));
          end
        end
      end
      sweep_order(hits, b[0]);
      run_batch(hits);
    end
    gap_min = saved_min;
    gap_max = saved_max;
    check_quiet("storm");
    for (int b = 0; b < 3; b++) begin
      hits.delete();
      hits.push_back(make_hit(0, next_t + 1, 9, 300));
      run_batch(hits);
      check_quiet($sformatf("after storm %0d", b));
    end
    finish_test("storm");
  endtask

  // The last cluster of a storm closes in the batch that ends the storm, with one
  // queue entry free. The cluster record takes it and the storm record is dropped.
  task automatic t_storm_close_order();
    hit_t hits[$];
    new_plan(1, 0, 64, 16, 1);
    run_batch(hits);
    for (int d = 0; d < 15; d++) hits.push_back(make_hit(0, next_t + (d % 2), 5 * d, 100 + d));
    hits.push_back(make_hit(0, next_t + 3, 75, 200));
    for (int d = 16; d < 20; d++) hits.push_back(make_hit(0, next_t + 1, 5 * d, 300));
    run_batch(hits);
    check_quiet("storm close order start");
    hits.delete();
    run_batch(hits);
    check_quiet("storm close order end");
    finish_test("storm_close_order");
  endtask

  // Records pile up behind a stalled sink until the FIFO drops
  task automatic t_fifo_overflow();
    hit_t hits[$];
    new_plan(1, 0, 64, 1000, 2);
    stall(30000);
    for (int b = 0; b < 10; b++) begin
      hits.delete();
      for (int d = 0; d < 6; d++) hits.push_back(make_hit(0, next_t + (d % 4), 9 * d + b, 100 + d));
      run_batch(hits);
    end
    repeat (2000) @(posedge clk);
    stall(0);
    finish_test("fifo_overflow");
  endtask

  // Random hit streams with random limits, sink backpressure and plan changes
  task automatic t_random(int batches, int ready_pct);
    hit_t hits[$];
    int ndm;
    set_ready_pct(ready_pct);
    ndm = 64;
    new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(80, 20),
             $urandom_range(3, 1));
    for (int b = 0; b < batches; b++) begin
      if ($urandom_range(40) == 0) begin
        new_plan($urandom_range(12), $urandom_range(6), $urandom_range(64, 12), $urandom_range(
                 80, 20), $urandom_range(3, 1));
      end
      hits = random_hits(0, next_t, ndm);
      sweep_order(hits, b[0]);
      run_batch(hits, 2);
      if (b % 10 == 9) check_quiet($sformatf("random batch %0d", b));
    end
    set_ready_pct(100);
  endtask

  // Reset in the middle of traffic, then a clean run
  task automatic t_reset_mid();
    hit_t hits[$];
    new_plan(6, 3, 40, 1000, 2);
    for (int b = 0; b < 3; b++) begin
      hits.delete();
      for (int d = 0; d < 12; d++) hits.push_back(make_hit(0, next_t + (d % 4), 7 * d, 100 + d));
      sweep_order(hits, b[0]);
      run_batch(hits);
    end
    // Reset while hits are still in the event buffer and records in the stream
    set_ready_pct(20);
    send_batch_event(next_t, 0);
    for (int d = 0; d < 4; d++) begin
      @(posedge clk);
      hit_valid <= 1'b1;
      hit <= make_hit(0, next_t + d, 9 * d, 100);
    end
    @(posedge clk);
    hit_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    ref_model[0].reset();
    clear_counts();
    set_ready_pct(100);
    next_t = next_t + time_t'(LANES);
    // A batch event in the second cycle after reset, the first in which the
    // event buffer takes one
    epoch  = !epoch;
    hits.delete();
    for (int d = 0; d < 6; d++) hits.push_back(make_hit(0, next_t + (d % 4), 11 * d, 90 + d));
    sweep_order(hits, 0);
    run_batch(hits, 0, 1);
    t_basic_traffic();
    finish_test("reset_mid");
  endtask

  task automatic t_basic_traffic();
    hit_t hits[$];
    for (int b = 0; b < 5; b++) begin
      hits.delete();
      for (int d = 0; d < 6; d++) hits.push_back(make_hit(0, next_t + (d % 4), 11 * d + b, 90 + d));
      sweep_order(hits, b[0]);
      run_batch(hits);
    end
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    ref_model[0] = new();
    errors = 0;
    beams_start = 1'b0;
    tiers_start = 1'b0;
    epoch = 0;
    next_t = 32'hFFFF_FF00;  // the run crosses the time wrap
    gap_min = 8;
    gap_max = 60;
    set_plan(8, 4, 64, 1000, 2);
    idle_inputs();
    rst_n = 1'b0;
    clear_counts();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    t_basic();
    t_table_full();
    t_queue_overflow();
    t_merge();
    t_early_fire();
    t_span();
    t_trigger_burst();
    t_storm();
    t_storm_close_order();
    t_fifo_overflow();
    t_reset_mid();
    for (int r = 0; r < 4; r++) begin
      t_random(150, (r == 3) ? 30 : 90);
      finish_test($sformatf("random %0d", r));
    end
    gap_min = 0;
    gap_max = 4;
    t_random(100, 100);
    finish_test("random short gaps");

    beams_start = 1'b1;
    wait (beams_done);
    errors += beams_errors;

    tiers_start = 1'b1;
    wait (tiers_done);
    errors += tiers_errors;

    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
