// Plan switch times of normalization in a four-tier build.
module tb_norm_tiers;

  import igz_pkg::*;

  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned TIERS = 4;
  localparam int unsigned SWITCHES = 40;
  localparam int unsigned CYCLE_LIMIT = 400_000;

  // ==========================================================================
  // CLOCK, RESET AND UNIT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  plan_t plan = '0;
  logic pending = 1'b0;
  logic taken;
  logic spec_valid = 1'b0;
  logic spec_ready;
  spec_t spec = '0;
  logic samp_valid;
  samp_t samp;
  logic [0:0][NCHAN-1:0] dead;
  logic beam_ready;
  norm_ev_t norm_ev;

  igz_norm #(
      .NCHAN(NCHAN),
      .BEAMS(1),
      .TIERS(TIERS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_spec_valid  (spec_valid),
      .o_spec_ready  (spec_ready),
      .i_spec        (spec),
      .i_plan        (plan),
      .i_plan_pending(pending),
      .o_plan_taken  (taken),
      .o_samp_valid  (samp_valid),
      .i_samp_ready  (1'b1),
      .o_samp        (samp),
      .o_dead        (dead),
      .o_beam_ready  (beam_ready),
      .i_slot_free   (1'b0),
      .o_ev          (norm_ev)
  );

  int unsigned run_cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) run_cycle <= run_cycle + 1;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", run_cycle, text);
  endtask

  always @(posedge clk) begin
    if (taken) pending <= 1'b0;
  end

  // ==========================================================================
  // OUTPUT: TIME OF EVERY EPOCH CHANGE
  // ==========================================================================
  longint switch_seen[$];
  logic seen_any = 1'b0;
  logic last_epoch;

  always @(posedge clk) begin
    if (rst_n && samp_valid && samp.first) begin
      if (!seen_any || (samp.epoch != last_epoch)) switch_seen.push_back(longint'(samp.t));
      seen_any   <= 1'b1;
      last_epoch <= samp.epoch;
    end
  end

  // ==========================================================================
  // SPECTRA
  // ==========================================================================
  longint sent = 0;

  // Valid drops only where the sequence goes idle, never between two spectra.
  // Under Verilator 5.052 the first of two nonblocking writes of one variable
  // in a time step wins, which would put a gap in valid that the driver misses.
  task automatic send_spectrum();
    for (int c = 0; c < NCHAN; c++) begin
      spec_valid <= 1'b1;
      spec <= '{
          power: power_t'($urandom_range(120, 80)),
          power_hi: '0,
          first: (c == 0),
          last: (c == NCHAN - 1),
          fill: 1'b0,
          resync: 1'b0,
          beam: '0,
          count: count_t'(sent)
      };
      do @(posedge clk); while (!spec_ready);
    end
    sent++;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  longint expected[$];

  initial begin
    int tiers_force;
    int tiers_new;
    int larger;
    longint step;
    longint next_t;

    plan.decim = 4'd1;
    plan.norm_shift = 4'd4;
    plan.norm_gain = 16'h1000;
    plan.dead_floor = 16'd1;
    plan.dead_spectra = 16'd1000;
    plan.tiers = TIERS_W'(4);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // The first plan comes at time 0 whatever its tiers
    pending <= 1'b1;
    expected.push_back(0);
    tiers_force = 4;
    @(posedge clk);

    // Each later plan at the next aligned time of the larger tier count
    for (int n = 0; n < SWITCHES; n++) begin
      repeat ($urandom_range(6)) send_spectrum();
      while (pending) send_spectrum();
      repeat (1 + $urandom_range(3)) send_spectrum();
      spec_valid <= 1'b0;
      case (n)
        0: tiers_new = 1;
        1: tiers_new = 1;
        2: tiers_new = 4;
        3: tiers_new = 2;
        4: tiers_new = 3;
        default: tiers_new = $urandom_range(TIERS, 1);
      endcase
      repeat (10) @(posedge clk);
      next_t = sent;  // decimation 1: time of the next sample
      larger = (tiers_new > tiers_force) ? tiers_new : tiers_force;
      step   = 64'd4 << (larger - 1);
      expected.push_back(((next_t + step - 1) / step) * step);
      plan.tiers <= TIERS_W'(tiers_new);
      @(posedge clk);
      pending <= 1'b1;
      tiers_force = tiers_new;
      @(posedge clk);
    end
    while (pending) send_spectrum();
    repeat (3) send_spectrum();
    spec_valid <= 1'b0;
    repeat (100) @(posedge clk);

    if (switch_seen.size() != expected.size()) begin
      fail($sformatf("%0d switches seen, %0d expected", switch_seen.size(), expected.size()));
    end
    for (int i = 0; i < expected.size() && i < switch_seen.size(); i++) begin
      if (switch_seen[i] != expected[i]) begin
        fail($sformatf("switch %0d at t %0d, expected %0d", i, switch_seen[i], expected[i]));
      end
    end
    $display("plan switches %0d, last at t %0d", switch_seen.size(),
             (switch_seen.size() != 0) ? switch_seen[$] : -1);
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
