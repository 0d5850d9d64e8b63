// Unit testbench of the four-beam stream front end against a reference of the per-beam sequence rules.
module tb_srx;
  import igz_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int NCHAN = TEST_NCHAN;
  localparam int BEAMS = BEAMS_LIMIT;
  localparam int BEATS = NCHAN / 8;
  localparam int PAIRS = NCHAN / 2;
  localparam int CREDITS = STAGE_SLOTS;
  localparam longint CYCLE_LIMIT = 3_000_000;
  localparam longint unsigned COUNT_MASK = (64'd1 << COUNT_W) - 1;

  typedef enum int {
    EV_SPECTRA,
    EV_SHORT,
    EV_LONG,
    EV_LATE,
    EV_GAP_FILL,
    EV_TIMEOUT_FILL,
    EV_RESYNC,
    EV_STRAY,
    EV_SLOT_DROP,
    EV_COUNT
  } ev_e;

  typedef struct {
    longint unsigned     count;
    bit                  fill;
    bit                  resync;
    logic [NCHAN*8-1:0]  power;
  } out_t;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                       clk;
  logic                       rst_n;
  logic                       tvalid;
  logic                       tready;
  logic [63:0]                tdata;
  logic                       tlast;
  logic [COUNT_W+BEAM_W-1:0]  tuser;
  fe_cfg_t                    fe_cfg;
  plan_t                      plan;
  logic [BEAMS-1:0]           trig_pending;
  logic [BEAMS-1:0]           beam_ready;
  logic                       spec_valid;
  logic                       spec_ready;
  spec_t                      spec;
  fe_ev_t [BEAMS-1:0]         ev;

  igz_srx #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_spec_tvalid (tvalid),
      .o_spec_tready (tready),
      .i_spec_tdata  (tdata),
      .i_spec_tlast  (tlast),
      .i_spec_tuser  (tuser),
      .i_fe_cfg      (fe_cfg),
      .i_plan        (plan),
      .i_plan_active (1'b0),
      .i_trig_pending(trig_pending),
      .i_beam_ready  (beam_ready),
      .o_spec_valid  (spec_valid),
      .i_spec_ready  (spec_ready),
      .o_spec        (spec),
      .o_ev          (ev)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // ERRORS AND TIME
  // ==========================================================================
  longint cycle;
  int     errors;
  int     multi_beam_event_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // REFERENCE
  // ==========================================================================
  int              gap_max;
  int              resync_run;
  int              period;
  int              timeout;
  bit              n_valid   [BEAMS];
  longint unsigned next_n    [BEAMS];
  bit              run_valid [BEAMS];
  longint unsigned run_next  [BEAMS];
  int              run_len   [BEAMS];
  longint          deadline  [BEAMS];
  int              wd_run    [BEAMS];
  bit              frozen    [BEAMS];  // no credit since reset, so slots only fill
  int              held      [BEAMS];  // spectra accepted while frozen
  out_t            exp_q     [BEAMS][$];
  longint          ref_fill_at [BEAMS][$];  // cycles of the reference's timeout fills
  longint          dut_fill_at [BEAMS][$];  // cycles of FE_TIMEOUT_FILL events
  int              exp_ev    [BEAMS][EV_COUNT];
  int              got_ev    [BEAMS][EV_COUNT];

  function automatic void ref_reset();
    for (int b = 0; b < BEAMS; b++) begin
      n_valid[b] = 0;
      run_valid[b] = 0;
      run_len[b] = 0;
      wd_run[b] = 0;
      held[b] = 0;
      exp_q[b].delete();
      ref_fill_at[b].delete();
      dut_fill_at[b].delete();
      for (int e = 0; e < EV_COUNT; e++) begin
        exp_ev[b][e] = 0;
        got_ev[b][e] = 0;
      end
    end
  endfunction

  function automatic void push_fill(int b);
    out_t item;
    item.count = next_n[b];
    item.fill = 1;
    item.resync = 0;
    item.power = '0;
    exp_q[b].push_back(item);
    next_n[b] = (next_n[b] + 1) & COUNT_MASK;
  endfunction

  function automatic void accept(int b, longint unsigned s, bit resync, logic [NCHAN*8-1:0] power);
    out_t item;
    item.count = s;
    item.fill = 0;
    item.resync = resync;
    item.power = power;
    exp_q[b].push_back(item);
    n_valid[b] = 1;
    next_n[b] = (s + 1) & COUNT_MASK;
    run_valid[b] = 0;
    run_len[b] = 0;
    wd_run[b] = 0;
    exp_ev[b][EV_SPECTRA]++;
    if (resync) exp_ev[b][EV_RESYNC]++;
    if (frozen[b]) held[b]++;
  endfunction

  // A whole spectrum whose last beat was taken in cycle last. An accepted
  // one always restarts the interval, a dropped one only while no cluster of
  // its beam waits to fire.
  function automatic void ref_complete(int b, longint unsigned s, logic [NCHAN*8-1:0] power,
                                       longint last);
    longint unsigned diff;
    int accepted;
    accepted = exp_ev[b][EV_SPECTRA];
    diff = (s - next_n[b]) & COUNT_MASK;
    if (!n_valid[b] || diff == 0) begin
      accept(b, s, 0, power);
    end else if (diff >= COUNT_MASK - 7) begin
      exp_ev[b][EV_LATE]++;
      run_valid[b] = 0;
      run_len[b] = 0;
    end else if (diff <= gap_max) begin
      for (int k = 0; k < diff; k++) begin
        push_fill(b);
        exp_ev[b][EV_GAP_FILL]++;
      end
      accept(b, s, 0, power);
    end else if (run_valid[b] && s == run_next[b]) begin
      if (run_len[b] + 1 >= ((resync_run == 0) ? 1 : resync_run)) begin
        accept(b, s, 1, power);
      end else begin
        run_len[b]++;
        run_next[b] = (s + 1) & COUNT_MASK;
        exp_ev[b][EV_STRAY]++;
      end
    end else begin
      run_valid[b] = 1;
      run_len[b] = 0;
      run_next[b] = (s + 1) & COUNT_MASK;
      exp_ev[b][EV_STRAY]++;
    end
    if (exp_ev[b][EV_SPECTRA] != accepted || !trig_pending[b]) begin
      deadline[b] = last + 1 + period + timeout;
    end
  endfunction

  // Watchdog of every beam, one step per cycle. It rests while both slots of
  // the beam are full.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        if (frozen[b] && held[b] >= 2) begin
          deadline[b]++;
        end else if (period != 0 && n_valid[b] && cycle >= deadline[b] &&
            (wd_run[b] < gap_max || trig_pending[b])) begin
          push_fill(b);
          exp_ev[b][EV_TIMEOUT_FILL]++;
          ref_fill_at[b].push_back(cycle);
          wd_run[b]++;
          deadline[b] = cycle + period;
        end
      end
    end
  end

  // ==========================================================================
  // NORM SIDE: CREDITS, READY AND CHECKS
  // ==========================================================================
  int              credits       [BEAMS];
  bit              credit_return [BEAMS];
  int              ready_percent;
  bit              in_spec;
  int              cur_beam;
  int              cur_pair;
  out_t            cur;
  longint unsigned received      [BEAMS];
  longint          first_transfer;
  longint          last_transfer;
  int              transfers;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_spec = 0;
      beam_ready <= '0;
      for (int b = 0; b < BEAMS; b++) credits[b] = frozen[b] ? 0 : CREDITS;
    end else begin
      // Transfers
      if (spec_valid && spec_ready) begin
        int b;
        b = int'(spec.beam);
        if (transfers == 0) first_transfer = cycle;
        last_transfer = cycle;
        transfers++;
        if (!in_spec) begin
          if (!spec.first) fail("transfer outside a spectrum without first");
          if (credits[b] <= 0) fail($sformatf("beam %0d started without credit", b));
          credits[b]--;
          in_spec = 1;
          cur_beam = b;
          cur_pair = 0;
          cur.count = spec.count;
          cur.fill = spec.fill;
          cur.resync = spec.resync;
          cur.power = '0;
        end else begin
          if (spec.first) fail("first inside a spectrum");
          if (b != cur_beam) fail($sformatf("beam %0d inside a spectrum of beam %0d", b, cur_beam));
          if (spec.count != cur.count || spec.fill != cur.fill || spec.resync != cur.resync)
            fail("spectrum fields change inside a spectrum");
        end
        cur.power[16*cur_pair+:8] = spec.power;
        cur.power[16*cur_pair+8+:8] = spec.power_hi;
        if (spec.last != (cur_pair == PAIRS - 1)) fail("last not on the last pair");
        cur_pair++;
        if (spec.last) begin
          in_spec = 0;
          received[cur_beam]++;
          if (exp_q[cur_beam].size() == 0) begin
            fail($sformatf("beam %0d: unexpected spectrum %0h fill %0d", cur_beam, cur.count,
                           cur.fill));
          end else begin
            out_t want;
            want = exp_q[cur_beam].pop_front();
            if (want.count != cur.count || want.fill != cur.fill || want.resync != cur.resync ||
                want.power != cur.power)
              fail($sformatf("beam %0d: got %0h fill %0d resync %0d, want %0h fill %0d resync %0d%s",
                             cur_beam, cur.count, cur.fill, cur.resync, want.count, want.fill,
                             want.resync, (want.power != cur.power) ? ", powers differ" : ""));
          end
        end
      end

      // Staging drains at random
      for (int b = 0; b < BEAMS; b++) begin
        if (credit_return[b] && credits[b] < CREDITS && $urandom_range(15) == 0) credits[b]++;
        beam_ready[b] <= (credits[b] > 0);
      end
    end
    spec_ready <= ($urandom_range(99) < ready_percent);
  end

  // Events and the ready rule
  bit live_seen;
  always @(posedge clk) begin
    int firing;
    live_seen <= rst_n;
    if (rst_n && live_seen && !tready) fail("tready low outside reset");
    if (rst_n) begin
      firing = 0;
      for (int b = 0; b < BEAMS; b++) begin
        got_ev[b][EV_SPECTRA] += ev[b].spectra;
        got_ev[b][EV_SHORT] += ev[b].short_spec;
        got_ev[b][EV_LONG] += ev[b].long_spec;
        got_ev[b][EV_LATE] += ev[b].late;
        got_ev[b][EV_GAP_FILL] += ev[b].gap_fill;
        got_ev[b][EV_TIMEOUT_FILL] += ev[b].timeout_fill;
        if (ev[b].timeout_fill) dut_fill_at[b].push_back(cycle - 1);  // event register
        got_ev[b][EV_RESYNC] += ev[b].resync;
        got_ev[b][EV_STRAY] += ev[b].stray;
        got_ev[b][EV_SLOT_DROP] += ev[b].slot_drop;
        firing += (ev[b] != '0);
      end
      if (firing > 1) multi_beam_event_cycles++;
    end
  end

  // ==========================================================================
  // SOURCE
  // ==========================================================================
  longint unsigned src [BEAMS];  // next counter of each beam's source
  int              idle_percent;
  bit              pace;  // wait for a free slot rather than risk a drop

  function automatic int queued_data(int b);
    int n;
    n = 0;
    for (int i = 0; i < exp_q[b].size(); i++) n += !exp_q[b][i].fill;
    return n;
  endfunction

  // One spectrum of nbeats beats; BEATS is whole, fewer is short, more is long
  task automatic send(int b, longint unsigned s, int nbeats = BEATS);
    logic [NCHAN*8-1:0] power;
    bit dropped;
    s &= COUNT_MASK;
    // A beam with credit has a free slot once at most one of its spectra waits
    if (pace && !frozen[b]) begin
      while (queued_data(b) > 1) @(negedge clk);
    end
    dropped = frozen[b] && held[b] >= 2;
    for (int k = 0; k < NCHAN * 8; k += 32) power[k+:32] = $urandom;
    for (int beat = 0; beat < nbeats; beat++) begin
      @(negedge clk);
      while ($urandom_range(99) < idle_percent) begin
        tvalid = 0;
        @(negedge clk);
      end
      tvalid = 1;
      tdata = (beat < BEATS) ? power[64*beat+:64] : 64'($urandom);
      tlast = (beat == nbeats - 1);
      tuser = {beam_t'(b), count_t'(s)};
      @(posedge clk);
      while (!tready) @(posedge clk);
    end
    if (dropped) exp_ev[b][EV_SLOT_DROP]++;
    else if (nbeats < BEATS) exp_ev[b][EV_SHORT]++;
    else if (nbeats > BEATS) exp_ev[b][EV_LONG]++;
    else ref_complete(b, s, power, cycle);
    @(negedge clk);
    tvalid = 0;
  endtask

  // A spectrum cut by a reset after beat cut_after, with the beats left held
  // on the input through reset and the cycle after it. They arrive as a
  // short spectrum of the same beam.
  task automatic send_cut(int b, longint unsigned s, int cut_after);
    logic [NCHAN*8-1:0] power;
    for (int k = 0; k < NCHAN * 8; k += 32) power[k+:32] = $urandom;
    for (int beat = 0; beat < BEATS; beat++) begin
      @(negedge clk);
      tvalid = 1;
      tdata = power[64*beat+:64];
      tlast = (beat == BEATS - 1);
      tuser = {beam_t'(b), count_t'(s)};
      if (beat == cut_after + 1) begin
        rst_n = 0;
        repeat (3) @(negedge clk);
        ref_reset();
        rst_n = 1;
      end
      @(posedge clk);
      while (!tready) @(posedge clk);
    end
    exp_ev[b][EV_SHORT]++;
    @(negedge clk);
    tvalid = 0;
  endtask

  task automatic idle(int cycles);
    tvalid = 0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic start_phase(string name, int gap, int run, int per, int tmo, bit [BEAMS-1:0] no_credit);
    $display("phase %s", name);
    rst_n = 0;
    tvalid = 0;
    tlast = 0;
    tdata = '0;
    tuser = '0;
    trig_pending = '0;
    gap_max = gap;
    resync_run = run;
    period = per;
    timeout = tmo;
    fe_cfg = '0;
    fe_cfg.gap_fill_max = 4'(gap);
    fe_cfg.resync_run = 4'(run);
    fe_cfg.period = 24'(per);
    fe_cfg.timeout = 24'(tmo);
    ref_reset();
    for (int b = 0; b < BEAMS; b++) begin
      frozen[b] = no_credit[b];
      credits[b] = no_credit[b] ? 0 : CREDITS;
      credit_return[b] = !no_credit[b];
      src[b] = {$urandom, $urandom} & COUNT_MASK;
    end
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
  endtask

  task automatic thaw(int b);
    frozen[b] = 0;
    credit_return[b] = 1;
  endtask

  // Waits until every expected spectrum has left, then compares the events
  task automatic end_phase(int settle = 200);
    int waited;
    waited = 0;
    idle(settle);
    for (int b = 0; b < BEAMS; b++) begin
      while (exp_q[b].size() != 0 && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      if (exp_q[b].size() != 0) fail($sformatf("beam %0d: %0d spectra never sent", b, exp_q[b].size()));
    end
    idle(50);
    for (int b = 0; b < BEAMS; b++) begin
      for (int e = 0; e < EV_COUNT; e++) begin
        ev_e kind;
        kind = ev_e'(e);
        if (got_ev[b][e] != exp_ev[b][e])
          fail($sformatf("beam %0d: event %s counted %0d, want %0d", b, kind.name(),
                         got_ev[b][e], exp_ev[b][e]));
      end
      $display("  beam %0d: %0d spectra out, %0d accepted, %0d gap fills, %0d timeout fills, %0d stray, %0d slot drops",
               b, received[b], exp_ev[b][EV_SPECTRA], exp_ev[b][EV_GAP_FILL],
               exp_ev[b][EV_TIMEOUT_FILL], exp_ev[b][EV_STRAY], exp_ev[b][EV_SLOT_DROP]);
      received[b] = 0;
    end
  endtask

  // ==========================================================================
  // PHASES
  // ==========================================================================
  // Beams interleave whole spectra at random, with late, duplicate, gapped,
  // short and long spectra in every beam
  task automatic phase_interleave();
    start_phase("interleave", 4, 2, 0, 0, '0);
    src[1] = COUNT_MASK - 20;  // crosses the wrap of the counter
    for (int i = 0; i < 400; i++) begin
      int b;
      int action;
      b = $urandom_range(BEAMS - 1);
      action = $urandom_range(99);
      if (action < 70) begin
        send(b, src[b]);
        src[b]++;
      end else if (action < 78) begin
        send(b, (src[b] - 1 - $urandom_range(7)) & COUNT_MASK);
      end else if (action < 86) begin
        src[b] += 1 + $urandom_range(3);
        send(b, src[b] & COUNT_MASK);
        src[b]++;
      end else if (action < 93) begin
        send(b, src[b] & COUNT_MASK, 1 + $urandom_range(BEATS - 2));
      end else begin
        send(b, src[b] & COUNT_MASK, BEATS + 1 + $urandom_range(2));
      end
      idle($urandom_range(6));
    end
    end_phase();
  endtask

  // Beam 2 restarts its numbering and resynchronizes, beam 0 sends one stray
  // counter, beams 1 and 3 stay in sequence
  task automatic phase_resync();
    start_phase("resync", 8, 3, 0, 0, '0);
    for (int k = 0; k < 30; k++) begin
      for (int b = 0; b < BEAMS; b++) begin
        if (b == 2 && k == 10) src[2] = src[2] + 1000;
        if (b == 0 && k == 12) begin
          send(0, (src[0] + 500) & COUNT_MASK);
        end else begin
          send(b, src[b] & COUNT_MASK);
          src[b]++;
        end
        idle($urandom_range(4));
      end
    end
    end_phase();
    for (int b = 0; b < BEAMS; b++) begin
      if (exp_ev[b][EV_GAP_FILL] != 0 || exp_ev[b][EV_LATE] != 0)
        fail($sformatf("beam %0d: resync phase expects no fill and no late", b));
    end
    if (exp_ev[2][EV_RESYNC] != 1 || exp_ev[2][EV_STRAY] != 3) fail("beam 2 should resync after 3 strays");
    if (exp_ev[0][EV_STRAY] != 1 || exp_ev[0][EV_RESYNC] != 0) fail("beam 0 should drop one stray");
  endtask

  // Beam 3 has no credit, so its two slots fill and later spectra are dropped
  // and counted for beam 3 alone, while the other beams carry on
  task automatic phase_drops();
    start_phase("drops", 4, 2, 0, 0, 4'b1000);
    for (int k = 0; k < 12; k++) begin
      for (int b = 0; b < 3; b++) begin
        send(b, src[b] & COUNT_MASK);
        src[b]++;
        idle($urandom_range(8));
      end
      if (k < 3) begin
        send(3, src[3] & COUNT_MASK);
        src[3]++;
      end else if (k == 3) begin
        send(3, (src[3] - 1) & COUNT_MASK);  // dropped before it is classified
      end else if (k == 4) begin
        send(3, src[3] & COUNT_MASK, 2);  // short, but dropped first
      end else if (k == 5) begin
        send(3, src[3] & COUNT_MASK);
        src[3]++;
      end
    end
    idle(300);
    for (int b = 0; b < 3; b++) begin
      if (exp_q[b].size() != 0) fail($sformatf("beam %0d held up by beam 3", b));
    end
    if (received[3] != 0) fail("beam 3 sent without credit");
    if (exp_q[3].size() != 2) fail($sformatf("beam 3 holds %0d spectra, want 2", exp_q[3].size()));
    thaw(3);
    credits[3] = CREDITS;
    for (int k = 0; k < 8; k++) begin
      for (int b = 0; b < BEAMS; b++) begin
        send(b, src[b] & COUNT_MASK);
        src[b]++;
        idle($urandom_range(8));
      end
    end
    end_phase();
    if (exp_ev[3][EV_SLOT_DROP] != 4 || exp_ev[3][EV_GAP_FILL] != 2)
      fail("beam 3 should drop 4 spectra and fill 2");
    for (int b = 0; b < 3; b++) begin
      if (exp_ev[b][EV_SLOT_DROP] != 0) fail($sformatf("beam %0d dropped", b));
    end
  endtask

  // Sources every period; beam 1 stops for seven periods and comes back
  // renumbered past the fill limit, beam 0 stops for six with a cluster
  // pending and is filled to the spectrum, beams 2 and 3 run clean.
  task automatic phase_watchdog();
    localparam int PER = 400;
    localparam int TMO = 200;
    longint t0;
    start_phase("watchdog", 3, 2, PER, TMO, '0);
    ready_percent = 30;
    t0 = cycle + 20;
    for (int k = 0; k < 24; k++) begin
      for (int b = 0; b < BEAMS; b++) begin
        longint due;
        due = t0 + k * PER + b * 90 + $urandom_range(30);
        while (cycle < due) @(negedge clk);
        trig_pending[0] = (k >= 2 && k < 10);
        if (!(b == 1 && k >= 5 && k < 12) && !(b == 0 && k >= 3 && k < 9)) begin
          send(b, src[b] & COUNT_MASK);
        end
        src[b]++;
      end
    end
    trig_pending = '0;
    // Every beam then times out to the fill limit
    end_phase(PER + TMO + 4 * PER);
    if (exp_ev[0][EV_TIMEOUT_FILL] != 6 + 3 || exp_ev[0][EV_STRAY] != 0)
      fail("beam 0 should be filled through its outage");
    if (exp_ev[1][EV_TIMEOUT_FILL] != 3 + 3 || exp_ev[1][EV_RESYNC] != 1)
      fail("beam 1 should stop filling at the limit and resynchronize");
    for (int b = 2; b < BEAMS; b++) begin
      if (exp_ev[b][EV_TIMEOUT_FILL] != 3) fail($sformatf("beam %0d filled before the end", b));
    end
    ready_percent = 90;
  endtask

  // Beam 3 has no credit while its source runs on, so its slots fill, its
  // spectra are dropped and its watchdog rests. Once credit comes, the
  // dropped counters become gap fills and no timeout fill is made.
  task automatic phase_frozen_watchdog();
    localparam int PER = 300;
    localparam int TMO = 100;
    longint t0;
    start_phase("frozen watchdog", 8, 2, PER, TMO, 4'b1000);
    t0 = cycle + 20;
    for (int k = 0; k < 12; k++) begin
      if (k == 8) begin
        thaw(3);
        credits[3] = CREDITS;
      end
      for (int b = 0; b < BEAMS; b++) begin
        longint due;
        due = t0 + k * PER + b * 70 + $urandom_range(20);
        while (cycle < due) @(negedge clk);
        send(b, src[b] & COUNT_MASK);
        src[b]++;
      end
    end
    end_phase(PER + TMO + 8 * PER);
    if (exp_ev[3][EV_SLOT_DROP] != 6 || exp_ev[3][EV_GAP_FILL] != 6)
      fail("beam 3 should drop 6 spectra and fill them as a gap");
    for (int b = 0; b < BEAMS; b++) begin
      if (exp_ev[b][EV_TIMEOUT_FILL] != 8) fail($sformatf("beam %0d filled before the end", b));
    end
  endtask

  // Random beams, fast sources and backpressure, with credit withheld at
  // times, checked against the reference as long as no slot is full
  task automatic phase_busy();
    start_phase("busy", 8, 1, 0, 0, '0);
    ready_percent = 50;
    idle_percent = 20;
    for (int i = 0; i < 300; i++) begin
      int b;
      b = $urandom_range(BEAMS - 1);
      if ($urandom_range(9) == 0) begin
        src[b] += 1 + $urandom_range(9);
      end
      send(b, src[b] & COUNT_MASK);
      src[b]++;
    end
    end_phase();
    ready_percent = 90;
    idle_percent = 0;
  endtask

  // Resets in mid-traffic, with spectra of every beam waiting in their slots
  // and on the output, each followed by clean traffic from new counters
  task automatic phase_reset();
    start_phase("reset", 4, 2, 0, 0, '0);
    ready_percent = 40;
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 12; i++) begin
        int b;
        b = $urandom_range(BEAMS - 1);
        send(b, src[b] & COUNT_MASK);
        src[b]++;
      end
      if (round < 5) begin
        send_cut($urandom_range(BEAMS - 1), src[0], $urandom_range(BEATS - 2));
        for (int b = 0; b < BEAMS; b++) src[b] = {$urandom, $urandom} & COUNT_MASK;
      end
    end
    end_phase();
    ready_percent = 90;
  endtask

  // Beam 0 jumps by GAP_FILL_MAX and sends nine spectra at once while the
  // others run at a short period: the clean beams lose nothing and get no
  // timeout fill, because their watchdogs see arrivals at the slots
  task automatic phase_jump();
    localparam int PER = 200;
    localparam int TMO = 60;
    longint t0;
    start_phase("jump", 8, 2, PER, TMO, '0);
    pace = 0;
    ready_percent = 100;
    t0 = cycle + 20;
    for (int k = 0; k < 16; k++) begin
      for (int b = 0; b < BEAMS; b++) begin
        longint due;
        due = t0 + k * PER + b * 45 + $urandom_range(15);
        while (cycle < due) @(negedge clk);
        if (b == 0 && k == 5) src[0] += 8;
        send(b, src[b] & COUNT_MASK);
        src[b]++;
      end
    end
    end_phase(PER + TMO + 8 * PER);
    if (exp_ev[0][EV_GAP_FILL] != 8) fail("beam 0 should be gap filled");
    for (int b = 0; b < BEAMS; b++) begin
      if (exp_ev[b][EV_TIMEOUT_FILL] != 8 || got_ev[b][EV_SLOT_DROP] != 0)
        fail($sformatf("beam %0d filled or dropped before the end", b));
    end
    pace = 1;
    ready_percent = 90;
  endtask

  // Every beam stops for ten periods, and its source sends a duplicate, late
  // and stray spectra during the outage. Beams 0 and 2 have a cluster waiting
  // to fire through the outage, so those spectra restart nothing and the fills
  // keep FE_PERIOD spacing. Beams 1 and 3 have none, so each of them restarts
  // the interval. Beams 0 and 1 also get one accepted spectrum in the outage,
  // which restarts the interval in both cases.
  task automatic phase_pending_restart();
    localparam int PER = 300;
    localparam int TMO = 150;
    longint t0;
    longint unsigned last_accepted[BEAMS];
    start_phase("pending restart", 8, 4, PER, TMO, '0);
    ready_percent = 100;
    t0 = cycle + 20;
    for (int k = 0; k < 16; k++) begin
      for (int b = 0; b < BEAMS; b++) begin
        longint due;
        longint unsigned s;
        bit sent;
        due = t0 + k * PER + b * 70 + $urandom_range(30);
        while (cycle < due) @(negedge clk);
        if (b % 2 == 0) trig_pending[b] = (k >= 3 && k < 13);
        sent = 1;
        case (k)
          0, 1, 2: s = src[b];
          4: s = last_accepted[b];  // duplicate
          5, 8: s = (next_n[b] - 2) & COUNT_MASK;  // late
          7, 10: s = (src[b] + 1000 + 100 * k) & COUNT_MASK;  // stray
          9: begin
            s = next_n[b];  // accepted
            sent = (b < 2);
          end
          3, 6, 11, 12: sent = 0;
          default: s = next_n[b];
        endcase
        if (sent) send(b, s);
        if (k < 3) last_accepted[b] = s;
        src[b]++;
      end
    end
    trig_pending = '0;
    end_phase(PER + TMO + 8 * PER);

    for (int b = 0; b < BEAMS; b++) begin
      int stretched;
      if (exp_ev[b][EV_LATE] != 3 || exp_ev[b][EV_STRAY] != 2)
        fail($sformatf("beam %0d: want 3 late and 2 stray spectra, reference has %0d and %0d", b,
                       exp_ev[b][EV_LATE], exp_ev[b][EV_STRAY]));
      if (dut_fill_at[b].size() != ref_fill_at[b].size()) begin
        fail($sformatf("beam %0d: %0d timeout fills, want %0d", b, dut_fill_at[b].size(),
                       ref_fill_at[b].size()));
      end else begin
        for (int i = 0; i < ref_fill_at[b].size(); i++) begin
          if (dut_fill_at[b][i] != ref_fill_at[b][i])
            fail($sformatf("beam %0d: timeout fill %0d in cycle %0d, want %0d", b, i,
                           dut_fill_at[b][i], ref_fill_at[b][i]));
        end
      end

      // Spacing of the outage fills, from the reference
      stretched = 0;
      for (int i = 1; i < ref_fill_at[b].size(); i++) begin
        longint spacing;
        spacing = ref_fill_at[b][i] - ref_fill_at[b][i-1];
        if (ref_fill_at[b][i] < t0 + 13 * PER && spacing != PER) stretched++;
      end
      $display("  beam %0d: %0d outage fill intervals longer than FE_PERIOD", b, stretched);
      if (b == 0 && stretched != 1)
        fail("beam 0: only the accepted spectrum should move the outage fills");
      if (b == 2 && stretched != 0) fail("beam 2: the outage fills should keep FE_PERIOD");
      if (b % 2 == 1 && stretched < 2)
        fail($sformatf("beam %0d: dropped spectra should restart", b));
    end
    ready_percent = 90;
  endtask

  // Two spectra of every beam wait for credit, then all credit comes at
  // once: the eight spectra leave with no idle cycle between them
  task automatic phase_throughput();
    start_phase("throughput", 4, 2, 0, 0, 4'b1111);
    ready_percent = 100;
    for (int k = 0; k < 2; k++) begin
      for (int b = 0; b < BEAMS; b++) begin
        send(b, src[b] & COUNT_MASK);
        src[b]++;
      end
    end
    idle(50);
    transfers = 0;
    for (int b = 0; b < BEAMS; b++) begin
      thaw(b);
      credits[b] = CREDITS;
    end
    end_phase();
    if (transfers != 2 * BEAMS * PAIRS || last_transfer - first_transfer != transfers - 1)
      fail($sformatf("%0d transfers in %0d cycles", transfers, last_transfer - first_transfer + 1));
    ready_percent = 90;
  endtask

  // Spectra accepted as an owed fill starts. The probe reads the beam's own
  // signals, so the phase below fails if latency moves the sweep off the cycle.
  int owed_start_hits [BEAMS];

  for (genvar b = 0; b < BEAMS; b++) begin : g_owed_probe
    always @(posedge clk) begin
      if (rst_n && u_dut.g_beam[b].u_beam.accept && u_dut.g_beam[b].u_beam.owed_claim)
        owed_start_hits[b]++;
    end
  end

  // A beam owes two watchdog fills while it has no credit. Credit returns
  // while its next spectrum arrives, and the arrival is swept across a window
  // so that in some trial the spectrum is accepted in exactly the cycle its
  // first owed fill starts. Only the two owed fills may go out before it.
  task automatic phase_owed_start();
    localparam int PER = 40;
    localparam int TMO = 20;
    for (int b = 0; b < BEAMS; b++) begin
      owed_start_hits[b] = 0;
      for (int offset = -12; offset <= 20; offset++) begin
        int hits;
        hits = owed_start_hits[b];
        start_phase($sformatf("owed start, beam %0d, offset %0d", b, offset), 2, 2, PER, TMO, '0);
        ready_percent = 100;
        credit_return[b] = 0;
        credits[b] = 1;
        send(b, src[b] & COUNT_MASK);
        while (exp_ev[b][EV_TIMEOUT_FILL] < 2 || exp_q[b].size() != 2) @(negedge clk);
        idle(4);

        // The next counter follows the two fills
        src[b] += 3;
        fork
          begin
            if (offset < 0) repeat (-offset) @(negedge clk);
            send(b, src[b] & COUNT_MASK);
          end
          begin
            if (offset > 0) repeat (offset) @(negedge clk);
            credits[b] = CREDITS;
            credit_return[b] = 1;
          end
        join
        end_phase();
        if (owed_start_hits[b] != hits) $display("  accepted as an owed fill started");
      end
      if (owed_start_hits[b] == 0)
        fail($sformatf("beam %0d: no spectrum accepted as an owed fill started", b));
    end
    ready_percent = 90;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    errors = 0;
    cycle = 0;
    multi_beam_event_cycles = 0;
    ready_percent = 90;
    idle_percent = 0;
    pace = 1;
    transfers = 0;
    plan = '0;
    spec_ready = 1;
    for (int b = 0; b < BEAMS; b++) received[b] = 0;

    phase_interleave();
    phase_resync();
    phase_drops();
    phase_watchdog();
    phase_pending_restart();
    phase_frozen_watchdog();
    phase_reset();
    phase_jump();
    phase_throughput();
    phase_busy();
    phase_owed_start();

    $display("cycles with events of several beams: %0d", multi_beam_event_cycles);
    if (multi_beam_event_cycles == 0) fail("no cycle with events of several beams");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
