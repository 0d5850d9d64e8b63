// Unit testbench of the packet reorder window against a reference of the packet input rules.
module tb_prx_win;
  import igz_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int NCHAN = TEST_NCHAN;
  localparam int PAYLOAD_WORDS = NCHAN / 8;
  localparam int WINDOW = 8;
  localparam int SLOTS = 16;
  localparam int FRAME_BEATS = (58 + NCHAN + 7) / 8;
  localparam int CLAIM_BEAT = 7;  // the payload header is complete in this beat
  localparam int DECISION_DELAY = 2;  // cycles from o_done to the decision
  localparam longint CYCLE_LIMIT = 3_000_000;
  localparam longint unsigned SEQ_MASK = (64'd1 << COUNT_W) - 1;

  typedef enum int {
    EV_SPECTRA,
    EV_LATE,
    EV_GAP_FILL,
    EV_TIMEOUT_FILL,
    EV_RESYNC,
    EV_STRAY,
    EV_FULL,
    EV_COUNT
  } ev_e;

  typedef struct {
    longint unsigned count;
    bit              fill;
    bit              resync;
    int              tag;
  } out_t;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                clk;
  logic                                rst_n;
  logic                                free_valid;
  logic    [                      3:0] free_slot;
  logic                                claim;
  logic                                wr_valid;
  logic    [$clog2(PAYLOAD_WORDS)-1:0] wr_word;
  logic    [                     63:0] wr_data;
  logic                                done;
  logic                                done_ok;
  logic                                done_claimed;
  count_t                              done_seq;
  fe_cfg_t                             fe_cfg;
  plan_t                               plan;
  logic                                plan_active;
  logic                                trig_pending;
  logic                                spec_valid;
  logic                                spec_ready;
  spec_t                               spec;
  fe_ev_t                              fe_ev;
  logic                                pkt_full;
  prx_cfg_t                            win_cfg;

  igz_prx_settings u_settings (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_fe_cfg(fe_cfg),
      .o_cfg   (win_cfg)
  );

  igz_prx_win #(
      .NCHAN(NCHAN)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_free_valid  (free_valid),
      .o_free_slot   (free_slot),
      .i_claim       (claim),
      .i_wr_valid    (wr_valid),
      .i_wr_word     (wr_word),
      .i_wr_data     (wr_data),
      .i_done        (done),
      .i_done_ok     (done_ok),
      .i_done_claimed(done_claimed),
      .i_done_seq    (done_seq),
      .i_cfg         (win_cfg),
      .i_plan        (plan),
      .i_plan_active (plan_active),
      .i_trig_pending(trig_pending),
      .i_start_ok    (1'b1),
      .o_can_start   (),
      .o_start       (),
      .o_spec_valid  (spec_valid),
      .i_spec_ready  (spec_ready),
      .o_spec        (spec),
      .o_fe_ev       (fe_ev),
      .o_pkt_full    (pkt_full)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint cycle;
  int     errors;
  bit     debug;
  int     cur_tag;  // copy of the frame whose o_done is driven
  int     next_tag;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic fail(input string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Powers of a packet depend on its number and on which copy it is
  function automatic logic [7:0] power_of(longint unsigned seq, int tag, int ch);
    power_of = 8'((seq * 7) ^ (tag * 37) ^ (ch * 11) ^ (ch >> 2));
  endfunction

  function automatic logic [63:0] word_of(longint unsigned seq, int tag, int word);
    for (int i = 0; i < 8; i++) begin
      word_of[8*i+:8] = power_of(seq, tag, 8 * word + i);
    end
  endfunction

  // ==========================================================================
  // REFERENCE
  // ==========================================================================
  // Decisions follow the packet input rules. A decision is taken
  // DECISION_DELAY cycles after o_done, and the hold timeout waits while a
  // valid packet is on its way to its decision.
  out_t            exp_q                                         [       $];
  longint          m_count                                       [EV_COUNT];
  bit              m_e_valid;
  longint unsigned m_e;
  bit              m_held                                        [  WINDOW];
  int              m_tag                                         [  WINDOW];
  bit              m_run_valid;
  longint unsigned m_run_next;
  int              m_run_len;
  bit              m_run_fill;
  longint          m_due;  // due cycle of E
  int              m_wd_run;
  int              m_reach;  // M, the filled numbers just below E not yet restarted
  longint          m_last_pkt;  // cycle of the last valid o_done
  longint          m_last_start;  // start of the last interval of the chain to the deadline
  bit              m_run_started;
  int              m_period_before;

  // A decision waiting for its cycle
  typedef struct {
    longint          at;
    longint unsigned seq;
    bit              ok;
    bit              claimed;
    int              tag;
  } done_t;
  done_t pend_q[$];

  function automatic longint unsigned seq_add(longint unsigned a, longint b);
    seq_add = (a + longint'(b)) & SEQ_MASK;
  endfunction

  function automatic int gap_max();
    gap_max = (fe_cfg.gap_fill_max > 8) ? 8 : int'(fe_cfg.gap_fill_max);
  endfunction

  function automatic int run_needed();
    run_needed = (fe_cfg.resync_run == 0) ? 1 : int'(fe_cfg.resync_run);
  endfunction

  function automatic void m_reset();
    exp_q.delete();
    pend_q.delete();
    m_e_valid = 1'b0;
    m_run_valid = 1'b0;
    m_run_len = 0;
    m_run_fill = 1'b0;
    m_wd_run = 0;
    m_reach = 0;
    m_last_pkt = -100;
    m_last_start = 0;
    for (int i = 0; i < WINDOW; i++) m_held[i] = 1'b0;
  endfunction

  // Sends number E on and moves the window by one
  function automatic void m_send(longint now, bit data, bit timeout_fill);
    out_t entry;
    if (debug)
      $display(
          "%0d model sends %0d %s",
          now,
          m_e,
          data ? "data" : timeout_fill ? "timeout fill" : "gap fill"
      );
    entry.count = m_e;
    entry.fill = !data;
    entry.resync = 1'b0;
    entry.tag = m_tag[0];
    exp_q.push_back(entry);
    // Every number sent moves M in the order of sending
    if (data) begin
      m_count[EV_SPECTRA]++;
      m_wd_run = 0;
      m_reach  = 0;
    end else begin
      if (m_reach < 8191) m_reach++;
      if (timeout_fill) m_count[EV_TIMEOUT_FILL]++;
      else m_count[EV_GAP_FILL]++;
    end
    m_due = m_due + longint'(fe_cfg.period);
    m_e   = seq_add(m_e, 1);
    for (int i = 0; i < WINDOW - 1; i++) begin
      m_held[i] = m_held[i+1];
      m_tag[i]  = m_tag[i+1];
    end
    m_held[WINDOW-1] = 1'b0;
  endfunction

  function automatic void m_cascade(longint now);
    while (m_held[0]) m_send(now, 1'b1, 1'b0);
  endfunction

  function automatic void m_run_clear();
    m_run_valid = 1'b0;
    m_run_len   = 0;
  endfunction

  // Returns 1 when the packet keeps its slot
  function automatic bit m_packet(longint now, longint unsigned s, bit claimed, int tag);
    longint unsigned d;
    longint unsigned back;
    longint unsigned e_before;
    bit slid;
    if (!m_e_valid) begin
      if (!claimed) begin
        m_count[EV_FULL]++;
        return 1'b0;
      end
      m_e_valid = 1'b1;
      m_e = s;
      m_due = now;
      m_held[0] = 1'b1;
      m_tag[0] = tag;
      m_cascade(now);
      m_last_start = now;
      m_run_clear();
      return 1'b1;
    end
    d = (s - m_e) & SEQ_MASK;
    back = (m_e - s) & SEQ_MASK;
    // Below E by up to the window or the fill run: late. A filled number
    // within M restarts the last interval of the chain as at an arrival as E,
    // unless a cluster waits to fire, and M then stops below it.
    if ((back >= 1) && ((back <= WINDOW) || (back <= longint'(m_wd_run)))) begin
      m_count[EV_LATE]++;
      m_run_clear();
      if ((back <= longint'(m_reach)) && !trig_pending && (fe_cfg.period != 0) &&
          (now > m_last_start)) begin
        m_due = now + longint'(fe_cfg.period);
        m_last_start = now;
        m_reach = int'(back) - 1;
      end
      return 1'b0;
    end
    if ((d < WINDOW) && m_held[d]) begin
      m_count[EV_LATE]++;
      m_run_clear();
      return 1'b0;
    end
    if (d < WINDOW + gap_max()) begin
      if (!claimed) begin
        m_count[EV_FULL]++;
        return 1'b0;
      end
      if (d == 0) m_due = now;
      slid = (d >= WINDOW);
      while (d >= WINDOW) begin
        m_send(now, m_held[0], 1'b0);
        d--;
      end
      e_before = m_e;
      m_held[d] = 1'b1;
      m_tag[d]  = tag;
      m_cascade(now);
      // Numbers sent by a slide are due when they are sent
      if (slid) begin
        m_due = now + longint'(fe_cfg.period);
        m_last_start = now;
      end else if (d == 0) begin
        m_last_start = (((m_e - e_before) & SEQ_MASK) == 1) ? now :
            m_due + longint'(fe_cfg.timeout) - longint'(fe_cfg.period);
      end
      m_run_clear();
      return 1'b1;
    end

    // Resynchronization candidate
    if (m_run_valid && (s == m_run_next)) begin
      if ((m_run_len + 1 >= run_needed()) && ((fe_cfg.period == 0) || m_run_fill)) begin
        int   highest;
        out_t entry;
        if (!claimed) begin
          m_count[EV_FULL]++;
          return 1'b0;
        end
        highest = -1;
        for (int i = 0; i < WINDOW; i++) if (m_held[i]) highest = i;
        for (int i = 0; i <= highest; i++) m_send(now, m_held[0], 1'b0);
        entry.count = s;
        entry.fill = 1'b0;
        entry.resync = 1'b1;
        entry.tag = tag;
        exp_q.push_back(entry);
        m_count[EV_SPECTRA]++;
        m_count[EV_RESYNC]++;
        m_wd_run = 0;
        m_reach = 0;
        m_e = seq_add(s, 1);
        m_due = now + longint'(fe_cfg.period);
        m_last_start = now;
        m_run_clear();
        return 1'b1;
      end
      m_count[EV_STRAY]++;
      m_run_len++;
      m_run_next = seq_add(s, 1);
      return 1'b0;
    end
    m_count[EV_STRAY]++;
    m_run_started = 1'b1;
    m_run_valid = 1'b1;
    m_run_len = 0;
    m_run_next = seq_add(s, 1);
    m_run_fill = 1'b0;
    return 1'b0;
  endfunction

  function automatic bit m_may_fill();
    int limit;
    limit = int'(plan.decim) * (int'(plan.clus_w) + 8);
    m_may_fill = (m_wd_run < gap_max()) || trig_pending || (plan_active && (m_wd_run < limit));
  endfunction

  // SLOT ACCOUNTING
  // A slot is in use from its claim until its packet is dropped or the last
  // channel of its spectrum is taken. The offer follows one cycle later.
  int in_use;
  bit exp_free_valid;

  // REFERENCE STEP, once per cycle
  longint now;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_reset();
      in_use = 0;
      exp_free_valid = 1'b0;
      now = cycle;
    end else begin
      bit run_before;
      bit expired;
      now = cycle;

      if (free_valid !== exp_free_valid) begin
        fail(
            $sformatf(
            "free offer %0b, expected %0b with %0d slots in use", free_valid, exp_free_valid, in_use
            ));
      end
      if (claim) in_use++;
      if (spec_valid && spec_ready && spec.last && !spec.fill) in_use--;

      // Switching the watchdog on starts a full interval
      if ((fe_cfg.period != 0) && (m_period_before == 0)) begin
        m_due = now + longint'(fe_cfg.period);
        m_last_start = now;
      end
      m_period_before = int'(fe_cfg.period);

      // A deadline that has passed stays at the current cycle while the
      // watchdog waits
      if (m_e_valid && (m_due + longint'(fe_cfg.timeout) < now)) begin
        m_due = now - longint'(fe_cfg.timeout);
      end

      run_before = m_run_valid;
      m_run_started = 1'b0;
      expired = m_e_valid && (fe_cfg.period != 0) && (now >= m_due + longint'(fe_cfg.timeout));

      if (done) begin
        done_t entry;
        entry.at = now + DECISION_DELAY;
        entry.seq = done_seq;
        entry.ok = done_ok;
        entry.claimed = done_claimed;
        entry.tag = cur_tag;
        pend_q.push_back(entry);
        if (done_ok) m_last_pkt = now;
      end

      if ((pend_q.size() > 0) && (pend_q[0].at == now)) begin
        done_t entry;
        bit    kept;
        entry = pend_q.pop_front();
        kept  = 1'b0;
        if (entry.ok) kept = m_packet(now, entry.seq, entry.claimed, entry.tag);
        if (debug)
          $display(
              "%0d model packet %0d ok %0b claimed %0b kept %0b E %0d due %0d",
              now,
              entry.seq,
              entry.ok,
              entry.claimed,
              kept,
              m_e,
              m_due
          );
        if (entry.claimed && !kept) in_use--;
      end

      if (expired && (now - m_last_pkt > DECISION_DELAY) && m_may_fill()) begin
        m_send(now, 1'b0, 1'b1);
        if (m_wd_run < 8191) m_wd_run++;
        m_cascade(now);
        m_last_start = m_due + longint'(fe_cfg.timeout) - longint'(fe_cfg.period);
      end

      if (run_before && expired && !m_run_started) m_run_fill = 1'b1;

      exp_free_valid = (in_use < SLOTS);
    end
  end

  // ==========================================================================
  // OUTPUT SINK AND MONITOR
  // ==========================================================================
  int     ready_pct;
  longint stall_left;
  int     mon_ch;
  out_t   mon_head;
  longint dut_count    [EV_COUNT];
  longint spectra_seen;
  bit     in_reset_r;

  always @(negedge clk) begin
    if (stall_left > 0) begin
      spec_ready <= 1'b0;
      stall_left <= stall_left - 1;
    end else begin
      spec_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_ch = 0;
      if (in_reset_r && spec_valid) fail("spectrum valid in reset");
      if (in_reset_r && free_valid) fail("slot offered in reset");
      in_reset_r <= 1'b1;
    end else begin
      in_reset_r <= 1'b0;
      if (debug && (fe_ev != '0)) $display("%0d dut events %b", cycle, fe_ev);
      if (fe_ev.spectra) dut_count[EV_SPECTRA]++;
      if (fe_ev.late) dut_count[EV_LATE]++;
      if (fe_ev.gap_fill) dut_count[EV_GAP_FILL]++;
      if (fe_ev.timeout_fill) dut_count[EV_TIMEOUT_FILL]++;
      if (fe_ev.resync) dut_count[EV_RESYNC]++;
      if (fe_ev.stray) dut_count[EV_STRAY]++;
      if (pkt_full) dut_count[EV_FULL]++;
      if (fe_ev.short_spec || fe_ev.long_spec) fail("short or long event from the window");

      if (spec_valid && spec_ready) begin
        if (mon_ch == 0) begin
          if (exp_q.size() == 0) begin
            fail($sformatf("unexpected spectrum %0d fill %0b", spec.count, spec.fill));
            mon_head.count = spec.count;
            mon_head.fill = spec.fill;
            mon_head.resync = spec.resync;
            mon_head.tag = -1;
          end else begin
            mon_head = exp_q.pop_front();
          end
          if ((spec.count != mon_head.count) || (spec.fill != mon_head.fill) ||
              (spec.resync != mon_head.resync)) begin
            fail($sformatf(
                 "spectrum %0d fill %0b resync %0b, expected %0d fill %0b resync %0b",
                 spec.count,
                 spec.fill,
                 spec.resync,
                 mon_head.count,
                 mon_head.fill,
                 mon_head.resync
                 ));
          end
        end
        if ((spec.first != (mon_ch == 0)) || (spec.last != (mon_ch == NCHAN - 1))) begin
          fail($sformatf("framing at channel %0d", mon_ch));
        end
        if ((spec.count != mon_head.count) || (spec.fill != mon_head.fill) ||
            (spec.resync != mon_head.resync)) begin
          if (mon_ch != 0) fail($sformatf("header changed at channel %0d", mon_ch));
        end
        if (spec.power !== (mon_head.fill ? 8'd0 : power_of(
                mon_head.count, mon_head.tag, mon_ch
            ))) begin
          fail($sformatf("spectrum %0d channel %0d power %0d", spec.count, mon_ch, spec.power));
        end
        if (mon_ch == NCHAN - 1) begin
          mon_ch = 0;
          spectra_seen++;
        end else begin
          mon_ch++;
        end
      end
    end
  end

  // ==========================================================================
  // PARSER SIDE
  // ==========================================================================
  task automatic idle_inputs();
    claim <= 1'b0;
    wr_valid <= 1'b0;
    wr_word <= '0;
    wr_data <= '0;
    done <= 1'b0;
    done_ok <= 1'b0;
    done_claimed <= 1'b0;
    done_seq <= '0;
  endtask

  task automatic wait_cycles(longint n);
    repeat (n) @(negedge clk);
  endtask

  // One frame of FRAME_BEATS beats: claim when the payload header is
  // complete, payload words after it, o_done in the cycle after the last beat.
  // A frame with want_slot = 0 stops before the claim point.
  task automatic frame(longint unsigned seq, bit ok, bit want_slot = 1'b1);
    bit claimed;
    int tag;
    tag = next_tag++;
    claimed = 1'b0;
    for (int beat = 0; beat < FRAME_BEATS; beat++) begin
      @(negedge clk);
      idle_inputs();
      if ((beat == CLAIM_BEAT) && want_slot && free_valid) begin
        claim <= 1'b1;
        claimed = 1'b1;
      end
      if (claimed && (beat > CLAIM_BEAT) && (beat - CLAIM_BEAT - 1 < PAYLOAD_WORDS)) begin
        wr_valid <= 1'b1;
        wr_word  <= ($clog2(PAYLOAD_WORDS))'(beat - CLAIM_BEAT - 1);
        wr_data  <= word_of(seq, tag, beat - CLAIM_BEAT - 1);
      end
    end
    @(negedge clk);
    idle_inputs();
    done <= 1'b1;
    done_ok <= ok;
    done_claimed <= claimed;
    done_seq <= count_t'(seq);
    cur_tag = tag;
    @(negedge clk);
    idle_inputs();
  endtask

  // A valid packet, then idle cycles
  task automatic packet(longint unsigned seq, int gap = 24);
    frame(seq, 1'b1);
    wait_cycles(gap);
  endtask

  // A valid packet whose o_done comes at cycle at, or as soon after as possible
  task automatic packet_at(longint unsigned seq, longint at);
    longint start;
    start = at - FRAME_BEATS - 1;
    while (cycle < start) @(negedge clk);
    frame(seq, 1'b1);
  endtask

  // ==========================================================================
  // CHECKS AND CONTROL
  // ==========================================================================
  string ev_name[EV_COUNT] = '{
      "spectra",
      "late",
      "gap_fill",
      "timeout_fill",
      "resync",
      "stray",
      "full"
  };

  task automatic settle(longint most = 20000);
    longint limit;
    limit = cycle + most;
    while (((exp_q.size() != 0) || (pend_q.size() != 0) || (mon_ch != 0)) && (cycle < limit)) begin
      @(negedge clk);
    end
    wait_cycles(40);
    if (exp_q.size() != 0) fail($sformatf("%0d spectra never left", exp_q.size()));
  endtask

  task automatic check_counts(string phase);
    for (int i = 0; i < EV_COUNT; i++) begin
      if (dut_count[i] != m_count[i]) begin
        fail($sformatf(
             "%s: %s counted %0d, expected %0d", phase, ev_name[i], dut_count[i], m_count[i]));
      end
    end
    $display("%s: spectra %0d late %0d gap %0d timeout %0d resync %0d stray %0d full %0d", phase,
             m_count[EV_SPECTRA], m_count[EV_LATE], m_count[EV_GAP_FILL], m_count[EV_TIMEOUT_FILL],
             m_count[EV_RESYNC], m_count[EV_STRAY], m_count[EV_FULL]);
  endtask

  task automatic end_phase(string phase);
    settle();
    check_counts(phase);
  endtask

  task automatic set_watchdog(int period, int timeout);
    @(negedge clk);
    fe_cfg.period  <= 24'(period);
    fe_cfg.timeout <= 24'(timeout);
    wait_cycles(4);
  endtask

  // Counts of the reference since a phase began, from the rules alone
  task automatic expect_delta(string phase, longint timeouts_before, longint late_before,
                              longint stray_before, int timeouts, int late, int stray);
    if ((m_count[EV_TIMEOUT_FILL] - timeouts_before != timeouts) ||
        (m_count[EV_LATE] - late_before != late) || (m_count[EV_STRAY] - stray_before != stray)) begin
      fail($sformatf(
           "%s: reference made %0d timeout fills, %0d late, %0d stray, expected %0d, %0d, %0d",
           phase,
           m_count[EV_TIMEOUT_FILL] - timeouts_before,
           m_count[EV_LATE] - late_before,
           m_count[EV_STRAY] - stray_before,
           timeouts,
           late,
           stray
           ));
    end
  endtask

  task automatic do_reset(int len = 3);
    @(negedge clk);
    rst_n <= 1'b0;
    idle_inputs();
    wait_cycles(len);
    rst_n <= 1'b1;
  endtask

  // A random order of count packets from base, each moved by up to reach
  // places, with losses, duplicates and bad frames mixed in
  task automatic random_burst(longint unsigned base, int count, int reach, int loss_pct,
                              int dup_pct, int bad_pct, int gap);
    longint unsigned order[$];
    for (int i = 0; i < count; i++) order.push_back(seq_add(base, i));
    for (int i = 0; i < count; i++) begin
      int j;
      longint unsigned t;
      j = i + $urandom_range(reach);
      if (j >= count) j = count - 1;
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    foreach (order[i]) begin
      if ($urandom_range(99) < bad_pct) begin
        frame(order[i], 1'b0, $urandom_range(1));
        wait_cycles(gap);
      end
      if ($urandom_range(99) < loss_pct) continue;
      packet(order[i], gap + $urandom_range(8));
      if ($urandom_range(99) < dup_pct) packet(order[i], gap);
    end
  endtask

  // ==========================================================================
  // SEQUENCES
  // ==========================================================================
  longint unsigned e_now;
  int order_a[16] = '{1, 0, 3, 2, 7, 6, 5, 4, 9, 10, 11, 12, 13, 14, 15, 8};

  initial begin
    longint t0;
    longint timeouts_before;
    longint late_before;
    longint stray_before;
    errors = 0;
    cycle = 0;
    debug = $test$plusargs("DEBUG");
    next_tag = 1;
    cur_tag = 0;
    ready_pct = 100;
    stall_left = 0;
    spectra_seen = 0;
    foreach (dut_count[i]) begin
      dut_count[i] = 0;
      m_count[i]   = 0;
    end
    fe_cfg = '0;
    fe_cfg.gap_fill_max = 4'd8;
    fe_cfg.resync_run = 4'd2;
    plan = '0;
    plan.decim = 4'd1;
    plan.clus_w = 8'd4;
    plan_active = 1'b0;
    trig_pending = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    // IN ORDER, WATCHDOG OFF
    for (int i = 0; i < 24; i++) packet(1000 + i);
    end_phase("in order");

    // REORDER INSIDE THE WINDOW
    foreach (order_a[i]) packet(1024 + order_a[i]);
    end_phase("reorder inside window");

    // DUPLICATES
    packet(1040);
    packet(1042);
    packet(1042);
    packet(1041);
    packet(1041);
    packet(1043);
    packet(1040);
    end_phase("duplicates");

    // REORDER BEYOND THE WINDOW
    for (int i = 1; i <= 8; i++) packet(1044 + i);
    packet(1044);
    end_phase("reorder beyond window");

    // SLIDE WITH FILLS
    packet(1053 + 12);
    for (int i = 0; i < 7; i++) packet(1058 + i);
    packet(1066 + 2);
    packet(1066 + 1);
    packet(1066 + 3 + 7 + 8);
    end_phase("slide with fills");

    // LARGE JUMP AND RESYNCHRONIZATION BY COUNT
    packet(1_000_000);
    packet(1_000_001);
    packet(1_000_002);
    for (int i = 3; i < 10; i++) packet(1_000_000 + i);
    end_phase("large jump");

    // RESTART FROM 0
    packet(1_000_010);
    packet(0);
    packet(1);
    packet(2);
    for (int i = 3; i < 8; i++) packet(i);
    end_phase("restart from 0");

    // HELD PACKETS FLUSHED BY A RESYNCHRONIZATION
    packet(10);
    packet(12);
    packet(13);
    packet(500);
    packet(501);
    packet(502);
    packet(503);
    end_phase("flush at resync");

    // BAD FRAMES
    frame(504, 1'b0, 1'b1);
    wait_cycles(20);
    frame(504, 1'b0, 1'b0);
    wait_cycles(3);
    packet(504);
    frame(505, 1'b0, 1'b1);
    packet(505);
    end_phase("bad frames");

    // BACKPRESSURE
    ready_pct = 40;
    for (int i = 0; i < 30; i++) packet(506 + i, 60);
    ready_pct = 100;
    end_phase("backpressure");

    // PKT_FULL WITH THE OUTPUT STALLED
    stall_left = 800;
    for (int i = 0; i < 22; i++) packet(536 + i, 2);
    wait_cycles(800);
    packet(553);
    packet(552);
    for (int i = 554; i < 558; i++) packet(i);
    packet(559);
    packet(558);
    end_phase("slots full");

    // RANDOM ORDER, WATCHDOG OFF
    ready_pct = 80;
    random_burst(600, 200, 10, 4, 5, 5, 30);
    ready_pct = 100;
    end_phase("random, watchdog off");

    // RELEASES DRAINING WHILE PACKETS ARRIVE AT LINE RATE
    e_now = m_e;
    for (int i = 1; i < 8; i++) packet(seq_add(e_now, i), 0);
    packet(seq_add(e_now, 8), 0);
    for (int i = 9; i < 12; i++) packet(seq_add(e_now, i), 0);
    packet(seq_add(e_now, 12 + 15), 0);
    packet(seq_add(e_now, 12 + 14), 0);
    end_phase("line rate");

    // SHORT FILL RANGE, RESYNC_RUN OF 0 ACTS AS 1
    fe_cfg.gap_fill_max = 4'd3;
    fe_cfg.resync_run   = 4'd0;
    wait_cycles(4);
    e_now = m_e;
    packet(seq_add(e_now, 5));
    packet(seq_add(e_now, 11));
    packet(seq_add(e_now, 10));
    packet(seq_add(e_now, 40));
    packet(seq_add(e_now, 41));
    packet(seq_add(e_now, 42));
    random_burst(seq_add(e_now, 43), 100, 12, 5, 5, 5, 30);
    end_phase("short fill range");
    fe_cfg.gap_fill_max = 4'd8;
    fe_cfg.resync_run   = 4'd2;
    wait_cycles(4);

    // LOSS OF THE FIRST PACKETS AFTER RESET, RESET IN MID-TRAFFIC
    do_reset();
    packet(500);
    packet(497);
    packet(493);
    packet(502);
    packet(503);
    stall_left = 60;
    packet(504, 2);
    packet(506, 2);
    do_reset(2);
    frame(900, 1'b1);
    for (int i = 1; i < 6; i++) packet(900 + i);
    end_phase("reset in mid-traffic");

    // TIMED TRAFFIC WITH THE HOLD TIMEOUT
    set_watchdog(100, 150);
    do_reset();
    t0 = cycle + 50;
    for (int i = 0; i < 10; i++) packet_at(2000 + i, t0 + 100 * i);
    // single loss
    packet_at(2011, t0 + 1100);
    packet_at(2012, t0 + 1200);
    // adjacent losses
    packet_at(2015, t0 + 1500);
    packet_at(2016, t0 + 1600);
    // displaced by one period, held
    packet_at(2018, t0 + 1700);
    packet_at(2017, t0 + 1800);
    // displaced by two periods, lost and late
    packet_at(2020, t0 + 1900);
    packet_at(2021, t0 + 2000);
    packet_at(2019, t0 + 2100);
    // stale packets between live ones
    for (int i = 0; i < 6; i++) begin
      packet_at(2022 + i, t0 + 2200 + 100 * i);
      packet(100 + 3 * i, 2);
      packet(101 + 3 * i, 2);
      packet(102 + 3 * i, 2);
    end
    end_phase("hold timeout, stale packets");

    // OUTAGE TO THE FILL LIMIT, THEN A SOURCE RESTART
    wait_cycles(2000);
    check_counts("outage to the fill limit");
    trig_pending = 1'b1;
    wait_cycles(500);
    trig_pending = 1'b0;
    wait_cycles(300);
    settle();
    check_counts("trigger pending");
    packet(0);
    packet(1);
    packet(2);
    t0 = cycle + 50;
    for (int i = 3; i < 8; i++) packet_at(i, t0 + 100 * (i - 3));
    end_phase("restart after outage");

    // PLAN LIMIT ON FILLS IN A ROW
    fe_cfg.gap_fill_max = 4'd2;
    plan_active = 1'b1;
    wait_cycles(4000);
    plan_active = 1'b0;
    settle();
    check_counts("plan fill limit");
    t0 = cycle + 50;
    e_now = m_e;
    for (int i = 0; i < 8; i++) packet_at(seq_add(e_now, 2 + i), t0 + 100 * i);
    wait_cycles(1000);
    end_phase("resume after the limit");

    // SLOW SOURCE AND A SWAP UNDER THE HOLD TIMEOUT
    // Every packet that arrives as E is due at its arrival, so a source a
    // little slower than FE_PERIOD never times out. The swapped pair costs
    // one fill, and the packets after it arrive as E again.
    set_watchdog(100, 30);
    do_reset();
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    t0 = cycle + 50;
    for (int i = 0; i < 30; i++) packet_at(4000 + i, t0 + 104 * i);
    wait_cycles(20);
    if (m_count[EV_TIMEOUT_FILL] != timeouts_before) begin
      fail($sformatf(
           "slow source: %0d timeout fills in the reference",
           m_count[EV_TIMEOUT_FILL] - timeouts_before
           ));
    end
    packet_at(4031, t0 + 104 * 30);
    packet_at(4030, t0 + 104 * 31);
    for (int i = 32; i < 40; i++) packet_at(4000 + i, t0 + 104 * i);
    wait_cycles(20);
    if (m_count[EV_TIMEOUT_FILL] != timeouts_before + 1) begin
      fail($sformatf(
           "swap: %0d timeout fills in the reference, expected 1",
           m_count[EV_TIMEOUT_FILL] - timeouts_before
           ));
    end
    end_phase("slow source, swap");
    set_watchdog(100, 150);

    // PAUSE OF THE SOURCE, NUMBERING UNCHANGED
    // The source stops for twelve periods after 5009 and goes on with 5010.
    // The plan allows 12 fills in a row, and the deadlines of 5010 to 5020
    // pass in the pause, so eleven fills are made. The source's 5010 to 5020
    // are then late through the fill run, each restarts the deadline, and
    // 5021 on arrive as E with no further fill. 5009 again, twelve below E,
    // is a stray.
    fe_cfg.gap_fill_max = 4'd8;
    plan_active = 1'b1;
    do_reset();
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    t0 = cycle + 50;
    for (int i = 0; i < 10; i++) packet_at(5000 + i, t0 + 100 * i);
    packet_at(5009, t0 + 2160);
    for (int i = 10; i < 30; i++) packet_at(5000 + i, t0 + 1200 + 100 * i);
    wait_cycles(20);
    expect_delta("pause", timeouts_before, late_before, stray_before, 11, 11, 1);
    end_phase("pause, numbering unchanged");

    // EARLY PACKET SLIDE WITH FE_TIMEOUT BELOW FE_PERIOD
    // 6020 comes before 6010 and slides the window, so 6010 to 6012 are gap
    // fills, E is 6013 and M is 3. The source's 6010 to 6012 are late and
    // restart the deadline once each, so 6013 on arrive as E and no timeout
    // fill is made. 6019 arrives with 6020 held, so the chain to 6021 has two
    // intervals. The duplicate of 6018 comes in the first and the source's
    // 6020 in the second, and neither restarts, as both were sent as data.
    set_watchdog(100, 30);
    do_reset();
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    t0 = cycle + 50;
    for (int i = 0; i < 10; i++) packet_at(6000 + i, t0 + 100 * i);
    packet_at(6020, t0 + 950);
    for (int i = 10; i < 20; i++) packet_at(6000 + i, t0 + 100 * i);
    packet_at(6018, t0 + 1950);
    packet_at(6020, t0 + 2000);
    for (int i = 21; i < 30; i++) packet_at(6000 + i, t0 + 100 * i);
    wait_cycles(20);
    expect_delta("early slide", timeouts_before, late_before, stray_before, 0, 5, 0);

    // A STRAY AND A HELD DUPLICATE NEVER MOVE THE DEADLINE
    // 6030 is lost, a stray comes just before its deadline, and 6030 then
    // arrives after the deadline, so it was filled and is late. 6032 is
    // lost with 6033 held, and a duplicate of 6033 just before the deadline
    // does not save 6032 either.
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    packet_at(9000, t0 + 3020);
    packet_at(6030, t0 + 3060);
    packet_at(6031, t0 + 3100);
    packet_at(6033, t0 + 3150);
    packet_at(6033, t0 + 3220);
    packet_at(6032, t0 + 3250);
    for (int i = 34; i < 40; i++) packet_at(6000 + i, t0 + 100 * i);
    wait_cycles(20);
    expect_delta("stray, held duplicate", timeouts_before, late_before, stray_before, 2, 3, 1);
    end_phase("early slide, stray, held duplicate");

    // A STALE COPY RESTARTS ONCE
    // The source stops after 7009, so 7010 and 7011 are filled and M is 2.
    // 7010 comes then and restarts the deadline, leaving M at 1. A second
    // copy of it just before the new deadline is two below E and restarts
    // nothing, so 7012 is filled as well. 7011 is lost, and 7012 restarts
    // once more, so 7013 on arrive as E.
    do_reset();
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    t0 = cycle + 50;
    for (int i = 0; i < 10; i++) packet_at(7000 + i, t0 + 100 * i);
    packet_at(7010, t0 + 1150);
    packet_at(7010, t0 + 1270);
    packet_at(7012, t0 + 1350);
    for (int i = 13; i < 19; i++) packet_at(7000 + i, t0 + 100 * i + 150);
    wait_cycles(20);
    expect_delta("stale copy", timeouts_before, late_before, stray_before, 3, 3, 0);

    // A DUPLICATE OF A SENT NUMBER
    // 7019 is delayed past its deadline, and a copy of 7018, which was sent
    // as data, comes just before it. The copy restarts nothing, so 7019 is
    // filled at its deadline, and the delayed 7019 is late and restarts it.
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    packet_at(7018, t0 + 2070);
    packet_at(7019, t0 + 2100);
    for (int i = 20; i < 26; i++) packet_at(7000 + i, t0 + 100 * i + 150);
    wait_cycles(20);
    expect_delta("duplicate of a sent number", timeouts_before, late_before, stray_before, 1, 2,
                 0);

    // NO RESTART WHILE A CLUSTER WAITS TO FIRE
    // The source stops after 7025, so 7026 to 7028 are filled. The pending
    // input is high when the source's 7026 and 7027 come, so they restart
    // nothing and 7029 and 7030 are filled on time. 7028 is the first late
    // packet after the input falls and restarts the deadline, and so do 7029
    // and 7030, once each. 7031 on arrive as E.
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    trig_pending = 1'b1;
    packet_at(7026, t0 + 3000);
    packet_at(7027, t0 + 3100);
    wait_cycles(10);
    trig_pending = 1'b0;
    for (int i = 28; i < 36; i++) packet_at(7000 + i, t0 + 100 * i + 400);
    wait_cycles(20);
    expect_delta("pending", timeouts_before, late_before, stray_before, 5, 5, 0);
    end_phase("stale copy, sent duplicate, pending");

    // A SLIDE THAT SENDS FILL, DATA, FILL
    // 7111 is held when 7120 slides the window, so 7110 goes as a fill, 7111
    // as data and 7112 as a fill. E is 7113 and M is 1. A copy of 7110 before
    // the deadline is three below E and restarts nothing, so 7113 is filled
    // at the deadline and M is 2. The source's 7112 then restarts the
    // deadline in time to keep 7114, a copy of 7111 restarts nothing, and the
    // source's 7113 restarts once more, so 7114 on arrive as E.
    do_reset();
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    t0 = cycle + 50;
    for (int i = 0; i < 10; i++) packet_at(7100 + i, t0 + 100 * i);
    packet_at(7111, t0 + 930);
    packet_at(7120, t0 + 960);
    packet_at(7110, t0 + 1060);
    packet_at(7112, t0 + 1110);
    packet_at(7111, t0 + 1160);
    for (int i = 13; i < 30; i++) packet_at(7100 + i, t0 + 100 * i - 90);
    wait_cycles(20);
    expect_delta("fill, data, fill", timeouts_before, late_before, stray_before, 1, 5, 0);
    end_phase("slide of fill, data, fill");

    // A SLIDE OF FILLS ON A RUN OF TIMEOUT FILLS
    // 7210 is lost and filled at its deadline, so R and M are 1. 7219 then
    // slides the window past 7211, a gap fill, which leaves R at 1 and makes
    // M 2. The source's 7210 and 7211 come a period late and restart the
    // deadline in turn, so 7212 on arrive as E with no further fill.
    do_reset();
    timeouts_before = m_count[EV_TIMEOUT_FILL];
    late_before = m_count[EV_LATE];
    stray_before = m_count[EV_STRAY];
    t0 = cycle + 50;
    for (int i = 0; i < 10; i++) packet_at(7200 + i, t0 + 100 * i);
    packet_at(7219, t0 + 1050);
    for (int i = 10; i < 30; i++) packet_at(7200 + i, t0 + 100 * i + 100);
    wait_cycles(20);
    expect_delta("fills on a fill run", timeouts_before, late_before, stray_before, 1, 3, 0);
    end_phase("slide of fills on a fill run");
    plan_active = 1'b0;
    set_watchdog(100, 150);

    // RANDOM TIMED TRAFFIC
    do_reset();
    fe_cfg.gap_fill_max = 4'd8;
    ready_pct = 70;
    t0 = cycle + 50;
    begin
      longint unsigned order[$];
      for (int i = 0; i < 120; i++) order.push_back(3000 + i);
      for (int i = 0; i < 119; i += 1 + $urandom_range(5)) begin
        longint unsigned t;
        t = order[i];
        order[i] = order[i+1];
        order[i+1] = t;
      end
      foreach (order[i]) begin
        if ($urandom_range(99) < 6) continue;
        packet_at(order[i], t0 + 100 * i + $urandom_range(10));
      end
    end
    ready_pct = 100;
    end_phase("random timed");

    if (spectra_seen < 100) fail($sformatf("only %0d spectra seen", spectra_seen));
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
