// Engine occupancy and spectrum loss at the nominal input rate.
module tb_occupancy
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = FULL_NCHAN,
    parameter int unsigned NDM_MAX = FULL_NDM,
`ifdef IGZ_BEAMS4
    parameter int unsigned BEAMS   = 4,
    parameter int unsigned TIERS   = 1
`elsif IGZ_TIERS4
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 4
`else
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 1
`endif
);

  localparam int RESET_CYCLES = 10;
  localparam logic [1:0] RESP_OKAY = 2'd0;

  localparam longint PERIOD = 6144;  // cycles per input spectrum of one beam at 96 MHz
  localparam longint BEAM_OFFSET = PERIOD / BEAMS;  // beam b starts b offsets into a period
  localparam longint TIMEOUT = PERIOD / 4;
  localparam int MIN_SPECTRA = 300;
  localparam int LEAD_IN_LIMIT = 40;  // spectra allowed for the first plan to switch
  localparam int TREADY_LOW_LIMIT = 4;  // cycles of backpressure on one beat
  localparam real OCCUPANCY_TARGET = 0.70;

  localparam int BEATS = NCHAN / 8;
  localparam int NDM = NDM_MAX / BEAMS;  // trials per beam, of every tier together
  localparam real F_HI = 1500.0;  // MHz, channel 0
  localparam real F_LO = 1200.0;
  localparam longint FIRST_COUNT = 1000;

  // ==========================================================================
  // HARNESS
  // ==========================================================================
  igz_tb_harness #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_harness ();

  // ==========================================================================
  // RUN STATE
  // ==========================================================================
  int unsigned seed;
  int          noise_seed;
  int          errors;
  int          spectra;  // spectra of each beam in the measured interval
  longint      cycle;
  longint      cycle_limit;
  longint      start_cycle;  // cycle of the first beat of spectrum 0
  bit          source_run;
  bit          source_stop;
  bit          source_done;
  int          spectra_sent;  // of every beam
  int          late_starts;  // spectra held back past their due cycle
  bit          measuring;
  longint      tready_low_run;
  longint      tready_low_max;
  longint      tready_low_cycles;  // in the measured interval
  logic [23:0] coef[NCHAN];
  int          tier_ndm[TIERS];
  int          tier_dm0[TIERS];
  int          tier_region[TIERS];  // samples

  initial begin
    errors            = 0;
    cycle             = 0;
    cycle_limit       = 1_000_000;
    source_run        = 0;
    source_stop       = 0;
    source_done       = 0;
    spectra_sent      = 0;
    late_starts       = 0;
    measuring         = 0;
    tready_low_run    = 0;
    tready_low_max    = 0;
    tready_low_cycles = 0;
  end

  always @(posedge u_harness.clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Backpressure on a spectrum beat
  always @(posedge u_harness.clk) begin
    if (u_harness.rst_n && u_harness.spec_tvalid === 1'b1 &&
        u_harness.spec_tready !== 1'b1) begin
      tready_low_run = tready_low_run + 1;
      if (measuring) tready_low_cycles = tready_low_cycles + 1;
      if (tready_low_run > tready_low_max) tready_low_max = tready_low_run;
    end else begin
      tready_low_run = 0;
    end
  end

  // ==========================================================================
  // PLAN
  // ==========================================================================
  // One tier holds every row. Several tiers give tier 0 its own share of the
  // rows and split the rest evenly, each tier continuing the positions of the
  // one below, with regions that fit its delays.
  function automatic void make_tiers(input int rows_0);
    int regions[TIERS_LIMIT];
    tier_ndm[0]    = TIERS > 1 ? rows_0 : NDM;
    tier_dm0[0]    = 0;
    tier_region[0] = DEPTH / BEAMS;
    if (TIERS == 1) return;
    if (rows_0 > NDM / 2) regions = '{1024, 512, 256, 256};
    else regions = '{512, 512, 512, 512};
    for (int tier = 0; tier < int'(TIERS); tier++) begin
      if (tier > 0) begin
        tier_ndm[tier] = (NDM - rows_0) / (TIERS - 1) / 16 * 16;
        tier_dm0[tier] = (tier_dm0[tier-1] + tier_ndm[tier-1]) / 2;
      end
      tier_region[tier] = regions[tier];
    end
  endfunction

  // Cold-plasma delays relative to channel 0 at the top of the band, scaled
  // so that the last trial of the lowest channel, in the tier where it comes
  // closest, is the deepest delay its region may hold.
  function automatic longint largest_coef();
    longint top;
    longint fit;
    top = 64'h7FFF_FFFF;
    for (int tier = 0; tier < int'(TIERS); tier++) begin
      fit = (longint'(tier_region[tier] - DELAY_MARGIN) + 1) * 65536 - 32768 - 1;
      fit = fit / (tier_dm0[tier] + tier_ndm[tier] - 1);
      if (fit < top) top = fit;
    end
    return top;
  endfunction

  function automatic void make_coef();
    real width;
    real f_chan;
    real f_top;
    real f_bottom;
    real span;
    longint top;
    width    = (F_HI - F_LO) / NCHAN;
    f_top    = F_HI - 0.5 * width;
    f_bottom = F_HI - (NCHAN - 0.5) * width;
    span     = 1.0 / (f_bottom * f_bottom) - 1.0 / (f_top * f_top);
    top      = largest_coef();
    for (int c = 0; c < NCHAN; c++) begin
      f_chan  = F_HI - (c + 0.5) * width;
      coef[c] = 24'($rtoi(real'(top) * (1.0 / (f_chan * f_chan) - 1.0 / (f_top * f_top)) / span
                          + 0.5));
    end
    coef[NCHAN-1] = 24'(top);
  endfunction

  function automatic int expected_max_delay(input int tier);
    longint best;
    best = 0;
    foreach (coef[c]) if (coef[c] > best) best = coef[c];
    return int'((best * (tier_dm0[tier] + tier_ndm[tier] - 1) + 32768) >> 16);
  endfunction

  function automatic logic [11:0] tier_addr(input int tier, input int offset);
    return REG_TIER_BASE + 12'(TIER_STRIDE * tier) + 12'(offset);
  endfunction

  `include "bench_regs.svh"

  // Watchdog at the nominal period, then an observing plan with RFI excision on
  task automatic program_plan();
    logic [31:0] status;
    logic [31:0] data;
    read_checked(REG_BUILD, data);
    if (data != {16'(NDM_MAX), 16'(NCHAN) | 16'((BEAMS - 1) << BUILD_BEAMS_LSB) |
                 16'((TIERS - 1) << BUILD_TIERS_LSB)})
      fail($sformatf("BUILD 0x%08h", data));

    write_checked(REG_FE_PERIOD, 32'(PERIOD));
    write_checked(REG_FE_TIMEOUT, 32'(TIMEOUT));

    make_coef();
    for (int c = 0; c < NCHAN; c++) write_checked(REG_COEF_BASE + 12'(4 * c), 32'(coef[c]));

    write_checked(REG_PLAN_NDM, 32'(tier_ndm[0]));
    write_checked(REG_PLAN_DM0, 32'(tier_dm0[0]));
    if (TIERS > 1) begin
      write_checked(REG_PLAN_TIERS, 32'(TIERS));
      write_checked(tier_addr(0, TIER_REGION), 32'(tier_region[0]));
      for (int tier = 1; tier < int'(TIERS); tier++) begin
        write_checked(tier_addr(tier, TIER_NDM), 32'(tier_ndm[tier]));
        write_checked(tier_addr(tier, TIER_DM0), 32'(tier_dm0[tier]));
        write_checked(tier_addr(tier, TIER_REGION), 32'(tier_region[tier]));
      end
    end
    write_checked(REG_PLAN_DECIM, 1);
    write_checked(REG_PLAN_SK, 32'h0000_0108);  // SK on, M = 256
    write_checked(REG_PLAN_SK_BOUNDS, 32'h1333_0E66);  // 0.9 to 1.2
    write_checked(REG_PLAN_RFI, 32'h0000_2003);  // zero-DM and impulses, 2.0
    write_checked(REG_CTRL, 32'(1 << CTRL_APPLY));

    // Validation reads every COEF word once, and 18 cycles more for each later tier
    u_harness.u_src.wait_cycles(4 * NCHAN + 18 * TIERS + 100);
    read_checked(REG_STATUS, status);
    if (status[STATUS_PLAN_ERR] || !status[STATUS_PENDING])
      fail($sformatf("plan not pending after validation: STATUS 0x%08h", status));
    read_checked(REG_MAX_DELAY, data);
    if (data[15:0] != 16'(expected_max_delay(0)))
      fail($sformatf("MAX_DELAY %0d, expected %0d", data[15:0], expected_max_delay(0)));
    $display("plan: NDM %0d, largest COEF 0x%06h, largest delay %0d", tier_ndm[0],
             coef[NCHAN-1], data[15:0]);
    for (int tier = 0; tier < int'(TIERS) && TIERS > 1; tier++) begin
      read_checked(tier_addr(tier, TIER_MAX_DELAY), data);
      if (data[15:0] != 16'(expected_max_delay(tier)))
        fail($sformatf("TIER_MAX_DELAY_%0d %0d, expected %0d", tier, data[15:0],
                       expected_max_delay(tier)));
      $display("tier %0d: NDM %0d, DM0 %0d, region %0d, largest delay %0d", tier, tier_ndm[tier],
               tier_dm0[tier], tier_region[tier], data[15:0]);
    end
  endtask

  // ==========================================================================
  // SOURCE
  // ==========================================================================
  task automatic send_spectrum(input longint count, input int beam);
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
                                beat == 0 ? {2'(beam), 48'(count)} : 50'h0);
    end
  endtask

  // Spectrum k of beam b starts in cycle start_cycle + k PERIOD + b BEAM_OFFSET, never later
  task automatic run_source();
    longint due;
    wait (source_run);
    for (int k = 0; !source_stop; k++) begin
      for (int beam = 0; beam < int'(BEAMS); beam++) begin
        due = start_cycle + longint'(k) * PERIOD + longint'(beam) * BEAM_OFFSET;
        while (cycle < due) @(negedge u_harness.clk);
        if (cycle != due) begin
          if (late_starts == 0)
            fail($sformatf("spectrum %0d of beam %0d starts in cycle %0d, due %0d", k, beam,
                           cycle, due));
          late_starts++;
        end
        send_spectrum(FIRST_COUNT + k, beam);
        spectra_sent++;
      end
      if ((k + 1) % 50 == 0) $display("%0d spectra of each beam sent by cycle %0d", k + 1, cycle);
    end
    source_done = 1;
  endtask

  // Middle of the gap after spectrum k of the last beam
  task automatic wait_mid_gap(input int k);
    longint due;
    due = start_cycle + longint'(k) * PERIOD + PERIOD - BEAM_OFFSET / 2;
    if (cycle > due) fail($sformatf("gap after spectrum %0d already passed", k));
    while (cycle < due) @(negedge u_harness.clk);
  endtask

  // ==========================================================================
  // MEASUREMENT
  // ==========================================================================
  task automatic measure();
    logic [31:0] status;
    longint applied;
    longint value;
    longint count[NCNT];
    longint beam_count[BEAMS][NBCNT];
    longint total;  // spectra of every beam in the interval
    int switched;  // spectrum after whose gap the switch was seen
    int first;  // first measured spectrum
    real occupancy;
    real sweeps;  // expected, of every tier
    longint lost;
    longint fills;

    // Lead-in until the plan has switched in every unit
    switched = -1;
    for (int k = 0; k < LEAD_IN_LIMIT && switched < 0; k++) begin
      wait_mid_gap(k);
      read_counter(CNT_PLAN_APPLIED, applied);
      read_checked(REG_STATUS, status);
      if (applied == 1 && status[STATUS_ACTIVE] && !status[STATUS_BUSY] &&
          !status[STATUS_PENDING])
        switched = k;
    end
    if (switched < 0) begin
      fail($sformatf("plan not switched after %0d spectra", LEAD_IN_LIMIT));
      return;
    end
    $display("plan switched by spectrum %0d", switched);

    // No loss in the lead-in either
    read_counter(CNT_FE_SPECTRA, value);
    if (value != BEAMS * (switched + 1))
      fail($sformatf("lead-in: FE_SPECTRA %0d, %0d spectra sent", value,
                     BEAMS * (switched + 1)));

    // Interval from the gap after spectrum first - 1 to the gap after the last
    first = switched + 2;
    wait_mid_gap(first - 1);
    write_checked(REG_CTRL, 32'(1 << CTRL_CNT_CLEAR));
    measuring = 1;
    wait_mid_gap(first + spectra - 1);
    read_counter(CNT_CYCLES, count[CNT_CYCLES]);
    read_counter(CNT_DD_BUSY, count[CNT_DD_BUSY]);
    measuring = 0;
    foreach (count[i]) begin
      if (i == CNT_CYCLES || i == CNT_DD_BUSY) continue;
      read_counter(i, count[i]);
    end
    for (int beam = 0; beam < int'(BEAMS) && BEAMS > 1; beam++)
      for (int i = 0; i < int'(NBCNT); i++) read_beam_counter(beam, i, beam_count[beam][i]);
    read_checked(REG_STATUS, status);
    total = longint'(BEAMS) * spectra;

    // Figures
    $display("interval: spectra %0d to %0d of %0d beams, %0d cycles", first, first + spectra - 1,
             BEAMS, count[CNT_CYCLES]);
    $display("FE_SPECTRA %0d  FE_SHORT %0d  FE_LONG %0d  FE_LATE %0d  FE_STRAY %0d  FE_RESYNC %0d",
             count[CNT_FE_SPECTRA], count[CNT_FE_SHORT], count[CNT_FE_LONG], count[CNT_FE_LATE],
             count[CNT_FE_STRAY], count[CNT_FE_RESYNC]);
    $display("FE_GAP_FILL %0d  FE_TIMEOUT_FILL %0d  NORM_SPECTRA %0d  NORM_IDLE_DROP %0d",
             count[CNT_FE_GAP_FILL], count[CNT_FE_TIMEOUT_FILL], count[CNT_NORM_SPECTRA],
             count[CNT_NORM_IDLE_DROP]);
    $display("DD_SWEEPS %0d  DD_BUSY %0d  DD_STALL %0d  CYCLES %0d", count[CNT_DD_SWEEPS],
             count[CNT_DD_BUSY], count[CNT_DD_STALL], count[CNT_CYCLES]);
    $display("RFI_SK_FLAG %0d  RFI_IMPULSE %0d  SNR_HITS %0d  CL_RECORDS %0d  PLAN_APPLIED %0d",
             count[CNT_RFI_SK_FLAG], count[CNT_RFI_IMPULSE], count[CNT_SNR_HITS],
             count[CNT_CL_RECORDS], count[CNT_PLAN_APPLIED]);
    $display("tready low: %0d cycles in the interval, longest %0d on one beat, %0d late starts",
             tready_low_cycles, tready_low_max, late_starts);
    for (int beam = 0; beam < int'(BEAMS) && BEAMS > 1; beam++)
      $display("beam %0d: FE_SPECTRA %0d  SLOT_DROP %0d  GAP_FILL %0d  TIMEOUT_FILL %0d  LATE %0d",
               beam, beam_count[beam][BCNT_FE_SPECTRA], beam_count[beam][BCNT_FE_SLOT_DROP],
               beam_count[beam][BCNT_FE_GAP_FILL], beam_count[beam][BCNT_FE_TIMEOUT_FILL],
               beam_count[beam][BCNT_FE_LATE]);

    occupancy = count[CNT_CYCLES] > 0 ? real'(count[CNT_DD_BUSY]) / real'(count[CNT_CYCLES]) : 1.0;
    fills = count[CNT_FE_GAP_FILL] + count[CNT_FE_TIMEOUT_FILL];
    lost = total - count[CNT_FE_SPECTRA];
    if (count[CNT_FE_SPECTRA] + fills > count[CNT_NORM_SPECTRA])
      lost += count[CNT_FE_SPECTRA] + fills - count[CNT_NORM_SPECTRA];
    if (lost < 0) lost = -lost;
    $display("target1 occupancy %0.4f (target <= %0.2f)", occupancy, OCCUPANCY_TARGET);
    $display("target1 spectra lost %0d (target 0)", lost);

    // Checks
    if (count[CNT_CYCLES] < longint'(spectra) * PERIOD - 16 ||
        count[CNT_CYCLES] > longint'(spectra) * PERIOD + 16)
      fail($sformatf("CYCLES %0d over %0d periods", count[CNT_CYCLES], spectra));
    if (!(occupancy <= OCCUPANCY_TARGET))
      fail($sformatf("occupancy %0.4f above %0.2f", occupancy, OCCUPANCY_TARGET));
    if (lost != 0) fail($sformatf("%0d spectra lost", lost));
    if (count[CNT_FE_SPECTRA] != total)
      fail($sformatf("FE_SPECTRA %0d, %0d spectra sent", count[CNT_FE_SPECTRA], total));
    foreach (count[i])
      if (i inside {CNT_FE_SHORT, CNT_FE_LONG, CNT_FE_LATE, CNT_FE_GAP_FILL, CNT_FE_TIMEOUT_FILL,
                    CNT_FE_RESYNC, CNT_FE_STRAY, CNT_NORM_IDLE_DROP, CNT_PLAN_REFUSED,
                    CNT_FE_SLOT_DROP}
          && count[i] != 0)
        fail($sformatf("counter %0d is %0d, expected 0", i, count[i]));
    for (int beam = 0; beam < int'(BEAMS) && BEAMS > 1; beam++) begin
      if (beam_count[beam][BCNT_FE_SPECTRA] != spectra)
        fail($sformatf("beam %0d: FE_SPECTRA %0d, %0d spectra sent", beam,
                       beam_count[beam][BCNT_FE_SPECTRA], spectra));
      for (int i = BCNT_FE_SHORT; i <= BCNT_FE_SLOT_DROP; i++)
        if (beam_count[beam][i] != 0)
          fail($sformatf("beam %0d: counter %0d is %0d, expected 0", beam, i,
                         beam_count[beam][i]));
    end
    if (count[CNT_NORM_SPECTRA] != total)
      fail($sformatf("NORM_SPECTRA %0d, %0d spectra after the switch", count[CNT_NORM_SPECTRA],
                     total));
    sweeps = 0.0;
    for (int tier = 0; tier < int'(TIERS); tier++)
      sweeps += real'(count[CNT_NORM_SPECTRA]) / real'(4 << tier);
    if (real'(count[CNT_DD_SWEEPS]) < sweeps - BEAMS * TIERS ||
        real'(count[CNT_DD_SWEEPS]) > sweeps + BEAMS * TIERS)
      fail($sformatf("DD_SWEEPS %0d for %0d spectra, expected about %0.1f", count[CNT_DD_SWEEPS],
                     count[CNT_NORM_SPECTRA], sweeps));
    if (tready_low_max > TREADY_LOW_LIMIT)
      fail($sformatf("o_spec_tready low for %0d cycles on one beat", tready_low_max));
    if (!status[STATUS_ACTIVE] || status[STATUS_PLAN_ERR] || status[STATUS_BUSY])
      fail($sformatf("STATUS 0x%08h at the end", status));
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial run_source();

  initial begin
    int rows_0;  // tier 0's share of a several-tier plan
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SPECTRA=%d", spectra)) spectra = MIN_SPECTRA;
    if (!$value$plusargs("TIER0_ROWS=%d", rows_0)) rows_0 = NDM / 4;
    make_tiers(rows_0);
    void'($urandom(seed));
    noise_seed = int'($urandom());
    u_harness.u_sink.set_ready(100, int'(seed));
    cycle_limit = (LEAD_IN_LIMIT + longint'(spectra) + 4) * PERIOD + 50_000;
    $display("occupancy: NCHAN %0d, NDM_MAX %0d, BEAMS %0d, TIERS %0d, %0d spectra a beam, period %0d, seed %0d",
             NCHAN, NDM_MAX, BEAMS, TIERS, spectra, PERIOD, seed);

    u_harness.apply_reset(RESET_CYCLES);
    repeat (4) @(negedge u_harness.clk);

    program_plan();
    start_cycle = cycle + 16;
    source_run  = 1;
    measure();
    source_stop = 1;
    wait (source_done);

    // Target 1 holds only for the full build over at least its 300 spectra
    if (NCHAN != FULL_NCHAN || NDM_MAX != FULL_NDM)
      fail($sformatf("build %0d/%0d is not the full build", NCHAN, NDM_MAX));
    if (spectra < MIN_SPECTRA)
      fail($sformatf("%0d spectra measured, Target 1 needs %0d", spectra, MIN_SPECTRA));
    if (TIERS > 1 && tier_ndm.sum() != NDM)
      fail($sformatf("the tiers hold %0d rows, the target needs all %0d", tier_ndm.sum(), NDM));

    errors += u_harness.u_axil.errors + u_harness.u_checks.errors;
    if (errors > 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
