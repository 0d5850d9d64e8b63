// Four-beam normalization and RFI excision against reference sums and single-beam units.
module tb_norm4;

  import igz_pkg::*;

  localparam int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned BEAMS = 4;
  localparam int unsigned PAIRS = NCHAN / 2;
  localparam int unsigned CYCLE_LIMIT = 400_000;  // per run
  localparam int unsigned QUIET_CYCLES = 2_000;

  // ==========================================================================
  // CLOCK, RESET AND UNITS
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  plan_t plan = '0;
  logic [NCHAN-1:0] mask = '0;

  // Four-beam units
  logic spec_valid = 1'b0;
  logic spec_ready;
  spec_t spec = '0;
  logic dut_pending = 1'b0;
  logic dut_taken;
  logic norm_valid;
  logic norm_ready;
  samp_t norm_samp;
  logic [BEAMS-1:0][NCHAN-1:0] dead;
  logic [BEAMS-1:0] beam_ready;
  logic [BEAMS-1:0] slot_free = '0;
  norm_ev_t norm_ev;
  logic out_valid;
  logic out_ready = 1'b0;
  samp_t out_samp;
  logic [BEAMS-1:0][NCHAN-1:0] sk_flags;
  rfi_ev_t rfi_ev;

  igz_norm #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_norm (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_spec_valid  (spec_valid),
      .o_spec_ready  (spec_ready),
      .i_spec        (spec),
      .i_plan        (plan),
      .i_plan_pending(dut_pending),
      .o_plan_taken  (dut_taken),
      .o_samp_valid  (norm_valid),
      .i_samp_ready  (norm_ready),
      .o_samp        (norm_samp),
      .o_dead        (dead),
      .o_beam_ready  (beam_ready),
      .i_slot_free   (slot_free),
      .o_ev          (norm_ev)
  );

  igz_rfi #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_rfi (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_samp_valid(norm_valid),
      .o_samp_ready(norm_ready),
      .i_samp      (norm_samp),
      .i_plan      (plan),
      .i_mask      (mask),
      .i_dead      (dead),
      .o_samp_valid(out_valid),
      .i_samp_ready(out_ready),
      .o_samp      (out_samp),
      .o_sk_flags  (sk_flags),
      .o_ev        (rfi_ev)
  );

  // Single-beam units, one per beam, fed with that beam's spectra alone
  logic ref_spec_valid[BEAMS];
  logic ref_spec_ready[BEAMS];
  spec_t ref_spec[BEAMS];
  logic ref_pending[BEAMS];
  logic ref_taken[BEAMS];
  logic ref_out_valid[BEAMS];
  samp_t ref_out_samp[BEAMS];

  for (genvar b = 0; b < BEAMS; b++) begin : g_ref
    logic norm_valid_b;
    logic norm_ready_b;
    samp_t norm_samp_b;
    logic [0:0][NCHAN-1:0] dead_b;
    logic [0:0][NCHAN-1:0] sk_flags_b;
    logic beam_ready_b;
    norm_ev_t norm_ev_b;
    rfi_ev_t rfi_ev_b;

    igz_norm #(
        .NCHAN(NCHAN),
        .BEAMS(1)
    ) u_ref_norm (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_spec_valid  (ref_spec_valid[b]),
        .o_spec_ready  (ref_spec_ready[b]),
        .i_spec        (ref_spec[b]),
        .i_plan        (plan),
        .i_plan_pending(ref_pending[b]),
        .o_plan_taken  (ref_taken[b]),
        .o_samp_valid  (norm_valid_b),
        .i_samp_ready  (norm_ready_b),
        .o_samp        (norm_samp_b),
        .o_dead        (dead_b),
        .o_beam_ready  (beam_ready_b),
        .i_slot_free   (1'b0),
        .o_ev          (norm_ev_b)
    );

    igz_rfi #(
        .NCHAN(NCHAN),
        .BEAMS(1)
    ) u_ref_rfi (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_samp_valid(norm_valid_b),
        .o_samp_ready(norm_ready_b),
        .i_samp      (norm_samp_b),
        .i_plan      (plan),
        .i_mask      (mask),
        .i_dead      (dead_b),
        .o_samp_valid(ref_out_valid[b]),
        .i_samp_ready(1'b1),
        .o_samp      (ref_out_samp[b]),
        .o_sk_flags  (sk_flags_b),
        .o_ev        (rfi_ev_b)
    );
  end

  // ==========================================================================
  // RUN SETTINGS AND SCOREBOARD STATE
  // ==========================================================================
  typedef struct {
    int unsigned beam;
    count_t      count;
    logic        fill;
    logic        resync;
    power_t      power[NCHAN];
  } spectrum_t;

  typedef struct {
    time_t       t;
    logic        epoch;
    logic        restart;
    logic        fill;
    count_t      count;
    int unsigned power[NCHAN];
    q_t          q[NCHAN];
  } sample_t;

  int unsigned errors = 0;
  int unsigned run_cycle = 0;
  bit compare_ref = 1'b1;  // the run has no plan switch after the first plan
  int unsigned period[BEAMS];  // cycles between spectra of a beam, 0 for always
  int unsigned gap_pct = 10;  // idle cycles inside a spectrum
  int unsigned out_ready_pct = 90;
  int unsigned free_delay_max = 300;
  bit supply_on = 1'b0;
  bit withhold[BEAMS];  // slots of the beam are not given back
  plan_t next_plan;

  // Front-end supply
  int unsigned waiting[BEAMS];  // spectra at the beam's input slots
  int unsigned arrival[BEAMS];
  count_t next_count[BEAMS];

  // Reference decimation, plan switch and credits
  bit m_plan_valid;
  int unsigned m_decim;
  bit m_epoch;
  int unsigned m_phase[BEAMS];
  time_t m_t[BEAMS];
  bit m_regroup[BEAMS];
  bit m_rflag[BEAMS];
  bit m_open[BEAMS];
  int unsigned m_out[BEAMS];  // batches holding a credit
  bit m_grp_fill[BEAMS];
  bit m_grp_restart[BEAMS];
  count_t m_grp_count[BEAMS];
  int unsigned m_acc[BEAMS][NCHAN];
  sample_t expect_q[BEAMS][$];
  spectrum_t ref_q[BEAMS][$];
  sample_t dut_q[BEAMS][$];
  sample_t ref_out_q[BEAMS][$];
  int unsigned free_at[BEAMS][$];

  // Reference statistics and requantization, kept per beam
  plan_t m_plan;
  int unsigned m_j[BEAMS];
  longint m_mean[BEAMS][NCHAN];
  longint m_var[BEAMS][NCHAN];
  longint m_under[BEAMS][NCHAN];
  sample_t norm_expect_q[BEAMS][$];

  // Statistics of the runs
  int unsigned n_samples[BEAMS];
  int unsigned n_ref_compared;
  int unsigned n_marked;  // plan switches that caught a beam mid-batch
  int unsigned n_regroup;  // partial sums dropped by a change of DECIM
  int unsigned n_withheld_stall;
  int unsigned n_no_credit;  // cycles a beam waited with no staging slot
  int unsigned n_sk_flags;
  int unsigned n_impulses;
  int unsigned n_pairs_back_to_back;
  int unsigned n_resync_mid_group;
  int unsigned n_lane0_again;  // lane 0 restarted inside a batch that holds its slot
  int unsigned n_q_compared;
  int unsigned n_q_nonzero;
  int unsigned n_q_clipped;
  int unsigned n_q_undithered;  // live samples under the floor, with P off the mean
  int unsigned n_q_dithered_near;  // live samples from one to two units squared

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // ==========================================================================
  // REFERENCE OF ONE SPECTRUM
  // ==========================================================================
  function automatic longint round_shift(longint value, int unsigned shift);
    return (shift == 0) ? value : (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint rsqrt_of(int unsigned index);
    real m;
    m = (1.0 + ((index % 128) + 0.5) / 128.0) * ((index >= 128) ? 2.0 : 1.0);
    return longint'($floor(65536.0 / $sqrt(m) + 0.5));
  endfunction

  // Updates the statistics of every channel of a non-fill sample and returns
  // its requantized samples, zero where no variance exists yet or the channel
  // is dead after the sample
  function automatic void model_statistics(int unsigned b, inout sample_t e);
    int unsigned j;
    int unsigned shift;
    int unsigned shift_max;
    j = m_j[b];
    shift_max = (m_plan.norm_shift > 12) ? 12 : m_plan.norm_shift;
    shift = 0;
    while ((shift < shift_max) && ((j + 1) >= (1 << (shift + 1)))) shift++;
    for (int unsigned c = 0; c < NCHAN; c++) begin
      longint p;
      longint d;
      longint d4;
      longint mean_new;
      longint var_new;
      longint under_new;
      bit dead;
      p  = e.power[c];
      d  = p * 65536 - m_mean[b][c];
      d4 = (d + 2048) >>> 12;
      if (j == 0) begin
        mean_new  = p * 65536;
        var_new   = 0;
        under_new = 0;
      end else begin
        mean_new = m_mean[b][c] + round_shift(d, shift);
        var_new  = m_var[b][c] + round_shift(d4 * d4 * 4096 - m_var[b][c], shift);
        if (var_new < longint'(m_plan.dead_floor) * (longint'(1) << 20)) begin
          under_new = (m_under[b][c] == 65535) ? 65535 : m_under[b][c] + 1;
        end else begin
          under_new = 0;
        end
      end
      dead = (j >= 1) && (var_new < longint'(m_plan.dead_floor) * (longint'(1) << 20)) &&
          (under_new >= m_plan.dead_spectra);
      e.q[c] = '0;
      if ((j >= 2) && !dead) begin
        int unsigned n;
        int unsigned f;
        longint g;
        longint r;
        longint diff;
        longint qr;
        n = 0;
        for (int unsigned k = 0; k < 42; k++) begin
          if (m_var[b][c][k]) n = k;
        end
        f = (n >= 7) ? ((m_var[b][c] >> (n - 7)) & 127) : ((m_var[b][c] << (7 - n)) & 127);
        g = (longint'(m_plan.norm_gain) * rsqrt_of(128 * (n % 2) + f) + 8192) >>> 14;
        // No dither under one input unit squared, else 5 t plus the channel's
        // four low bits reversed
        if (m_var[b][c] < (longint'(1) << 20)) begin
          r = 7;
          if (d4 != 0) n_q_undithered++;
        end else begin
          if (m_var[b][c] < (longint'(1) << 21)) n_q_dithered_near++;
          r = (5 * longint'(e.t[3:0]) + longint'({c[0], c[1], c[2], c[3]})) % 16;
        end
        diff = (d >>> 12) + r - 7;
        qr   = (diff * g + (longint'(1) <<< (8 + n / 2 - 1))) >>> (8 + n / 2);
        if (qr > 7 || qr < -8) n_q_clipped++;
        e.q[c] = (qr > 7) ? 4'sd7 : (qr < -8) ? -4'sd8 : q_t'(qr);
      end
      m_mean[b][c]  = mean_new;
      m_var[b][c]   = var_new;
      m_under[b][c] = under_new;
    end
    m_j[b] = (j == 4095) ? 4095 : j + 1;
  endfunction

  // Applied in input order when a spectrum has entered the four-beam norm,
  // with taker set if norm took the pending plan at it.
  task automatic model_spectrum(spectrum_t s, bit taker);
    int unsigned b;
    bit group_start;
    bit decim_change;
    bit restart_now;
    sample_t e;
    b = s.beam;
    group_start = (m_phase[b] == 0) || m_regroup[b] || s.resync;
    decim_change = 1'b0;
    if (taker) begin
      if (!group_start || (m_t[b][1:0] != 2'b00)) begin
        fail($sformatf(
             "plan taken by beam %0d at t %0d phase %0d, not at a batch boundary",
             b,
             m_t[b],
             m_phase[b]
             ));
      end
      decim_change = !m_plan_valid || (int'(next_plan.decim) != m_decim);
      for (int unsigned o = 0; o < BEAMS; o++) begin
        if (o != b) begin
          if (decim_change) begin
            if (m_phase[o] != 0) n_regroup++;
            m_regroup[o] = 1'b1;
          end
          if (m_t[o][1:0] != 2'b00) begin
            m_rflag[o] = 1'b1;
            n_marked++;
          end
        end
      end
      m_decim = next_plan.decim;
      m_plan = next_plan;
      m_epoch = !m_epoch;
      m_plan_valid = 1'b1;
    end
    if (!m_plan_valid) return;

    restart_now = group_start && (m_regroup[b] || s.resync || (taker && decim_change));
    if (s.resync && (m_phase[b] != 0)) n_resync_mid_group++;
    if (group_start) begin
      if (restart_now) m_j[b] = 0;
      m_phase[b] = 0;
      m_grp_fill[b] = 1'b0;
      m_grp_restart[b] = restart_now;
      m_grp_count[b] = s.count;
      for (int unsigned c = 0; c < NCHAN; c++) m_acc[b][c] = 0;
      if ((m_t[b][1:0] == 2'b00) && m_open[b]) n_lane0_again++;
      if ((m_t[b][1:0] == 2'b00) && !m_open[b]) begin
        m_open[b] = 1'b1;
        m_out[b]++;
        if (m_out[b] > STAGE_SLOTS) begin
          fail($sformatf("beam %0d holds %0d staging slots", b, m_out[b]));
        end
      end
    end
    m_regroup[b]  = 1'b0;
    m_grp_fill[b] = m_grp_fill[b] || s.fill;
    for (int unsigned c = 0; c < NCHAN; c++) begin
      m_acc[b][c] += s.fill ? 0 : s.power[c];
    end
    if (m_phase[b] + 1 == m_decim) begin
      e.t = m_t[b];
      e.epoch = m_epoch;
      e.restart = ((m_t[b][1:0] == 2'b00) ? 1'b0 : m_rflag[b]) || m_grp_restart[b];
      e.fill = m_grp_fill[b];
      e.count = m_grp_count[b];
      for (int unsigned c = 0; c < NCHAN; c++) e.power[c] = e.fill ? 0 : m_acc[b][c];
      for (int unsigned c = 0; c < NCHAN; c++) e.q[c] = '0;
      if (!e.fill) model_statistics(b, e);
      expect_q[b].push_back(e);
      norm_expect_q[b].push_back(e);
      m_rflag[b] = e.restart;
      if (m_t[b][1:0] == 2'b11) m_open[b] = 1'b0;
      m_t[b]++;
      m_phase[b] = 0;
    end else begin
      m_phase[b]++;
    end
  endtask

  // A variance near one input unit squared, so that the running estimate
  // crosses the dither floor
  function automatic power_t quiet_power();
    if ($urandom_range(99) < 13) return $urandom_range(1) ? 8'd102 : 8'd98;
    return power_t'($urandom_range(101, 99));
  endfunction

  function automatic spectrum_t make_spectrum(int unsigned b);
    spectrum_t s;
    bit impulse;
    s.beam   = b;
    s.count  = next_count[b];
    s.fill   = ($urandom_range(99) < 2);
    s.resync = ($urandom_range(199) == 0);
    impulse  = ($urandom_range(199) == 0);
    for (int unsigned c = 0; c < NCHAN; c++) begin
      if (s.fill) s.power[c] = '0;
      else if (impulse) s.power[c] = 8'd250;
      else if (c == 5) s.power[c] = ($urandom_range(9) == 0) ? 8'd250 : 8'd10;
      else if ((b == 3) && (c == 7)) s.power[c] = 8'd100;
      else if (c == 11) s.power[c] = quiet_power();
      else s.power[c] = power_t'($urandom_range(60 + 10 * b, 180));
    end
    return s;
  endfunction

  // ==========================================================================
  // FOUR-BEAM FRONT END
  // ==========================================================================
  // Spectra start only for a beam whose o_beam_ready is high, round-robin
  // among the beams with a spectrum waiting, as the front end does.
  bit fe_active = 1'b0;
  int unsigned fe_pair;
  int unsigned fe_rr = 0;
  spectrum_t fe_spec;
  bit fe_taker;
  bit next_valid = 1'b0;  // the next spectrum, chosen while the current one is sent
  spectrum_t next_spec;
  int unsigned fe_quiet[BEAMS];  // cycles since the beam's last transfer or slot

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_active  = 1'b0;
      next_valid = 1'b0;
      spec_valid <= 1'b0;
    end else begin
      bit choose_ok;
      bit gap;
      // As the front end does, the next beam is chosen from the cycle after
      // the current spectrum's first transfer was taken, with the ready of
      // that cycle.
      choose_ok = !fe_active || (fe_pair >= 1);
      if (dut_taken) fe_taker = 1'b1;
      if (spec_valid && spec_ready) begin
        if (fe_pair == PAIRS - 1) begin
          fe_active = 1'b0;
          model_spectrum(fe_spec, fe_taker);
          fe_quiet[fe_spec.beam] = 0;
        end else begin
          fe_pair++;
        end
      end

      // Credits as the reference counts them
      for (int unsigned b = 0; b < BEAMS; b++) begin
        bit expected;
        bit busy;
        expected = m_open[b] || (m_out[b] < STAGE_SLOTS);
        busy = (fe_active && (fe_spec.beam == b)) || (fe_quiet[b] < 3);
        if (!busy && (beam_ready[b] != expected)) begin
          fail($sformatf(
               "beam %0d ready %0d, expected %0d (open %0d, slots held %0d)",
               b,
               beam_ready[b],
               expected,
               m_open[b],
               m_out[b]
               ));
        end
        if (!busy && (u_norm.u_decim.g_multi.credit_r[b] != STAGE_SLOTS - m_out[b])) begin
          fail($sformatf(
               "beam %0d has %0d credits, expected %0d",
               b,
               u_norm.u_decim.g_multi.credit_r[b],
               STAGE_SLOTS - m_out[b]
               ));
        end
        if (withhold[b] && !expected && (waiting[b] != 0)) n_withheld_stall++;
        if (!expected && (waiting[b] != 0)) n_no_credit++;
      end

      if (!next_valid && choose_ok) begin
        for (int unsigned k = 0; k < BEAMS; k++) begin
          int unsigned b;
          b = (fe_rr + k) % BEAMS;
          if ((waiting[b] != 0) && beam_ready[b]) begin
            next_spec = make_spectrum(b);
            next_count[b]++;
            waiting[b]--;
            ref_q[b].push_back(next_spec);
            next_valid = 1'b1;
            fe_rr = b + 1;
            break;
          end
        end
      end

      if (!fe_active && next_valid) begin
        fe_spec = next_spec;
        next_valid = 1'b0;
        fe_active = 1'b1;
        fe_pair = 0;
        fe_taker = 1'b0;
      end

      gap = (fe_pair != 0) && ($urandom_range(99) < gap_pct);
      if (fe_active && !(spec_valid && !spec_ready) && !gap) begin
        spec_valid <= 1'b1;
        spec.power <= fe_spec.power[2*fe_pair];
        spec.power_hi <= fe_spec.power[2*fe_pair+1];
        spec.first <= (fe_pair == 0);
        spec.last <= (fe_pair == PAIRS - 1);
        spec.fill <= fe_spec.fill;
        spec.resync <= fe_spec.resync;
        spec.beam <= beam_t'(fe_spec.beam);
        spec.count <= fe_spec.count;
      end else if (!(spec_valid && !spec_ready)) begin
        spec_valid <= 1'b0;
      end

      for (int unsigned b = 0; b < BEAMS; b++) begin
        if (fe_quiet[b] < 1000) fe_quiet[b]++;
      end
    end
  end

  // Arrivals at the input slots, two per beam
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < BEAMS; b++) waiting[b] = 0;
    end else if (supply_on) begin
      for (int unsigned b = 0; b < BEAMS; b++) begin
        if (period[b] == 0) begin
          waiting[b] = 2;
        end else if (arrival[b] == 0) begin
          if (waiting[b] < 2) waiting[b]++;
          arrival[b] = period[b] / 2 + $urandom_range(period[b]);
        end else begin
          arrival[b]--;
        end
      end
    end
  end

  // Pairs taken in consecutive cycles
  bit in_taken_prev = 1'b0;
  int unsigned n_pairs_taken;
  int unsigned n_supply_cycles;
  always @(posedge clk) begin
    if (spec_valid && spec_ready && in_taken_prev) n_pairs_back_to_back++;
    in_taken_prev = spec_valid && spec_ready;
    if (supply_on) begin
      n_supply_cycles++;
      if (spec_valid && spec_ready) n_pairs_taken++;
    end
  end

  // ==========================================================================
  // SINGLE-BEAM FRONT ENDS
  // ==========================================================================
  for (genvar b = 0; b < BEAMS; b++) begin : g_ref_fe
    int unsigned chan = 0;
    bit busy = 1'b0;
    spectrum_t s;
    always @(posedge clk) begin
      if (!rst_n) begin
        busy = 1'b0;
        ref_spec_valid[b] <= 1'b0;
      end else begin
        if (ref_spec_valid[b] && ref_spec_ready[b]) begin
          if (chan == NCHAN - 1) busy = 1'b0;
          else chan++;
        end
        if (!busy && (ref_q[b].size() != 0)) begin
          s = ref_q[b].pop_front();
          busy = 1'b1;
          chan = 0;
        end
        ref_spec_valid[b] <= busy;
        ref_spec[b] <= '{
            power: s.power[chan],
            power_hi: '0,
            first: (chan == 0),
            last: (chan == NCHAN - 1),
            fill: s.fill,
            resync: s.resync,
            beam: '0,
            count: s.count
        };
      end
    end
  end

  // Plan handshakes: each unit takes the pending plan once
  always @(posedge clk) begin
    if (dut_taken) dut_pending <= 1'b0;
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (ref_taken[b]) ref_pending[b] <= 1'b0;
    end
  end

  // ==========================================================================
  // STAGING MODEL AND OUTPUT CHECKS
  // ==========================================================================
  // A batch frees its staging slot some time after its last sample arrives,
  // one slot per beam per cycle.
  sample_t out_cur[BEAMS];
  int unsigned out_chan[BEAMS];
  int unsigned n_flips;
  int unsigned n_switches;
  logic last_epoch;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= '0;
      out_ready <= 1'b0;
      for (int unsigned b = 0; b < BEAMS; b++) out_chan[b] = 0;
    end else begin
      if (out_valid && out_ready) begin
        int unsigned b;
        int unsigned c;
        b = out_samp.beam;
        c = out_chan[b];
        if (b >= BEAMS) begin
          fail($sformatf("sample of beam %0d", b));
        end else begin
          if (out_samp.first != (c == 0) || out_samp.last != (c == NCHAN - 1)) begin
            fail($sformatf(
                 "beam %0d channel %0d: first %0d last %0d", b, c, out_samp.first, out_samp.last));
          end
          if (c == 0) begin
            out_cur[b].t = out_samp.t;
            out_cur[b].epoch = out_samp.epoch;
            out_cur[b].restart = out_samp.restart;
            out_cur[b].fill = out_samp.fill;
            out_cur[b].count = out_samp.count;
          end else if ((out_samp.t != out_cur[b].t) || (out_samp.epoch != out_cur[b].epoch) ||
                       (out_samp.restart != out_cur[b].restart) ||
                       (out_samp.fill != out_cur[b].fill) || (out_samp.count != out_cur[b].count)) begin
            fail($sformatf("beam %0d t %0d: sample fields change at channel %0d", b, out_cur[b].t, c
                 ));
          end
          out_cur[b].power[c] = out_samp.power;
          out_cur[b].q[c] = out_samp.q;
          if (c == NCHAN - 1) begin
            check_sample(b, out_cur[b]);
            out_chan[b] = 0;
            if (out_samp.t[1:0] == 2'b11) begin
              free_at[b].push_back(run_cycle + $urandom_range(20, free_delay_max));
            end
          end else begin
            out_chan[b] = c + 1;
          end
        end
      end

      for (int unsigned b = 0; b < BEAMS; b++) begin
        if (!withhold[b] && (free_at[b].size() != 0) && (free_at[b][0] <= run_cycle)) begin
          void'(free_at[b].pop_front());
          slot_free[b] <= 1'b1;
          if (m_out[b] == 0) fail($sformatf("beam %0d freed a slot it does not hold", b));
          else m_out[b]--;
          fe_quiet[b] = 0;
        end else begin
          slot_free[b] <= 1'b0;
        end
      end
      out_ready <= ($urandom_range(99) < out_ready_pct);
    end
  end

  task automatic check_sample(int unsigned b, sample_t got);
    sample_t e;
    n_samples[b]++;
    // Every plan switch flips the epoch of the output once, whatever the beam
    if (got.epoch != last_epoch) begin
      n_flips++;
      last_epoch = got.epoch;
    end
    if (expect_q[b].size() == 0) begin
      fail($sformatf("beam %0d t %0d: sample not expected", b, got.t));
      return;
    end
    e = expect_q[b].pop_front();
    if ((got.t != e.t) || (got.epoch != e.epoch) || (got.restart != e.restart) ||
        (got.fill != e.fill) || (got.count != e.count)) begin
      fail($sformatf(
           "beam %0d: got t %0d epoch %0d restart %0d fill %0d count %0d, expected t %0d epoch %0d restart %0d fill %0d count %0d",
           b,
           got.t,
           got.epoch,
           got.restart,
           got.fill,
           got.count,
           e.t,
           e.epoch,
           e.restart,
           e.fill,
           e.count
           ));
    end
    // The constant channel of beam 3, the quiet and the bursty ones can go
    // dead, and their power then reads zero
    for (int unsigned c = 0; c < NCHAN; c++) begin
      if ((got.power[c] != e.power[c]) &&
          !((((b == 3) && (c == 7)) || (c == 5) || (c == 11)) && (got.power[c] == 0))) begin
        fail($sformatf(
             "beam %0d t %0d channel %0d: power %0d, expected %0d",
             b,
             got.t,
             c,
             got.power[c],
             e.power[c]
             ));
      end
    end
    if (compare_ref) dut_q[b].push_back(got);
  endtask

  // Requantized samples at the four-beam norm output, against the reference
  int unsigned norm_chan[BEAMS];
  q_t norm_row[BEAMS][NCHAN];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < BEAMS; b++) norm_chan[b] = 0;
    end else if (norm_valid && norm_ready && (norm_samp.beam < BEAMS)) begin
      int unsigned b;
      int unsigned c;
      b = norm_samp.beam;
      c = norm_samp.first ? 0 : norm_chan[b];
      norm_row[b][c] = norm_samp.q;
      if (norm_samp.last) begin
        sample_t want;
        norm_chan[b] = 0;
        if (norm_expect_q[b].size() == 0) begin
          fail($sformatf("beam %0d t %0d: norm sample not expected", b, norm_samp.t));
        end else begin
          want = norm_expect_q[b].pop_front();
          for (int unsigned k = 0; k < NCHAN; k++) begin
            n_q_compared++;
            if (norm_row[b][k] != 0) n_q_nonzero++;
            if (norm_row[b][k] != want.q[k]) begin
              fail($sformatf(
                   "beam %0d t %0d channel %0d: q %0d, expected %0d",
                   b,
                   want.t,
                   k,
                   norm_row[b][k],
                   want.q[k]
                   ));
            end
          end
        end
      end else begin
        norm_chan[b] = c + 1;
      end
    end
  end

  // Single-beam outputs, and the comparison with the four-beam output
  for (genvar b = 0; b < BEAMS; b++) begin : g_ref_out
    sample_t cur;
    int unsigned chan = 0;
    always @(posedge clk) begin
      if (!rst_n) begin
        chan = 0;
      end else if (ref_out_valid[b]) begin
        if (chan == 0) begin
          cur.t = ref_out_samp[b].t;
          cur.epoch = ref_out_samp[b].epoch;
          cur.restart = ref_out_samp[b].restart;
          cur.fill = ref_out_samp[b].fill;
          cur.count = ref_out_samp[b].count;
        end
        cur.power[chan] = ref_out_samp[b].power;
        cur.q[chan] = ref_out_samp[b].q;
        if (chan == NCHAN - 1) begin
          chan = 0;
          if (compare_ref) ref_out_q[b].push_back(cur);
        end else begin
          chan++;
        end
      end
      while ((dut_q[b].size() != 0) && (ref_out_q[b].size() != 0)) begin
        sample_t got;
        sample_t want;
        got  = dut_q[b].pop_front();
        want = ref_out_q[b].pop_front();
        n_ref_compared++;
        if ((got.t != want.t) || (got.epoch != want.epoch) || (got.restart != want.restart) ||
            (got.fill != want.fill) || (got.count != want.count)) begin
          fail($sformatf(
               "beam %0d t %0d: fields differ from the single-beam unit (t %0d)", b, got.t, want.t
               ));
        end
        for (int unsigned c = 0; c < NCHAN; c++) begin
          if ((got.q[c] != want.q[c]) || (got.power[c] != want.power[c])) begin
            fail($sformatf(
                 "beam %0d t %0d channel %0d: q %0d power %0d, single beam q %0d power %0d",
                 b,
                 got.t,
                 c,
                 got.q[c],
                 got.power[c],
                 want.q[c],
                 want.power[c]
                 ));
          end
        end
      end
    end
  end

  // A beam's SK flags clear when its first spectrum of a new epoch, or with
  // restart set, enters rfi, and the other beams keep theirs
  logic rfi_prev_epoch[BEAMS];
  bit rfi_seen[BEAMS];
  int unsigned clear_beam = BEAMS;
  logic [BEAMS-1:0][NCHAN-1:0] flags_before;
  int unsigned n_flag_clears;
  int unsigned n_epoch_clears;  // cleared by a new epoch alone

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_beam = BEAMS;
      for (int unsigned b = 0; b < BEAMS; b++) rfi_seen[b] = 1'b0;
    end else begin
      if (clear_beam < BEAMS) begin
        if (sk_flags[clear_beam] != '0) begin
          fail($sformatf(
               "beam %0d: SK flags %h kept at a new block", clear_beam, sk_flags[clear_beam]));
        end
        for (int unsigned b = 0; b < BEAMS; b++) begin
          if ((b != clear_beam) && (sk_flags[b] != flags_before[b])) begin
            fail($sformatf("beam %0d: SK flags changed at a new block of beam %0d", b, clear_beam));
          end
        end
        clear_beam = BEAMS;
      end
      if (norm_valid && norm_ready && norm_samp.first) begin
        int unsigned b;
        b = norm_samp.beam;
        if (norm_samp.restart || (rfi_seen[b] && (norm_samp.epoch != rfi_prev_epoch[b]))) begin
          clear_beam   = b;
          flags_before = sk_flags;
          if (sk_flags[b] != '0) n_flag_clears++;
          if (!norm_samp.restart && (sk_flags[b] != '0)) n_epoch_clears++;
        end
        rfi_seen[b] = 1'b1;
        rfi_prev_epoch[b] = norm_samp.epoch;
      end
    end
  end

  // Beams in which channel 7 was seen dead
  logic [BEAMS-1:0] dead_seen = '0;
  always @(posedge clk) begin
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (dead[b][7]) dead_seen[b] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    run_cycle++;
    if (rfi_ev.sk_flag) n_sk_flags++;
    if (rfi_ev.impulse) n_impulses++;
  end

  // ==========================================================================
  // RUNS
  // ==========================================================================
  function automatic plan_t base_plan(int unsigned decim);
    plan_t p;
    p = '0;
    p.ndm = 11'd32;
    p.decim = 4'(decim);
    p.norm_shift = 4'd4;
    p.norm_gain = 16'h3000;
    p.dead_floor = 16'd1;
    p.dead_spectra = 16'd4;
    p.sk_log2m = 4'd4;
    p.sk_en = 1'b1;
    p.sk_lo = 16'h0C00;
    p.sk_hi = 16'h1C00;
    p.zerodm_en = 1'b1;
    p.impulse_en = 1'b1;
    p.impulse_thresh = 8'h30;
    return p;
  endfunction

  task automatic start_run(string name, int unsigned decim);
    $display("run %s: DECIM %0d", name, decim);
    rst_n = 1'b0;
    supply_on = 1'b0;
    repeat (4) @(posedge clk);
    plan = base_plan(decim);
    next_plan = plan;
    mask = '0;
    mask[9] = 1'b1;
    m_plan_valid = 1'b0;
    m_decim = decim;
    m_epoch = 1'b0;
    n_flips = 0;
    n_switches = 0;
    last_epoch = 1'b1;  // the first plan makes the epoch one
    for (int unsigned b = 0; b < BEAMS; b++) begin
      m_phase[b] = 0;
      m_t[b] = '0;
      m_regroup[b] = 1'b0;
      m_rflag[b] = 1'b0;
      m_open[b] = 1'b0;
      m_out[b] = 0;
      expect_q[b].delete();
      norm_expect_q[b].delete();
      ref_q[b].delete();
      dut_q[b].delete();
      ref_out_q[b].delete();
      free_at[b].delete();
      withhold[b] = 1'b0;
      arrival[b] = $urandom_range(200);
      next_count[b] = count_t'(1000 * b);
      fe_quiet[b] = 0;
      ref_pending[b] = 1'b1;
    end
    dut_pending = 1'b1;
    run_cycle   = 0;
    @(posedge clk);
    rst_n = 1'b1;
    supply_on = 1'b1;
  endtask

  // Stops the input and waits until every sample has left and been compared
  task automatic drain_run(string name);
    int unsigned quiet;
    supply_on = 1'b0;
    for (int unsigned b = 0; b < BEAMS; b++) withhold[b] = 1'b0;
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(posedge clk);
      quiet = (out_valid || fe_active || next_valid || spec_valid) ? 0 : quiet + 1;
      if (run_cycle > CYCLE_LIMIT) begin
        fail($sformatf("run %s: cycle limit reached", name));
        break;
      end
    end
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (expect_q[b].size() != 0) begin
        fail($sformatf("run %s: beam %0d, %0d samples never came out", name, b, expect_q[b].size()
             ));
      end
      if (norm_expect_q[b].size() != 0) begin
        fail($sformatf(
             "run %s: beam %0d, %0d samples never left norm", name, b, norm_expect_q[b].size()));
      end
      if (compare_ref && ((dut_q[b].size() != 0) || (ref_out_q[b].size() != 0))) begin
        fail($sformatf(
             "run %s: beam %0d, %0d four-beam and %0d single-beam samples unmatched",
             name,
             b,
             dut_q[b].size(),
             ref_out_q[b].size()
             ));
      end
      if (m_out[b] != (m_open[b] ? 1 : 0) + free_at[b].size()) begin
        fail($sformatf("run %s: beam %0d holds %0d slots after the drain", name, b, m_out[b]));
      end
    end
    if (n_flips != n_switches) begin
      fail($sformatf(
           "run %s: the output epoch flipped %0d times for %0d switches", name, n_flips, n_switches
           ));
    end
    $display("run %s: samples per beam %0d %0d %0d %0d, compared with single beams %0d", name,
             n_samples[0], n_samples[1], n_samples[2], n_samples[3], n_ref_compared);
  endtask

  task automatic wait_samples(int unsigned beam, int unsigned count);
    int unsigned target;
    target = n_samples[beam] + count;
    while (n_samples[beam] < target) begin
      @(posedge clk);
      if (run_cycle > CYCLE_LIMIT) begin
        fail("cycle limit reached");
        return;
      end
    end
  endtask

  // A plan switch with the beams at different batch phases
  task automatic switch_plan(int unsigned decim, logic [15:0] gain);
    wait (!fe_active || (fe_pair > 2));
    @(posedge clk);
    next_plan = base_plan(decim);
    next_plan.norm_gain = gain;
    plan = next_plan;
    dut_pending = 1'b1;
    wait (!dut_pending);
    n_switches++;
    $display("  plan switch to DECIM %0d taken", decim);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    for (int unsigned b = 0; b < BEAMS; b++) begin
      ref_spec_valid[b] = 1'b0;
      ref_spec[b] = '0;
      ref_pending[b] = 1'b0;
      withhold[b] = 1'b0;
      n_samples[b] = 0;
    end

    // DECIM 1, beams at different rates
    compare_ref = 1'b1;
    period = '{40, 70, 0, 110};
    start_run("decim1", 1);
    dead_seen = '0;
    wait_samples(3, 150);
    if (dead_seen != 4'b1000) begin
      fail($sformatf("channel 7 was dead in beams %b, expected beam 3 alone", dead_seen));
    end
    drain_run("decim1");

    // DECIM 6, every beam always ready, slow slot return
    period = '{0, 0, 0, 0};
    free_delay_max = 1500;
    start_run("decim6", 6);
    wait_samples(0, 60);
    drain_run("decim6");

    // Reset in mid-traffic, with batches open and slots held in every beam
    free_delay_max = 300;
    start_run("before reset", 2);
    wait_samples(0, 25);
    start_run("after reset", 5);
    wait_samples(0, 20);
    drain_run("after reset");

    // One beam alone, choosing its next spectrum right after its first
    // transfer, while its slots come back slowly
    period = '{1_000_000, 1_000_000, 0, 1_000_000};
    free_delay_max = 3000;
    start_run("one beam", 1);
    wait_samples(2, 80);
    drain_run("one beam");

    // DECIM 8 at full rate, with the slots of beam 2 withheld for a while
    period = '{0, 0, 0, 0};
    free_delay_max = 300;
    gap_pct = 0;
    out_ready_pct = 100;
    start_run("decim8", 8);
    n_pairs_taken   = 0;
    n_supply_cycles = 0;
    wait_samples(2, 12);
    withhold[2] = 1'b1;
    wait_samples(0, 40);
    if (n_withheld_stall == 0) fail("beam 2 never waited for a slot");
    withhold[2] = 1'b0;
    wait_samples(2, 20);
    // Seven spectra of a group take a pair per cycle and the last one a
    // channel per cycle, so a group of eight needs 9/8 of a cycle per pair.
    $display("run decim8: %0d pairs in %0d cycles", n_pairs_taken, n_supply_cycles);
    if (n_pairs_taken * 100 < n_supply_cycles * 80) fail("norm input below 0.8 pairs per cycle");
    drain_run("decim8");

    // Plan switches with the beams at different batch phases
    compare_ref = 1'b0;
    gap_pct = 10;
    out_ready_pct = 90;
    period = '{50, 65, 80, 95};
    start_run("switch", 3);
    wait_samples(1, 30);
    switch_plan(2, 16'h3000);
    wait_samples(1, 30);
    switch_plan(2, 16'h2800);
    wait_samples(1, 30);
    switch_plan(8, 16'h3000);
    wait_samples(1, 12);
    switch_plan(1, 16'h3000);
    // Switches that keep DECIM, so beams at a batch boundary switch without restart
    for (int unsigned k = 0; k < 6; k++) begin
      wait_samples(1, 40);
      switch_plan(1, (k % 2 == 0) ? 16'h2800 : 16'h3000);
    end
    wait_samples(1, 30);
    drain_run("switch");

    $display("plan switches that caught a beam mid-batch %0d, partial sums dropped %0d", n_marked,
             n_regroup);
    $display(
        "cycles beam 2 waited for a slot %0d, SK flags %0d, impulses %0d, back-to-back pairs %0d",
        n_withheld_stall, n_sk_flags, n_impulses, n_pairs_back_to_back);
    $display("cycles a beam waited for a staging slot %0d", n_no_credit);
    if (n_no_credit == n_withheld_stall) fail("no beam ran out of slots while they came back");
    $display("q compared with the reference %0d, nonzero %0d, clipped %0d", n_q_compared,
             n_q_nonzero, n_q_clipped);
    if (n_q_nonzero == 0) fail("every q compared was zero");
    $display("q undithered under the floor %0d, dithered within twice the floor %0d",
             n_q_undithered, n_q_dithered_near);
    if (n_q_undithered == 0) fail("no live sample off the mean was left undithered");
    if (n_q_dithered_near == 0) fail("no live sample just above the floor was dithered");
    $display("resynchronizations inside a group %0d, lane 0 restarted in an open batch %0d",
             n_resync_mid_group, n_lane0_again);
    if (n_lane0_again == 0) fail("lane 0 never restarted inside an open batch");
    $display("SK flag vectors cleared at a new block %0d, by a new epoch alone %0d", n_flag_clears,
             n_epoch_clears);
    if (n_epoch_clears == 0) fail("no SK flag vector was cleared by a new epoch alone");
    if (n_flag_clears == 0) fail("no SK flag vector was cleared at a new block");
    if (n_resync_mid_group == 0) fail("no resynchronization dropped a partial sum");
    if (n_marked == 0) fail("no plan switch caught a beam mid-batch");
    if (n_regroup == 0) fail("no plan switch dropped a partial sum");
    if (n_sk_flags == 0) fail("no SK flag was raised");
    if (n_impulses == 0) fail("no impulse was blanked");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (run_cycle > CYCLE_LIMIT + QUIET_CYCLES) begin
      $display("FAIL: cycle watchdog");
      $fatal(1, "cycle watchdog");
    end
  end

endmodule
