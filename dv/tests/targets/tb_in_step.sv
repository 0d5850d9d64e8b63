// Four beams sending in step at the fastest rate their plan allows.
module tb_in_step
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = FULL_NCHAN,
    parameter int unsigned NDM_MAX = FULL_NDM,
`ifdef IGZ_BEAMS4
    parameter int unsigned BEAMS   = 4
`else
    parameter int unsigned BEAMS   = 1
`endif
);

  localparam int RESET_CYCLES = 10;
  localparam logic [1:0] RESP_OKAY = 2'd0;

  localparam longint FULL_PERIOD = 6144;  // cycles per input spectrum of one beam at DECIM 1
  localparam int BEATS = NCHAN / 8;
  localparam longint BURST = BEAMS * BEATS;  // beats of one round
  localparam longint DRAIN = 16_384;  // cycles after the last round before the counters are read

  // Plan. Every delay rounds to at most 8 samples, so the plan fits any
  // region. A threshold of 127 sigma gives no hit on noise.
  localparam int NDM = 32;
  localparam int DM0 = 0;
  localparam int COEF_STEP = 64;  // COEF of channel c is 64 c, unsigned 8.16
  localparam int SK_LOG2M = 4;
  localparam logic [31:0] SK_BOUNDS = 32'hFFFF_0000;  // SK_LO 0.0, SK_HI 15.9998
  localparam logic [31:0] SNR_PLAN = 32'h0604_7F00;  // threshold 127.0, warm-up 4, rate 6

  // The storm detector has no enable. Its largest limits are set, and a run
  // without hits never reaches them.
  localparam logic [31:0] STORM_PLAN = 32'h00FF_FFFF;  // STORM_HITS 65535, STORM_BATCHES 255

  // ==========================================================================
  // HARNESS
  // ==========================================================================
  igz_tb_harness #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS)
  ) u_harness ();

  // ==========================================================================
  // RUN STATE
  // ==========================================================================
  int unsigned seed;
  int          noise_seed;
  int          errors;
  int          decim;
  int          sk_enable;
  int          rounds;
  longint      round_cycles;
  longint      idle_cycles;  // idle cycles of a round before its spectra
  longint      cycle;
  longint      cycle_limit;
  longint      start_cycle;  // first cycle of round 0
  bit          sending;
  int          rounds_sent;
  int          late_rounds;  // rounds whose spectra started after their due cycle
  longint      tready_low_cycles;
  longint      tready_low_first;
  logic [47:0] first_count[BEAMS];

  initial begin
    errors            = 0;
    cycle             = 0;
    cycle_limit       = 2_000_000;
    sending           = 0;
    rounds_sent       = 0;
    late_rounds       = 0;
    tready_low_cycles = 0;
    tready_low_first  = -1;
  end

  always @(posedge u_harness.clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "FAIL: watchdog, no end after %0d cycles", cycle_limit);
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Input ready while the rounds run
  always @(posedge u_harness.clk) begin
    if (sending && u_harness.spec_tready !== 1'b1) begin
      if (tready_low_cycles == 0) tready_low_first = cycle;
      tready_low_cycles = tready_low_cycles + 1;
    end
  end

  // ==========================================================================
  // REGISTER ACCESS
  // ==========================================================================
  `include "bench_regs.svh"

  // ==========================================================================
  // PLAN
  // ==========================================================================
  // The watchdog stays off (FE_PERIOD 0), and the front-end settings keep
  // their reset values. Normalization, dead channels, RFI, clustering and
  // span keep theirs too.
  task automatic program_plan();
    logic [31:0] status;
    logic [31:0] data;
    int expected_delay;

    read_checked(REG_BUILD, data);
    if (data != {16'(NDM_MAX), 16'(NCHAN) | 16'((BEAMS - 1) << BUILD_BEAMS_LSB)})
      fail($sformatf("BUILD 0x%08h", data));

    for (int c = 0; c < NCHAN; c++) write_checked(REG_COEF_BASE + 12'(4 * c), 32'(COEF_STEP * c));
    write_checked(REG_PLAN_NDM, 32'(NDM));
    write_checked(REG_PLAN_DM0, 32'(DM0));
    write_checked(REG_PLAN_DECIM, 32'(decim));
    write_checked(REG_PLAN_SK, 32'(SK_LOG2M) | 32'(sk_enable != 0) << 8);
    write_checked(REG_PLAN_SK_BOUNDS, SK_BOUNDS);
    write_checked(REG_PLAN_SNR, SNR_PLAN);
    write_checked(REG_PLAN_STORM, STORM_PLAN);
    write_checked(REG_CTRL, 32'(1 << CTRL_APPLY));

    // Validation reads every COEF word once
    u_harness.u_src.wait_cycles(4 * NCHAN + 100);
    read_checked(REG_STATUS, status);
    if (status[STATUS_PLAN_ERR] || !status[STATUS_PENDING])
      fail($sformatf("plan not pending after validation: STATUS 0x%08h", status));
    expected_delay = (COEF_STEP * (NCHAN - 1) * (DM0 + NDM - 1) + 32768) >> 16;
    read_checked(REG_MAX_DELAY, data);
    if (data[15:0] != 16'(expected_delay))
      fail($sformatf("MAX_DELAY %0d, expected %0d", data[15:0], expected_delay));
  endtask

  // ==========================================================================
  // SOURCE
  // ==========================================================================
  task automatic send_spectrum(input logic [47:0] count, input int beam);
    logic [63:0] data;
    int power;
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int i = 0; i < 8; i++) begin
        power = $dist_normal(noise_seed, 64, 8);
        if (power < 0) power = 0;
        if (power > 255) power = 255;
        data[8*i+:8] = 8'(power);
      end
      u_harness.u_src.send_beat(data, beat == BEATS - 1,
                                beat == 0 ? {2'(beam), count} : 50'h0);
    end
  endtask

  // Round r starts in cycle start_cycle + r round_cycles. Its spectra of
  // beams 0 to 3 follow its idle cycles back to back, counter first + r.
  task automatic run_rounds();
    longint due;
    for (int r = 0; r < rounds; r++) begin
      due = start_cycle + longint'(r) * round_cycles + idle_cycles;
      while (cycle < due) @(negedge u_harness.clk);
      if (cycle != due) begin
        if (late_rounds == 0)
          fail($sformatf("round %0d starts its spectra in cycle %0d, due %0d", r, cycle, due));
        late_rounds++;
      end
      for (int beam = 0; beam < int'(BEAMS); beam++)
        send_spectrum(first_count[beam] + 48'(r), beam);
      if (cycle != due + BURST)
        fail($sformatf("round %0d: %0d beats took %0d cycles", r, BURST, cycle - due));
      rounds_sent = r + 1;
      if ((r + 1) % 64 == 0) $display("%0d rounds sent by cycle %0d", r + 1, cycle);
    end
  endtask

  // Rounds in which a beam lost spectra, read after each round's last beat
  task automatic watch_drops();
    longint drops[BEAMS];
    longint value;
    drops = '{default: 0};
    for (int r = 0; r < rounds; r++) begin
      wait (rounds_sent > r);
      for (int beam = 0; beam < int'(BEAMS); beam++) begin
        read_beam_counter(beam, BCNT_FE_SLOT_DROP, value);
        if (value != drops[beam])
          $display("round %0d: beam %0d SLOT_DROP %0d, read by cycle %0d", r, beam, value, cycle);
        drops[beam] = value;
      end
    end
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  task automatic check_counters();
    logic [31:0] status;
    longint count[NCNT];
    longint beam_count[BEAMS][NBCNT];
    longint total;
    longint decimated;

    foreach (count[i]) read_counter(i, count[i]);
    for (int beam = 0; beam < int'(BEAMS); beam++)
      for (int i = 0; i < int'(NBCNT); i++) read_beam_counter(beam, i, beam_count[beam][i]);
    read_checked(REG_STATUS, status);
    total     = longint'(BEAMS) * rounds;
    decimated = longint'(BEAMS) * (rounds / decim);

    // Figures
    $display("FE_SPECTRA %0d  FE_SLOT_DROP %0d  FE_SHORT %0d  FE_LONG %0d  FE_LATE %0d  FE_STRAY %0d  FE_RESYNC %0d",
             count[CNT_FE_SPECTRA], count[CNT_FE_SLOT_DROP], count[CNT_FE_SHORT],
             count[CNT_FE_LONG], count[CNT_FE_LATE], count[CNT_FE_STRAY], count[CNT_FE_RESYNC]);
    $display("FE_GAP_FILL %0d  FE_TIMEOUT_FILL %0d  NORM_SPECTRA %0d  NORM_IDLE_DROP %0d",
             count[CNT_FE_GAP_FILL], count[CNT_FE_TIMEOUT_FILL], count[CNT_NORM_SPECTRA],
             count[CNT_NORM_IDLE_DROP]);
    $display("RFI_SK_FLAG %0d  DD_SWEEPS %0d  DD_STALL %0d  SNR_HITS %0d  PLAN_APPLIED %0d  CYCLES %0d",
             count[CNT_RFI_SK_FLAG], count[CNT_DD_SWEEPS], count[CNT_DD_STALL],
             count[CNT_SNR_HITS], count[CNT_PLAN_APPLIED], count[CNT_CYCLES]);
    for (int beam = 0; beam < int'(BEAMS); beam++)
      $display("beam %0d: FE_SPECTRA %0d  SLOT_DROP %0d  GAP_FILL %0d  TIMEOUT_FILL %0d  LATE %0d  STRAY %0d",
               beam, beam_count[beam][BCNT_FE_SPECTRA], beam_count[beam][BCNT_FE_SLOT_DROP],
               beam_count[beam][BCNT_FE_GAP_FILL], beam_count[beam][BCNT_FE_TIMEOUT_FILL],
               beam_count[beam][BCNT_FE_LATE], beam_count[beam][BCNT_FE_STRAY]);
    $display("tready low in %0d cycles while sending, first in cycle %0d; %0d late rounds",
             tready_low_cycles, tready_low_first, late_rounds);

    // Every beam as sent
    for (int beam = 0; beam < int'(BEAMS); beam++) begin
      if (beam_count[beam][BCNT_FE_SPECTRA] != rounds)
        fail($sformatf("beam %0d: FE_SPECTRA %0d, %0d spectra sent", beam,
                       beam_count[beam][BCNT_FE_SPECTRA], rounds));
      for (int i = BCNT_FE_SHORT; i <= BCNT_FE_SLOT_DROP; i++)
        if (beam_count[beam][i] != 0)
          fail($sformatf("beam %0d: counter %0d is %0d, expected 0", beam, i,
                         beam_count[beam][i]));
    end

    // Global counters
    if (count[CNT_FE_SPECTRA] != total)
      fail($sformatf("FE_SPECTRA %0d, %0d spectra sent", count[CNT_FE_SPECTRA], total));
    foreach (count[i])
      if (i inside {CNT_FE_SHORT, CNT_FE_LONG, CNT_FE_LATE, CNT_FE_GAP_FILL, CNT_FE_TIMEOUT_FILL,
                    CNT_FE_RESYNC, CNT_FE_STRAY, CNT_FE_SLOT_DROP, CNT_NORM_IDLE_DROP,
                    CNT_PLAN_REFUSED, CNT_SNR_HITS}
          && count[i] != 0)
        fail($sformatf("counter %0d is %0d, expected 0", i, count[i]));
    if (count[CNT_NORM_SPECTRA] != decimated)
      fail($sformatf("NORM_SPECTRA %0d, expected %0d", count[CNT_NORM_SPECTRA], decimated));
    if (count[CNT_PLAN_APPLIED] != 1)
      fail($sformatf("PLAN_APPLIED %0d, expected 1", count[CNT_PLAN_APPLIED]));
    if (tready_low_cycles != 0)
      fail($sformatf("o_spec_tready low in %0d cycles while sending, first in cycle %0d",
                     tready_low_cycles, tready_low_first));
    if (!status[STATUS_ACTIVE] || status[STATUS_PLAN_ERR] || status[STATUS_BUSY] ||
        status[STATUS_PENDING])
      fail($sformatf("STATUS 0x%08h at the end", status));
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DECIM=%d", decim)) decim = 8;
    if (!$value$plusargs("SK_EN=%d", sk_enable)) sk_enable = 1;
    if (!$value$plusargs("ROUND=%d", round_cycles)) round_cycles = FULL_PERIOD / decim;
    if (!$value$plusargs("IDLE=%d", idle_cycles)) idle_cycles = round_cycles - BURST;

    // Three SK blocks of decimated samples per beam and one sample more
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = decim * (3 * (1 << SK_LOG2M) + 1);

    void'($urandom(seed));
    noise_seed = int'($urandom());
    for (int beam = 0; beam < int'(BEAMS); beam++)
      first_count[beam] = {16'($urandom()), 32'($urandom())};
    u_harness.u_sink.set_ready(100, int'(seed));
    cycle_limit = longint'(rounds) * round_cycles + DRAIN + 200_000;
    $display("in step: NCHAN %0d, NDM_MAX %0d, BEAMS %0d, DECIM %0d, SK_EN %0d, SK_LOG2M %0d, seed %0d",
             NCHAN, NDM_MAX, BEAMS, decim, sk_enable, SK_LOG2M, seed);
    $display("%0d rounds of %0d cycles, %0d idle then %0d beats", rounds, round_cycles,
             idle_cycles, BURST);
    for (int beam = 0; beam < int'(BEAMS); beam++)
      $display("beam %0d: first counter 0x%012h", beam, first_count[beam]);

    // The rounds must hold the spectra and keep every beam within its rate
    if (BEAMS != 4) fail($sformatf("BEAMS %0d, the bench needs 4", BEAMS));
    if (idle_cycles < 0 || idle_cycles + BURST > round_cycles)
      fail($sformatf("%0d idle cycles and %0d beats do not fit a round of %0d", idle_cycles,
                     BURST, round_cycles));
    if (NCHAN == FULL_NCHAN && round_cycles * decim < FULL_PERIOD)
      fail($sformatf("round of %0d cycles is faster than one spectrum per %0d / DECIM",
                     round_cycles, FULL_PERIOD));

    u_harness.apply_reset(RESET_CYCLES);
    repeat (4) @(negedge u_harness.clk);

    program_plan();
    start_cycle = cycle + 16;
    sending = 1;
    fork
      run_rounds();
      watch_drops();
    join
    sending = 0;
    u_harness.u_src.wait_cycles(DRAIN);
    check_counters();

    errors += u_harness.u_axil.errors + u_harness.u_checks.errors;
    if (errors > 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
