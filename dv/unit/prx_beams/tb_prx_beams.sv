// Unit testbench of the four-beam packet front end against one single-beam front end per beam.
module tb_prx_beams;
  import igz_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int NCHAN = TEST_NCHAN;
  localparam int BEAMS = 4;
  localparam int CREDITS = 2;  // spectra of one beam that norm takes ahead
  localparam int ROUNDS = 90;  // rounds of one frame per beam in the mixed phase
  localparam int FULL_FRAMES = 20;  // beam 3 frames sent while its credit is held
  localparam int SLOTS = 16;
  localparam longint CYCLE_LIMIT = 2_000_000;
  localparam logic [31:0] DST_IP = 32'hC0A8_0A14;
  localparam logic [15:0] DST_PORT = 16'd17001;
  localparam int PERIOD = 150;
  localparam int TIMEOUT = 900;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    longint unsigned count;
    bit fill;
    bit resync;
    byte unsigned power[NCHAN];
  } spectrum_t;

  // ==========================================================================
  // DUT AND REFERENCES
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_tvalid = 1'b0;
  logic [63:0] frame_tdata = '0;
  logic [7:0] frame_tkeep = '0;
  logic frame_tlast = 1'b0;
  int frame_beam = -1;  // beam of the frame on the bus, -1 for an id out of range
  fe_cfg_t fe_cfg;
  plan_t plan;
  int period = PERIOD;
  int timeout = TIMEOUT;

  logic frame_tready;
  logic [BEAMS-1:0] beam_ready = '0;
  logic [BEAMS-1:0] trig_pending = '0;
  logic spec_valid;
  logic spec_ready = 1'b0;
  spec_t spec;
  fe_ev_t [BEAMS-1:0] fe_ev;
  pkt_ev_t pkt_ev;

  logic [BEAMS-1:0] ref_tready;
  logic [BEAMS-1:0] ref_valid;
  logic [BEAMS-1:0] ref_ready = '0;
  spec_t ref_spec[BEAMS];
  fe_ev_t ref_fe_ev[BEAMS];
  pkt_ev_t ref_pkt_ev[BEAMS];

  always #5 clk = ~clk;

  always_comb begin
    fe_cfg = '0;
    fe_cfg.gap_fill_max = 4'd8;
    fe_cfg.resync_run = 4'd2;
    fe_cfg.period = 24'(period);
    fe_cfg.timeout = 24'(timeout);
    fe_cfg.dst_ip = DST_IP;
    fe_cfg.dst_port = DST_PORT;
    plan = '0;
    plan.decim = 4'd1;
    plan.clus_w = 8'd4;
  end

  igz_prx #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_frame_tvalid(frame_tvalid),
      .o_frame_tready(frame_tready),
      .i_frame_tdata (frame_tdata),
      .i_frame_tkeep (frame_tkeep),
      .i_frame_tlast (frame_tlast),
      .i_frame_tuser (1'b0),
      .i_fe_cfg      (fe_cfg),
      .i_plan        (plan),
      .i_plan_active (1'b0),
      .i_trig_pending(trig_pending),
      .i_beam_ready  (beam_ready),
      .o_spec_valid  (spec_valid),
      .i_spec_ready  (spec_ready),
      .o_spec        (spec),
      .o_fe_ev       (fe_ev),
      .o_pkt_ev      (pkt_ev)
  );

  // Each reference sees only the frames of its beam, in the same cycles
  for (genvar b = 0; b < BEAMS; b++) begin : g_ref
    fe_ev_t [0:0] ev;

    igz_prx #(
        .NCHAN(NCHAN),
        .BEAMS(1)
    ) u_ref (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_frame_tvalid(frame_tvalid && (frame_beam == b)),
        .o_frame_tready(ref_tready[b]),
        .i_frame_tdata (frame_tdata),
        .i_frame_tkeep (frame_tkeep),
        .i_frame_tlast (frame_tlast),
        .i_frame_tuser (1'b0),
        .i_fe_cfg      (fe_cfg),
        .i_plan        (plan),
        .i_plan_active (1'b0),
        .i_trig_pending(trig_pending[b]),
        .i_beam_ready  (1'b1),
        .o_spec_valid  (ref_valid[b]),
        .i_spec_ready  (ref_ready[b]),
        .o_spec        (ref_spec[b]),
        .o_fe_ev       (ev),
        .o_pkt_ev      (ref_pkt_ev[b])
    );

    assign ref_fe_ev[b] = ev[0];
  end

  // ==========================================================================
  // FRAME BUILDER
  // ==========================================================================
  function automatic logic [15:0] header_sum(const ref bytes_t b);
    int unsigned sum = 0;
    for (int i = 14; i < 34; i += 2) sum += {b[i], b[i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  function automatic bytes_t build_frame(logic [63:0] seq, byte unsigned beam_id,
                                         ref byte unsigned power[NCHAN]);
    bytes_t b;
    int total_len = 44 + NCHAN;
    int udp_len = 24 + NCHAN;
    logic [15:0] csum;

    for (int i = 0; i < 12; i++) b.push_back(8'($urandom));
    b.push_back(8'h08);
    b.push_back(8'h00);
    b.push_back(8'h45);
    b.push_back(8'h00);
    b.push_back(8'(total_len >> 8));
    b.push_back(8'(total_len));
    repeat (4) b.push_back(8'h00);
    b.push_back(8'd64);
    b.push_back(8'd17);
    b.push_back(8'h00);
    b.push_back(8'h00);
    for (int i = 0; i < 4; i++) b.push_back(8'($urandom));
    for (int i = 3; i >= 0; i--) b.push_back(DST_IP[8*i+:8]);
    b.push_back(8'($urandom));
    b.push_back(8'($urandom));
    b.push_back(DST_PORT[15:8]);
    b.push_back(DST_PORT[7:0]);
    b.push_back(8'(udp_len >> 8));
    b.push_back(8'(udp_len));
    b.push_back(8'h00);
    b.push_back(8'h00);
    for (int i = 3; i >= 0; i--) b.push_back(PAYLOAD_MAGIC[8*i+:8]);
    b.push_back(PAYLOAD_VERSION);
    b.push_back(beam_id);
    b.push_back(8'(NCHAN >> 8));
    b.push_back(8'(NCHAN));
    for (int i = 7; i >= 0; i--) b.push_back(seq[8*i+:8]);
    for (int i = 0; i < NCHAN; i++) begin
      power[i] = 8'($urandom);
      b.push_back(power[i]);
    end
    csum  = ~header_sum(b);
    b[24] = csum[15:8];
    b[25] = csum[7:0];
    return b;
  endfunction

  // ==========================================================================
  // FRAME SOURCE
  // ==========================================================================
  int frames_sent[BEAMS];
  int out_of_range = 0;
  spectrum_t beam0_sent[$];  // every beam 0 frame is in order, so it leaves as sent

  int bad_payload = 0;  // frames with a bad magic as well as a beam id out of range

  task automatic send_frame(int beam, longint unsigned seq, int gap, bit bad_magic = 0);
    byte unsigned power[NCHAN];
    byte unsigned beam_id;
    bytes_t b;
    int beats;

    case ($urandom_range(3))
      0: beam_id = 8'(BEAMS);
      1: beam_id = 8'hFF;
      default: beam_id = 8'(BEAMS + $urandom_range(251));
    endcase
    if (beam >= 0) beam_id = 8'(beam);
    b = build_frame(64'(seq), beam_id, power);
    if (bad_magic) begin
      b[43] ^= 8'h01;
      bad_payload++;
    end
    if (beam == 0) begin
      spectrum_t s;
      s.count = seq & ((64'd1 << COUNT_W) - 1);
      s.fill = 1'b0;
      s.resync = 1'b0;
      s.power = power;
      beam0_sent.push_back(s);
    end
    if (beam < 0 && !bad_magic) out_of_range++;
    else frames_sent[beam]++;

    beats = (b.size() + 7) / 8;
    for (int k = 0; k < beats; k++) begin
      logic [63:0] data = '0;
      logic [7:0] keep = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * k + i < b.size()) begin
          data[8*i+:8] = b[8*k+i];
          keep[i] = 1'b1;
        end
      end
      frame_tvalid <= 1'b1;
      frame_tdata <= data;
      frame_tkeep <= keep;
      frame_tlast <= (k == beats - 1);
      frame_beam <= beam;
      @(posedge clk);
      if (!frame_tready && since_reset > 2) $fatal(1, "frame input not ready out of reset");
    end
    frame_tvalid <= 1'b0;
    frame_tlast <= 1'b0;
    frame_beam <= -1;
    repeat (gap) @(posedge clk);
  endtask

  // ==========================================================================
  // NORM MODEL
  // ==========================================================================
  // A credit returns a random time after norm takes the first pair of a
  // spectrum. A held beam shows no credit. The bench holds a beam only when
  // that beam has nothing to send, so no start is under way.
  int credit[BEAMS];
  longint credit_due[BEAMS][$];
  bit hold[BEAMS];
  bit pending_on = 1;  // pending triggers come and go, until the quiet end
  bit [BEAMS-1:0] pending_held = '0;  // a pending trigger kept up by the test
  longint cycle = 0;
  int since_reset = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        credit[b] = CREDITS;
        credit_due[b].delete();
      end
      beam_ready <= '0;
    end else begin
      for (int b = 0; b < BEAMS; b++) begin
        if (spec_valid && spec_ready && spec.first && (spec.beam == beam_t'(b))) begin
          credit[b]--;
          credit_due[b].push_back(cycle + 20 + $urandom_range(60));
        end
        if (!hold[b] && (credit_due[b].size() > 0) && (credit_due[b][0] <= cycle)) begin
          void'(credit_due[b].pop_front());
          credit[b]++;
        end
        beam_ready[b] <= (credit[b] > 0) && !hold[b];
      end
    end
    spec_ready <= ($urandom_range(99) < 85);
    // A pending trigger lifts the fill limit of its beam alone
    for (int b = 0; b < BEAMS; b++) begin
      if (pending_held[b]) trig_pending[b] <= 1'b1;
      else if (!pending_on) trig_pending[b] <= 1'b0;
      else if ($urandom_range(999) == 0) trig_pending[b] <= !trig_pending[b];
    end
    for (int b = 0; b < BEAMS; b++) ref_ready[b] <= !hold[b] && ($urandom_range(99) < 85);
  end

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================
  int errors = 0;
  spectrum_t dut_q[BEAMS][$];
  spectrum_t ref_q[BEAMS][$];
  spectrum_t dut_cur;
  spectrum_t ref_cur[BEAMS];
  bit dut_open = 0;
  int dut_beam = 0;
  int ref_ch[BEAMS];
  int matched[BEAMS];
  int after_reset[BEAMS];
  int fills[BEAMS];
  int beam0_checked = 0;
  int dut_ev[BEAMS][9];
  int ref_ev[BEAMS][9];
  int dut_pkt[12];
  int ref_pkt[12];
  int ref_full[BEAMS];
  int dut_ch = 0;
  longint unsigned last_count[BEAMS];

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit same(spectrum_t a, spectrum_t b);
    if (a.count != b.count || a.fill != b.fill || a.resync != b.resync) return 0;
    for (int i = 0; i < NCHAN; i++) if (a.power[i] != b.power[i]) return 0;
    return 1;
  endfunction

  function automatic string show(spectrum_t a);
    return $sformatf("count %0d fill %0d resync %0d power0 %0d", a.count, a.fill, a.resync,
                     a.power[0]);
  endfunction

  function automatic void compare(int b);
    while (dut_q[b].size() > 0 && ref_q[b].size() > 0) begin
      spectrum_t d = dut_q[b].pop_front();
      spectrum_t r = ref_q[b].pop_front();
      if (!same(d, r)) fail($sformatf("beam %0d: %s, the single-beam input gives %s", b, show(d),
                                      show(r)));
      matched[b]++;
      if (d.fill) fills[b]++;
      last_count[b] = d.count;
      // Beam 0 fills only while the source is quiet between phases
      if (b == 0 && !d.fill) begin
        if (d.resync) fail($sformatf("clean beam 0 gave %s", show(d)));
        else if (beam0_sent.size() == 0) fail("beam 0 sent more than it was given");
        else if (!same(d, beam0_sent.pop_front())) fail($sformatf("beam 0 out of order: %s", show(d)));
        else beam0_checked++;
      end
    end
  endfunction

  function automatic void count_fe(ref int counts[9], input fe_ev_t ev);
    logic [8:0] bits = ev;
    for (int i = 0; i < 9; i++) counts[i] += int'(bits[i]);
  endfunction

  function automatic void count_pkt(ref int counts[12], input pkt_ev_t ev);
    logic [11:0] bits = ev;
    for (int i = 0; i < 12; i++) counts[i] += int'(bits[i]);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Four-beam output: pairs, a spectrum whole, a start only with credit
      if (spec_valid && spec.first && !beam_ready[spec.beam]) begin
        fail($sformatf("beam %0d spectrum shown without credit", spec.beam));
      end
      if (spec_valid && spec_ready) begin
        if (spec.first) begin
          if (dut_open) fail("first pair inside a spectrum");
          dut_open = 1;
          dut_beam = int'(spec.beam);
          dut_ch = 0;
          dut_cur.count = spec.count;
          dut_cur.fill = spec.fill;
          dut_cur.resync = spec.resync;
        end else if (!dut_open) begin
          fail("pair outside a spectrum");
        end else if (int'(spec.beam) != dut_beam || spec.count != count_t'(dut_cur.count)) begin
          fail("beam or count changed inside a spectrum");
        end
        if (dut_ch < NCHAN) begin
          dut_cur.power[dut_ch] = spec.power;
          dut_cur.power[dut_ch+1] = spec.power_hi;
        end
        dut_ch += 2;
        if (spec.last) begin
          if (dut_ch != NCHAN) fail($sformatf("spectrum of %0d channels", dut_ch));
          dut_q[dut_beam].push_back(dut_cur);
          dut_open = 0;
          compare(dut_beam);
        end
      end

      // References: one channel per transfer
      for (int b = 0; b < BEAMS; b++) begin
        if (ref_valid[b] && ref_ready[b]) begin
          if (ref_spec[b].first) begin
            ref_ch[b] = 0;
            ref_cur[b].count = ref_spec[b].count;
            ref_cur[b].fill = ref_spec[b].fill;
            ref_cur[b].resync = ref_spec[b].resync;
          end
          ref_cur[b].power[ref_ch[b]] = ref_spec[b].power;
          ref_ch[b]++;
          if (ref_spec[b].last) begin
            ref_q[b].push_back(ref_cur[b]);
            compare(b);
          end
        end
        count_fe(dut_ev[b], fe_ev[b]);
        count_fe(ref_ev[b], ref_fe_ev[b]);
        count_pkt(ref_pkt, ref_pkt_ev[b]);
        ref_full[b] += int'(ref_pkt_ev[b].full);
      end
      count_pkt(dut_pkt, pkt_ev);
    end else begin
      // Spectra under way are lost to a reset in both
      dut_open = 0;
      for (int b = 0; b < BEAMS; b++) begin
        dut_q[b].delete();
        ref_q[b].delete();
      end
    end
  end

  // ==========================================================================
  // SEQUENCES
  // ==========================================================================
  longint unsigned next_seq[BEAMS];
  longint unsigned beam1_block[$];
  int beam2_step = 0;

  // Beam 1 reorders within the window, displacing numbers by up to three,
  // once its first packet has set the expected number
  function automatic longint unsigned beam1_seq();
    if (beam1_block.size() == 0) begin
      for (int i = 0; i < 4; i++) beam1_block.push_back(next_seq[1] + i);
      if (next_seq[1] > 64'd2000) beam1_block.shuffle();
      next_seq[1] += 4;
    end
    return beam1_block.pop_front();
  endfunction

  // Beam 2 runs through losses, slides, duplicates, a stray and a restart
  function automatic longint unsigned beam2_seq();
    longint unsigned seq;
    beam2_step++;
    case (beam2_step % 16)
      3: begin
        next_seq[2] += 1;  // one lost
        seq = next_seq[2]++;
      end
      6: seq = next_seq[2] - 1;  // duplicate
      8: begin
        next_seq[2] += 11;  // slide past the window
        seq = next_seq[2]++;
      end
      10: seq = next_seq[2] + 5000;  // stray
      13: begin
        if (beam2_step > 40 && beam2_step < 60) next_seq[2] = 64'h1234_0000 + beam2_step;  // restart
        seq = next_seq[2]++;
      end
      default: seq = next_seq[2]++;
    endcase
    return seq;
  endfunction

  // Beam 3 now and then sends a number nine places late, so the window slides
  // past it and it comes in as a stray
  longint unsigned beam3_late[$];
  int beam3_step = 0;

  function automatic longint unsigned beam3_seq();
    beam3_step++;
    if (beam3_late.size() > 0 && beam3_step % 11 == 4) return beam3_late.pop_front();
    if (beam3_step % 11 == 5) begin
      beam3_late.push_back(next_seq[3]);
      next_seq[3] += 1;
    end
    return next_seq[3]++;
  endfunction

  // ==========================================================================
  // TEST
  // ==========================================================================
  task automatic drain(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // The timed phases place frames so that none waits for the one before it
  bit check_on_time = 0;

  task automatic send_at(int beam, longint unsigned seq, longint at);
    while (cycle < at) @(posedge clk);
    if (check_on_time && (cycle != at)) begin
      fail($sformatf("beam %0d frame %0d sent %0d cycles late", beam, seq, cycle - at));
    end
    send_frame(beam, seq, 0);
  endtask

  typedef struct {
    longint at;
    int beam;
    longint unsigned seq;
    bit late;  // dropped as late, so left out of the beam 0 order check
  } timed_t;

  task automatic send_timed(ref timed_t plan_q[$]);
    timed_t item;
    plan_q.sort() with (item.at);
    foreach (plan_q[k]) begin
      // The pending trigger of beam 2 falls before the third number of its
      // source after the pause
      if (plan_q[k].beam == 2 && plan_q[k].seq == next_seq[2] + 8) pending_held[2] = 1'b0;
      send_at(plan_q[k].beam, plan_q[k].seq, plan_q[k].at);
      if (plan_q[k].beam == 0 && plan_q[k].late) void'(beam0_sent.pop_back());
      // and rises after its second packet, as the fill limit it lifts would
      // otherwise let the watchdog go on from where it stopped
      if (plan_q[k].beam == 2 && plan_q[k].seq == next_seq[2] + 1) pending_held[2] = 1'b1;
    end
  endtask

  // Late, gap-fill and timeout-fill events of each beam since a snapshot
  int snap[BEAMS][9];
  int first_snap[BEAMS][9];  // taken before the first timed phase

  task automatic expect_events(string phase, int beam, int late, int gap, int timeouts);
    int got_late = dut_ev[beam][5] - snap[beam][5];
    int got_gap = dut_ev[beam][4] - snap[beam][4];
    int got_timeouts = dut_ev[beam][3] - snap[beam][3];
    if ((got_late != late) || (got_gap != gap) || (got_timeouts != timeouts)) begin
      fail($sformatf("%s, beam %0d: late %0d, gap fills %0d, timeout fills %0d, expected %0d, %0d, %0d",
                     phase, beam, got_late, got_gap, got_timeouts, late, gap, timeouts));
    end
  endtask

  initial begin
    int order[$];
    for (int b = 0; b < BEAMS; b++) begin
      hold[b] = 0;
      next_seq[b] = 64'(1000 * (b + 1));
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Mixed phase: every round carries one frame of each beam in a random
    // order, and some rounds a frame whose beam id is out of range
    for (int round = 0; round < ROUNDS; round++) begin
      order = {0, 1, 2, 3};
      if (round % 3 == 1) order.push_back(-1);
      if (round % 10 == 7) order.push_back(-2);
      order.shuffle();
      foreach (order[i]) begin
        longint unsigned seq;
        case (order[i])
          0: seq = next_seq[0]++;
          1: seq = beam1_seq();
          2: seq = beam2_seq();
          3: seq = beam3_seq();
          default: seq = 64'($urandom);
        endcase
        // A payload fault is counted ahead of the beam id
        if (order[i] == -2) send_frame(-1, seq, 4 + $urandom_range(16), 1);
        else send_frame(order[i], seq, 4 + $urandom_range(16));
      end
    end
    drain(2000);
    $display("mixed phase: matched %0d %0d %0d %0d, fills %0d %0d %0d %0d", matched[0],
             matched[1], matched[2], matched[3], fills[0], fills[1], fills[2], fills[3]);

    // Slots full in beam 3: no hold timeout, beam 3 drained, then its credit
    // held while more frames arrive than it has slots; beam 0 goes on. Every
    // source continues after the fills made while it was quiet.
    period = 0;
    drain(500);
    for (int b = 0; b < BEAMS; b++) next_seq[b] = last_count[b] + 1;
    if (beam0_sent.size() != 0) fail($sformatf("%0d beam 0 spectra missing", beam0_sent.size()));
    hold[3] = 1;
    for (int i = 0; i < FULL_FRAMES; i++) begin
      send_frame(3, next_seq[3]++, 6);
      send_frame(0, next_seq[0]++, 6);
    end
    drain(200);
    if (dut_ev[3][0] != ref_full[3]) fail("beam 3 slot drops differ while held");
    hold[3] = 0;
    drain(3000);
    $display("slots full: beam 3 slot drops %0d, full %0d", dut_ev[3][0], dut_pkt[1]);
    if (dut_ev[3][0] != FULL_FRAMES - SLOTS) begin
      fail($sformatf("beam 3 dropped %0d frames for want of a slot, not %0d", dut_ev[3][0],
                     FULL_FRAMES - SLOTS));
    end

    // Hold timeout back on, then a quiet end: every beam fills up to its limit
    period = PERIOD;
    for (int round = 0; round < 8; round++) begin
      for (int b = 0; b < BEAMS; b++) send_frame(b, next_seq[b]++, 10);
    end

    // Reset in the middle of a beam 0 frame, while spectra of every beam are
    // on their way out. The next packets of each beam set its expected number.
    fork
      send_frame(0, next_seq[0]++, 10);
      begin
        repeat (7) @(posedge clk);
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    beam0_sent.delete();
    after_reset = matched;
    drain(20);
    for (int round = 0; round < 8; round++) begin
      for (int b = 0; b < BEAMS; b++) send_frame(b, next_seq[b]++, 10);
    end
    pending_on = 0;
    drain(6000);
    for (int b = 0; b < BEAMS; b++) begin
      if (matched[b] < after_reset[b] + 8) begin
        fail($sformatf("beam %0d: %0d spectra after the reset", b, matched[b] - after_reset[b]));
      end
    end

    // LATE PACKETS RESTART THE DEADLINE OF THEIR OWN BEAM
    // FE_TIMEOUT is set below FE_PERIOD and every beam sends one packet per
    // period, each at its own phase. Beam 1 pauses for twelve periods with
    // numbering unchanged while a pending trigger lifts its fill limit, so
    // the deadlines of twelve numbers pass and they are filled. Its source's
    // twelve numbers are then late through the fill run and restart the
    // deadline, and no further fill is made. Beam 2 gets one packet twenty
    // ahead just before number ten, which slides the window by three gap
    // fills and sets M to 3. Its source's next three numbers are then late
    // and restart the deadline once each, so no timeout fill is made, and its
    // own copy of the early number is late too. Beams 0 and 3 stay in step
    // and see no late packet and no fill.
    period = PERIOD;
    timeout = 60;
    drain(20);
    if (beam0_sent.size() != 0) fail($sformatf("%0d beam 0 spectra missing", beam0_sent.size()));
    for (int b = 0; b < BEAMS; b++) next_seq[b] = last_count[b] + 1;
    snap = dut_ev;
    first_snap = snap;
    begin
      timed_t plan_q[$];
      timed_t item;
      longint t0;
      longint at;
      t0 = cycle + 100;
      for (int i = 0; i < 40; i++) begin
        for (int b = 0; b < BEAMS; b++) begin
          at = t0 + longint'(PERIOD) * i + 35 * b;
          if (b == 1 && i >= 10) at += 12 * PERIOD;
          if (b == 1 && i >= 28) continue;
          if (b == 2 && i == 10) plan_q.push_back('{at - 100, 2, next_seq[2] + 20, 0});
          plan_q.push_back('{at, b, next_seq[b] + longint'(i), 0});
        end
      end
      plan_q.sort() with (item.at);
      foreach (plan_q[k]) begin
        // A pending trigger lifts the fill limit of beam 1 from its second
        // packet until its source resumes
        if (plan_q[k].beam == 1 && plan_q[k].seq == next_seq[1] + 10) pending_held[1] = 1'b0;
        send_at(plan_q[k].beam, plan_q[k].seq, plan_q[k].at);
        if (plan_q[k].beam == 1 && plan_q[k].seq == next_seq[1] + 1) pending_held[1] = 1'b1;
      end
      drain(60);
    end
    expect_events("late restart", 0, 0, 0, 0);
    expect_events("late restart", 1, 12, 0, 12);
    expect_events("late restart", 2, 4, 3, 0);
    expect_events("late restart", 3, 0, 0, 0);
    for (int b = 0; b < BEAMS; b++) next_seq[b] += 40;
    timeout = TIMEOUT;
    drain(6000);

    // ONE RESTART PER FILLED NUMBER, NONE WHILE A CLUSTER WAITS TO FIRE
    // Each beam follows one rule of its own, at the same time as the others,
    // with FE_TIMEOUT below FE_PERIOD and number n + k of a beam due in
    // period k at the beam's phase.
    // Beam 0 pauses after n + 9, so n + 10 and n + 11 are filled and M is 2.
    // Its source resumes with n + 10, which restarts the deadline and leaves
    // M at 1, and a second copy of n + 10 just before the new deadline is
    // two below E and restarts nothing, so n + 12 is filled too. n + 11 is
    // lost, n + 12 restarts, and n + 13 on arrive as E.
    // Beam 1 delays n + 10 past its deadline and sends a copy of n + 9, which
    // was sent as data, just before that deadline. The copy restarts nothing,
    // so n + 10 is filled on time, and the delayed n + 10 restarts the
    // deadline.
    // Beams 2 and 3 pause after n + 5, so n + 6 to n + 8 are filled, and their
    // sources resume with n + 6 two periods behind. Beam 2 has its pending
    // trigger high until just before its source's n + 8. Its n + 6 and n + 7
    // restart nothing and n + 9 and n + 10 are filled. Its n + 8 is the first
    // late packet after the trigger falls and restarts, and so do n + 9 and
    // n + 10. Beam 3 has no pending trigger, so its n + 6 to n + 8 restart the
    // deadline once each and no further fill is made.
    period = PERIOD;
    timeout = 60;
    drain(20);
    if (beam0_sent.size() != 0) fail($sformatf("%0d beam 0 spectra missing", beam0_sent.size()));
    for (int b = 0; b < BEAMS; b++) next_seq[b] = last_count[b] + 1;
    snap = dut_ev;
    begin
      timed_t plan_q[$];
      longint t0;
      longint base[BEAMS];
      t0 = cycle + 100;
      for (int b = 0; b < BEAMS; b++) base[b] = t0 + 35 * b;
      for (int k = 0; k < 20; k++) begin
        // beam 0
        if (k < 10) plan_q.push_back('{base[0] + longint'(PERIOD) * k, 0, next_seq[0] + k, 0});
        else if (k != 11) plan_q.push_back('{base[0] + longint'(PERIOD) * (k + 1) + 90, 0,
                                             next_seq[0] + k, k <= 12});
        // beam 1
        if (k != 10) plan_q.push_back('{base[1] + longint'(PERIOD) * k, 1, next_seq[1] + k, 0});
        // beams 2 and 3
        for (int b = 2; b < BEAMS; b++) begin
          if (k < 6) plan_q.push_back('{base[b] + longint'(PERIOD) * k, b, next_seq[b] + k, 0});
          else if (k < 18) plan_q.push_back('{base[b] + longint'(PERIOD) * (k + 2) + 100, b,
                                              next_seq[b] + k, 0});
        end
      end
      // the last of beam 1 keeps its deadline past the end of the phase
      plan_q.push_back('{base[1] + longint'(PERIOD) * 20, 1, next_seq[1] + 20, 0});
      plan_q.push_back('{base[0] + longint'(PERIOD) * 12 + 130, 0, next_seq[0] + 10, 1});
      plan_q.push_back('{base[1] + longint'(PERIOD) * 10 + 50, 1, next_seq[1] + 9, 0});
      plan_q.push_back('{base[1] + longint'(PERIOD) * 10 + 90, 1, next_seq[1] + 10, 0});
      check_on_time = 1;
      send_timed(plan_q);
      check_on_time = 0;
      drain(60);
    end
    expect_events("one restart per number", 0, 3, 0, 3);
    expect_events("one restart per number", 1, 2, 0, 1);
    expect_events("one restart per number", 2, 5, 0, 5);
    expect_events("one restart per number", 3, 3, 0, 3);
    for (int b = 0; b < BEAMS; b++) next_seq[b] += 21;
    timeout = TIMEOUT;
    drain(6000);

    // THE FILLS OF A SLIDE IN M
    // Beam 1 gets n + 11 early and then n + 20, which slides the window so
    // that n + 10 goes as a fill, n + 11 as data and n + 12 as a fill. M is 1,
    // so a copy of n + 10 before the deadline restarts nothing and n + 13 is
    // filled at it, which makes M 2. Its source then sends n + 12, which
    // restarts the deadline, a copy of n + 11, which does not, and n + 13,
    // which restarts it again, so n + 14 on arrive as E.
    // Beam 3 loses n + 10, which is filled at its deadline (R and M 1), and
    // then gets n + 19, which slides the window past n + 11 as a gap fill and
    // makes M 2 with R still 1. Its source resumes with n + 10 and n + 11
    // behind, which restart the deadline in turn, so n + 12 on arrive as E.
    // Beams 0 and 2 stay in step. Every beam's last packet comes late enough
    // that no deadline passes before the counts are read.
    period = PERIOD;
    timeout = 60;
    drain(20);
    if (beam0_sent.size() != 0) fail($sformatf("%0d beam 0 spectra missing", beam0_sent.size()));
    for (int b = 0; b < BEAMS; b++) next_seq[b] = last_count[b] + 1;
    snap = dut_ev;
    begin
      timed_t plan_q[$];
      longint t0;
      longint base[BEAMS];
      t0 = cycle + 100;
      for (int b = 0; b < BEAMS; b++) base[b] = t0 + 35 * b;
      for (int k = 0; k < 26; k++) begin
        plan_q.push_back('{base[0] + longint'(PERIOD) * k, 0, next_seq[0] + k, 0});
        if (k < 25) plan_q.push_back('{base[2] + longint'(PERIOD) * k, 2, next_seq[2] + k, 0});
        // beam 1, 100 cycles early from n + 13
        if (k < 10) plan_q.push_back('{base[1] + longint'(PERIOD) * k, 1, next_seq[1] + k, 0});
        else if (k >= 13) plan_q.push_back('{base[1] + longint'(PERIOD) * k - 100, 1,
                                             next_seq[1] + k, 0});
        // beam 3, 165 cycles behind from n + 10
        if (k < 10) plan_q.push_back('{base[3] + longint'(PERIOD) * k, 3, next_seq[3] + k, 0});
        else if (k < 24) plan_q.push_back('{base[3] + longint'(PERIOD) * k + 165, 3,
                                             next_seq[3] + k, 0});
      end
      plan_q.push_back('{base[1] + 1400, 1, next_seq[1] + 11, 0});
      plan_q.push_back('{base[1] + 1450, 1, next_seq[1] + 20, 0});
      plan_q.push_back('{base[1] + 1600, 1, next_seq[1] + 10, 0});
      plan_q.push_back('{base[1] + 1700, 1, next_seq[1] + 12, 0});
      plan_q.push_back('{base[1] + 1720, 1, next_seq[1] + 11, 0});
      plan_q.push_back('{base[3] + 1600, 3, next_seq[3] + 19, 0});
      check_on_time = 1;
      send_timed(plan_q);
      check_on_time = 0;
      drain(60);
    end
    expect_events("fills of a slide", 0, 0, 0, 0);
    expect_events("fills of a slide", 1, 5, 2, 1);
    expect_events("fills of a slide", 2, 0, 0, 0);
    expect_events("fills of a slide", 3, 3, 1, 1);
    for (int b = 0; b < BEAMS; b++) next_seq[b] += 26;
    timeout = TIMEOUT;
    drain(6000);

    // RESULTS
    for (int b = 0; b < BEAMS; b++) begin
      if (dut_q[b].size() != 0 || ref_q[b].size() != 0) begin
        fail($sformatf("beam %0d: %0d spectra left over, %0d in the single-beam input", b,
                       dut_q[b].size(), ref_q[b].size()));
      end
      for (int i = 1; i < 9; i++) begin
        if (dut_ev[b][i] != ref_ev[b][i]) begin
          fail($sformatf("beam %0d: event %0d counted %0d, single-beam input %0d", b, i,
                         dut_ev[b][i], ref_ev[b][i]));
        end
      end
      // slot_drop is bit 0, counted by the single-beam input as full
      if (dut_ev[b][0] != ref_full[b]) begin
        fail($sformatf("beam %0d: %0d slot drops, single-beam input %0d", b, dut_ev[b][0],
                       ref_full[b]));
      end
      if (dut_ev[b][0] != 0 && b != 3) fail($sformatf("beam %0d dropped for want of a slot", b));
    end
    if (beam0_sent.size() != 0) fail($sformatf("%0d beam 0 spectra missing", beam0_sent.size()));
    // pkt_ev bits from the lowest: beam_id, full, payload, length, dst, proto,
    // ip_csum, fragment, ip_hdr, ethertype, mac_err, frames
    if (dut_pkt[0] != out_of_range) fail($sformatf("%0d beam id drops, %0d sent", dut_pkt[0],
                                                   out_of_range));
    if (ref_pkt[0] != 0) fail("a single-beam input counted a beam id");
    if (dut_pkt[11] != ref_pkt[11] + out_of_range + bad_payload) fail("frame counts differ");
    if (dut_pkt[2] != ref_pkt[2] + bad_payload) fail("payload drops differ");
    for (int i = 1; i < 11; i++) begin
      if (i != 2 && dut_pkt[i] != ref_pkt[i]) fail($sformatf("packet event %0d: %0d, single-beam %0d", i,
                                                   dut_pkt[i], ref_pkt[i]));
    end
    if (dut_pkt[1] != dut_ev[3][0]) fail("full and slot drops differ");
    for (int b = 0; b < BEAMS; b++) begin
      $display("beam %0d: %0d spectra matched, %0d fills, events spectra %0d late %0d gap %0d timeout %0d resync %0d stray %0d slot_drop %0d",
               b, matched[b], fills[b], dut_ev[b][8], dut_ev[b][5], dut_ev[b][4], dut_ev[b][3],
               dut_ev[b][2], dut_ev[b][1], dut_ev[b][0]);
    end
    $display("beam 0 checked against its frames: %0d; beam id out of range: %0d, with a bad magic: %0d",
             beam0_checked, out_of_range, bad_payload);
    if (matched[1] < ROUNDS || fills[2] == 0 || dut_ev[2][2] == 0 || dut_ev[2][1] == 0 ||
        dut_ev[2][5] == 0 || first_snap[1][5] != 0 || dut_ev[3][4] == 0 || dut_ev[3][1] == 0) begin
      fail("the sequences did not reach every case");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
