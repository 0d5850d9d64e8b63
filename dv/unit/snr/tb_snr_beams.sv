// Boxcar and S/N units of the four-beam build, with the sweeps of the beams interleaved.
module tb_snr_beams
  import igz_pkg::*;
  import snr_ref_pkg::*;
(
    output bit o_done,
    output int o_errors
);

  localparam string BENCH = "tb_snr_beams";
  localparam int unsigned BEAMS = BEAMS_LIMIT;
  localparam int unsigned TIERS = 1;
  localparam int unsigned NDM_MAX = TEST4_NDM;
  localparam int unsigned BEAM_NDM = NDM_MAX / BEAMS;
  localparam int unsigned BEAM_NGROUP = BEAM_NDM / DM_PER_GROUP;
  localparam int GAP_MAX = 30;
  localparam int RESET_CYCLES_MAX = 4;
  localparam int PULSE_AMP = 80;

  `include "snr_bench.svh"

  assign o_errors = errors;

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  task automatic add_pulses(int beam, int count, int batches);
    add_random_pulses(beam, count, int'(beam_time(beam)) + 8, batches);
  endtask

  // Sweeps in random beam order among the beams allowed, same beam back to back included
  task automatic run_mixed(int sweeps, logic [BEAMS-1:0] allowed);
    for (int i = 0; i < sweeps; i++) begin
      int beam;
      do beam = $urandom_range(BEAMS - 1); while (!allowed[beam]);
      run_sweep(beam);
    end
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int seed;
    o_done = 0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed * 7 + 3));
    model = new(NDM_MAX, BEAMS);
    foreach (batch_index[b]) batch_index[b] = 0;

    // Beam 3 starts late, so its first sweep comes long after the plan switch
    set_plan(16'h05c3, 3, 1, 24, 32, 6);
    epoch = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_mixed(60, 4'b0111);
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 6, 30);
    run_mixed(160, 4'b1111);

    // Resynchronization of beam 1 blanks beam 1 alone
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_sweep(1, 1);
    run_mixed(80, 4'b1111);

    // One group per beam, back to back: a beam's next sweep reads the group
    // its last sweep has just updated. Beam 2 stays idle over two plan switches.
    gap_max = 0;
    set_plan(16'h0500, 2, 1, 8, 16, 7);
    epoch = !epoch;
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_mixed(60, 4'b1011);
    set_plan(16'h0480, 1, 1, 12, 32, 6);
    epoch = !epoch;
    run_mixed(40, 4'b1011);
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_mixed(120, 4'b1111);
    repeat (30) run_sweep(0);
    gap_max = 30;

    // Reset in mid-sweep
    run_sweep(2, 0, 10);
    for (int b = 0; b < BEAMS; b++) add_pulses(b, 4, 24);
    run_mixed(120, 4'b1111);

    repeat (60) @(posedge clk);
    finish();
  end

  task automatic finish();
    check_end();
    for (int b = 0; b < BEAMS; b++) begin
      $display("tb_snr_beams: beam %0d hits %0d, blanked sweeps %0d, live sweeps %0d", b,
               beam_hits[b], beam_blanked[b], beam_live[b]);
      if (beam_hits[b] < 5) fail($sformatf("beam %0d: only %0d hits", b, beam_hits[b]));
      if (beam_blanked[b] < 3 || beam_live[b] < 20) fail($sformatf("beam %0d: too few sweeps", b));
    end
    if (stats_checked < 500) fail($sformatf("only %0d stats rows checked", stats_checked));
    if (same_beam_back_to_back < 40) fail("too few sweeps of one beam back to back");
    if (blank_while_other_live < 3) fail("no beam blanked while another was live");
    $display(
        "tb_snr_beams: box beats %0d, stats rows %0d, group states %0d, outputs %0d, hits %0d, blanked batches %0d, same beam back to back %0d",
        box_checked, stats_checked, state_checked, out_checked, hits_seen, blank_events,
        same_beam_back_to_back);
    o_done = 1;
  endtask

endmodule
