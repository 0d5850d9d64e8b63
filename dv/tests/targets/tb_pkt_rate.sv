// Packets in order at an even spacing near the rate the reorder slots allow.
module tb_pkt_rate
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = FULL_NCHAN,
    parameter int unsigned NDM_MAX = FULL_NDM
);

  localparam int RESET_CYCLES = 10;
  localparam logic [1:0] RESP_OKAY = 2'd0;

  localparam int BEATS = (58 + NCHAN + 7) / 8;  // beats of one frame
  localparam longint DRAIN = 20_000;  // cycles after the last frame before the counters are read
  localparam longint FIRST_COUNT = 48'h0000_1234_5000;

  // Plan. Every delay rounds to at most 4 samples. A threshold of 127 sigma
  // gives no hit on the noise.
  localparam int NDM = 16;
  localparam int DM0 = 0;
  localparam int COEF_STEP = 64;  // COEF of channel c is 64 c, unsigned 8.16
  int SK_LOG2M;
  localparam logic [31:0] SK_BOUNDS = 32'hFFFF_0000;  // SK_LO 0.0, SK_HI 15.9998
  localparam logic [31:0] SNR_PLAN = 32'h0604_7F00;  // threshold 127.0, warm-up 4, rate 6
  localparam logic [31:0] STORM_PLAN = 32'h00FF_FFFF;  // largest limits

  // ==========================================================================
  // HARNESS
  // ==========================================================================
  igz_tb_harness #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX)
  ) u_harness ();

  // ==========================================================================
  // RUN STATE
  // ==========================================================================
  int unsigned seed;
  int          errors;
  int          decim;
  int          sk_enable;
  int          frames;
  int          watch;  // read PKT_FULL after every frame
  longint      spacing;  // cycles from one frame's first beat to the next
  longint      cycle;
  longint      cycle_limit;
  longint      start_cycle;
  int          frames_sent;
  int          late_frames;
  int          first_full_frame;  // first frame after which PKT_FULL read nonzero

  initial begin
    errors           = 0;
    cycle            = 0;
    cycle_limit      = 2_000_000;
    frames_sent      = 0;
    late_frames      = 0;
    first_full_frame = -1;
  end

  always @(posedge u_harness.clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "FAIL: watchdog, no end after %0d cycles", cycle_limit);
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ==========================================================================
  // REGISTER ACCESS
  // ==========================================================================
  `include "bench_regs.svh"

  // ==========================================================================
  // PLAN
  // ==========================================================================
  // The watchdog stays off and the destination keeps its reset value, which
  // the frame source uses.
  task automatic program_plan();
    logic [31:0] status;
    for (int c = 0; c < NCHAN; c++) write_checked(REG_COEF_BASE + 12'(4 * c), 32'(COEF_STEP * c));
    write_checked(REG_PLAN_NDM, 32'(NDM));
    write_checked(REG_PLAN_DM0, 32'(DM0));
    write_checked(REG_PLAN_DECIM, 32'(decim));
    write_checked(REG_PLAN_SK, 32'(SK_LOG2M) | 32'(sk_enable != 0) << 8);
    write_checked(REG_PLAN_SK_BOUNDS, SK_BOUNDS);
    write_checked(REG_PLAN_SNR, SNR_PLAN);
    write_checked(REG_PLAN_STORM, STORM_PLAN);
    write_checked(REG_CTRL, 32'(1 << CTRL_APPLY));

    u_harness.u_src.wait_cycles(4 * NCHAN + 100);
    read_checked(REG_STATUS, status);
    if (status[STATUS_PLAN_ERR] || !status[STATUS_PENDING])
      fail($sformatf("plan not pending after validation: STATUS 0x%08h", status));
  endtask

  // ==========================================================================
  // SOURCE
  // ==========================================================================
  // Frame k starts in cycle start_cycle + k spacing, numbered FIRST_COUNT + k
  task automatic send_frames();
    longint due;
    for (int k = 0; k < frames; k++) begin
      due = start_cycle + longint'(k) * spacing;
      while (cycle < due) @(negedge u_harness.clk);
      if (cycle != due) begin
        if (late_frames == 0)
          fail($sformatf("frame %0d starts in cycle %0d, due %0d", k, cycle, due));
        late_frames++;
      end
      u_harness.u_src.send_random_spectrum(NCHAN, FIRST_COUNT + 48'(k));
      if (cycle != due + BEATS)
        fail($sformatf("frame %0d: %0d beats took %0d cycles", k, BEATS, cycle - due));
      frames_sent = k + 1;
      if ((k + 1) % 100 == 0) $display("%0d frames sent by cycle %0d", k + 1, cycle);
    end
  endtask

  // PKT_FULL after each frame, so that the first drop can be placed
  task automatic watch_full();
    longint full;
    longint last_full;
    longint accepted;
    last_full = 0;
    for (int k = 0; k < frames; k++) begin
      wait (frames_sent > k);
      read_counter(CNT_PKT_FULL, full);
      if (full != last_full) begin
        read_counter(CNT_FE_SPECTRA, accepted);
        if (first_full_frame < 0) first_full_frame = k;
        $display("after frame %0d: PKT_FULL %0d, FE_SPECTRA %0d, cycle %0d", k, full, accepted,
                 cycle);
      end
      last_full = full;
    end
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  task automatic check_counters();
    logic [31:0] status;
    longint count[NCNT];

    foreach (count[i]) read_counter(i, count[i]);
    read_checked(REG_STATUS, status);

    // Figures
    $display("PKT_FRAMES %0d  PKT_FULL %0d  FE_SPECTRA %0d  FE_GAP_FILL %0d  FE_TIMEOUT_FILL %0d",
             count[CNT_PKT_FRAMES], count[CNT_PKT_FULL], count[CNT_FE_SPECTRA],
             count[CNT_FE_GAP_FILL], count[CNT_FE_TIMEOUT_FILL]);
    $display("FE_LATE %0d  FE_STRAY %0d  FE_RESYNC %0d  NORM_SPECTRA %0d  NORM_IDLE_DROP %0d",
             count[CNT_FE_LATE], count[CNT_FE_STRAY], count[CNT_FE_RESYNC],
             count[CNT_NORM_SPECTRA], count[CNT_NORM_IDLE_DROP]);
    $display("RFI_SK_FLAG %0d  DD_SWEEPS %0d  DD_STALL %0d  SNR_HITS %0d  CYCLES %0d",
             count[CNT_RFI_SK_FLAG], count[CNT_DD_SWEEPS], count[CNT_DD_STALL],
             count[CNT_SNR_HITS], count[CNT_CYCLES]);
    if (first_full_frame >= 0)
      $display("PKT_FULL first read nonzero after frame %0d", first_full_frame);

    // Every frame valid, held and sent on in order
    if (count[CNT_PKT_FRAMES] != frames)
      fail($sformatf("PKT_FRAMES %0d, %0d frames sent", count[CNT_PKT_FRAMES], frames));
    if (count[CNT_FE_SPECTRA] != frames)
      fail($sformatf("FE_SPECTRA %0d, %0d frames sent", count[CNT_FE_SPECTRA], frames));
    for (int i = CNT_PKT_MAC_ERR; i <= CNT_PKT_FULL; i++)
      if (count[i] != 0) fail($sformatf("counter %0d is %0d, expected 0", i, count[i]));
    foreach (count[i])
      if (i inside {CNT_FE_LATE, CNT_FE_GAP_FILL, CNT_FE_TIMEOUT_FILL, CNT_FE_RESYNC,
                    CNT_FE_STRAY, CNT_PLAN_REFUSED}
          && count[i] != 0)
        fail($sformatf("counter %0d is %0d, expected 0", i, count[i]));
    if (!status[STATUS_ACTIVE] || status[STATUS_PLAN_ERR] || status[STATUS_PENDING])
      fail($sformatf("STATUS 0x%08h at the end", status));
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    longint bound;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DECIM=%d", decim)) decim = 1;
    if (!$value$plusargs("SK_EN=%d", sk_enable)) sk_enable = 1;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 400;
    if (!$value$plusargs("WATCH=%d", watch)) watch = 1;
    if (!$value$plusargs("SK_LOG2M=%d", SK_LOG2M)) SK_LOG2M = 4;

    // The rate of the specification, rounded up to whole cycles
    bound = (9 * NCHAN + 7) / 8 + (2 * NCHAN + (decim << SK_LOG2M) - 1) / (decim << SK_LOG2M);
    if (!$value$plusargs("SPACING=%d", spacing)) spacing = bound;

    void'($urandom(seed));
    u_harness.u_sink.set_ready(100, int'(seed));
    cycle_limit = longint'(frames) * spacing + DRAIN + 200_000;
    $display("packet rate: NCHAN %0d, NDM_MAX %0d, DECIM %0d, SK_EN %0d, SK_LOG2M %0d, seed %0d",
             NCHAN, NDM_MAX, decim, sk_enable, SK_LOG2M, seed);
    $display("%0d frames of %0d beats, one every %0d cycles (bound %0d)", frames, BEATS, spacing,
             bound);
    if (spacing < BEATS) fail($sformatf("%0d beats do not fit %0d cycles", BEATS, spacing));

    u_harness.apply_reset(RESET_CYCLES);
    repeat (4) @(negedge u_harness.clk);

    program_plan();
    start_cycle = cycle + 16;
    fork
      send_frames();
      if (watch != 0) watch_full();
    join
    u_harness.u_src.wait_cycles(DRAIN);
    check_counters();

    errors += u_harness.u_axil.errors + u_harness.u_checks.errors;
    if (errors > 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
