// Unit testbench of the packet parser against a byte-level reading of the frame rules.
module tb_prx_parse;
  import igz_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  parameter int unsigned NCHAN = TEST_NCHAN;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SLOT_WORDS = NCHAN / 8;
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_WORDS);
  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int DONE_DELAY = 4;  // cycles from the last beat taken to o_done
  localparam int RANDOM_FRAMES = 600;
  localparam logic [31:0] DST_IP = 32'hC0A8_0A14;
  localparam logic [15:0] DST_PORT = 16'd17001;
  localparam int FRAME_BYTES = 58 + NCHAN;

  typedef enum int {
    CAUSE_OK,
    CAUSE_MAC_ERR,
    CAUSE_LENGTH,
    CAUSE_ETHERTYPE,
    CAUSE_IP_HDR,
    CAUSE_FRAGMENT,
    CAUSE_IP_CSUM,
    CAUSE_PROTO,
    CAUSE_DST,
    CAUSE_PAYLOAD
  } cause_t;
  localparam int CAUSES = 10;

  // Faults the frame builder can put into a frame
  typedef enum int {
    FAULT_MAC_ERR,
    FAULT_RUNT,
    FAULT_LONG,
    FAULT_ETHERTYPE,
    FAULT_IHL,
    FAULT_VERSION,
    FAULT_MF,
    FAULT_OFFSET,
    FAULT_CSUM,
    FAULT_PROTO,
    FAULT_DST_IP,
    FAULT_DST_PORT,
    FAULT_TOTAL_LEN,
    FAULT_UDP_LEN,
    FAULT_TRUNCATED,
    FAULT_MAGIC,
    FAULT_PAYLOAD_VERSION,
    FAULT_CHAN_COUNT,
    FAULT_DF,  // allowed
    FAULT_PADDING  // allowed
  } fault_t;
  localparam int FAULTS = 20;

  typedef bit [FAULTS-1:0] fault_set_t;
  typedef byte unsigned bytes_t[$];

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      frame_tvalid = 1'b0;
  logic                      frame_tready;
  logic    [           63:0] frame_tdata = '0;
  logic    [            7:0] frame_tkeep = '0;
  logic                      frame_tlast = 1'b0;
  logic                      frame_tuser = 1'b0;
  fe_cfg_t                   fe_cfg;
  logic                      free_valid = 1'b0;
  logic    [     SLOT_W-1:0] free_slot = '0;
  logic                      claim;
  logic                      wr_valid;
  logic    [SLOT_WORD_W-1:0] wr_word;
  logic    [           63:0] wr_data;
  logic                      done;
  logic                      done_ok;
  logic                      done_claimed;
  count_t                    done_seq;
  pkt_ev_t                   ev;

  always #5 clk = ~clk;

  always_comb begin
    fe_cfg = '0;
    fe_cfg.gap_fill_max = 4'd8;
    fe_cfg.resync_run = 4'd1;
    fe_cfg.dst_ip = DST_IP;
    fe_cfg.dst_port = DST_PORT;
  end

  igz_prx_parse #(
      .NCHAN(NCHAN),
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_frame_tvalid(frame_tvalid),
      .o_frame_tready(frame_tready),
      .i_frame_tdata (frame_tdata),
      .i_frame_tkeep (frame_tkeep),
      .i_frame_tlast (frame_tlast),
      .i_frame_tuser (frame_tuser),
      .i_fe_cfg      (fe_cfg),
      .i_free_valid  (free_valid),
      .i_free_slot   (free_slot),
      .o_claim       (claim),
      .o_wr_valid    (wr_valid),
      .o_wr_word     (wr_word),
      .o_wr_data     (wr_data),
      .o_done        (done),
      .o_done_ok     (done_ok),
      .o_done_claimed(done_claimed),
      .o_done_seq    (done_seq),
      .o_ev          (ev)
  );

  // ==========================================================================
  // REFERENCE
  // ==========================================================================
  function automatic int field16(const ref bytes_t b, input int at);
    return {b[at], b[at+1]};
  endfunction

  function automatic logic [15:0] header_sum(const ref bytes_t b);
    int unsigned sum = 0;
    for (int i = 14; i < 34; i += 2) sum += field16(b, i);
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  // Cause of a frame from its bytes, its length and the MAC error bit
  function automatic cause_t classify(const ref bytes_t b, input int length, input bit mac_err);
    int total_len;
    if (mac_err) return CAUSE_MAC_ERR;
    if (length < 58 || length > 1518) return CAUSE_LENGTH;
    if (field16(b, 12) != 16'h0800) return CAUSE_ETHERTYPE;
    if (b[14] != 8'h45) return CAUSE_IP_HDR;
    if ((field16(b, 20) & 16'h3FFF) != 0) return CAUSE_FRAGMENT;
    if (header_sum(b) != 16'hFFFF) return CAUSE_IP_CSUM;
    if (b[23] != 8'd17) return CAUSE_PROTO;
    if ({b[30], b[31], b[32], b[33]} != DST_IP || field16(b, 36) != DST_PORT) return CAUSE_DST;
    total_len = field16(b, 16);
    if (total_len != 44 + NCHAN || field16(b, 38) != 24 + NCHAN || length < 14 + total_len) begin
      return CAUSE_LENGTH;
    end
    if ({b[42], b[43], b[44], b[45]} != PAYLOAD_MAGIC || b[46] != PAYLOAD_VERSION || field16(
            b, 48
        ) != NCHAN) begin
      return CAUSE_PAYLOAD;
    end
    return CAUSE_OK;
  endfunction

  // A slot is claimed by a frame with a beat after the sequence number whose
  // header fields, the checksum aside, all pass.
  function automatic bit claimable(const ref bytes_t b);
    if (b.size() < 9 * 8) return 0;
    return field16(
        b, 12
    ) == 16'h0800 && b[14] == 8'h45 && (field16(
        b, 20
    ) & 16'h3FFF) == 0 && b[23] == 8'd17 && {b[30], b[31], b[32], b[33]} == DST_IP && field16(
        b, 36
    ) == DST_PORT && field16(
        b, 16
    ) == 44 + NCHAN && field16(
        b, 38
    ) == 24 + NCHAN && {b[42], b[43], b[44], b[45]} == PAYLOAD_MAGIC && b[46] == PAYLOAD_VERSION &&
        field16(
        b, 48
    ) == NCHAN;
  endfunction

  function automatic pkt_ev_t cause_event(cause_t cause);
    pkt_ev_t event_bits = '0;
    event_bits.frames = 1'b1;
    case (cause)
      CAUSE_MAC_ERR:   event_bits.mac_err = 1'b1;
      CAUSE_LENGTH:    event_bits.length = 1'b1;
      CAUSE_ETHERTYPE: event_bits.ethertype = 1'b1;
      CAUSE_IP_HDR:    event_bits.ip_hdr = 1'b1;
      CAUSE_FRAGMENT:  event_bits.fragment = 1'b1;
      CAUSE_IP_CSUM:   event_bits.ip_csum = 1'b1;
      CAUSE_PROTO:     event_bits.proto = 1'b1;
      CAUSE_DST:       event_bits.dst = 1'b1;
      CAUSE_PAYLOAD:   event_bits.payload = 1'b1;
      default:         ;
    endcase
    return event_bits;
  endfunction

  // ==========================================================================
  // FRAME BUILDER
  // ==========================================================================
  function automatic bytes_t build_frame(logic [63:0] seq, fault_set_t faults);
    bytes_t b;
    int total_len = 44 + NCHAN;
    int udp_len = 24 + NCHAN;
    logic [15:0] frag = 16'h0000;
    logic [15:0] csum;

    for (int i = 0; i < 12; i++) b.push_back(8'($urandom));
    b.push_back(8'h08);
    b.push_back(8'h00);
    b.push_back(8'h45);
    b.push_back(8'($urandom));
    b.push_back(8'(total_len >> 8));
    b.push_back(8'(total_len));
    b.push_back(8'($urandom));
    b.push_back(8'($urandom));
    b.push_back(8'h00);
    b.push_back(8'h00);
    b.push_back(8'($urandom));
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
    b.push_back(8'($urandom));
    b.push_back(8'($urandom));
    for (int i = 3; i >= 0; i--) b.push_back(PAYLOAD_MAGIC[8*i+:8]);
    b.push_back(PAYLOAD_VERSION);
    b.push_back(8'($urandom));
    b.push_back(8'(NCHAN >> 8));
    b.push_back(8'(NCHAN));
    for (int i = 7; i >= 0; i--) b.push_back(seq[8*i+:8]);
    for (int i = 0; i < NCHAN; i++) b.push_back(8'($urandom));

    // Header faults, before the checksum is formed
    if (faults[FAULT_ETHERTYPE]) b[13] = 8'hDD;
    if (faults[FAULT_IHL]) b[14] = 8'h46;
    if (faults[FAULT_VERSION]) b[14] = 8'h65;
    if (faults[FAULT_DF]) frag[14] = 1'b1;
    if (faults[FAULT_MF]) frag[13] = 1'b1;
    if (faults[FAULT_OFFSET]) frag[12:0] = 13'(1 + $urandom_range(8190));
    b[20] = frag[15:8];
    b[21] = frag[7:0];
    if (faults[FAULT_PROTO]) b[23] = 8'd6;
    if (faults[FAULT_DST_IP]) b[30+$urandom_range(3)] ^= 8'(1 << $urandom_range(7));
    if (faults[FAULT_DST_PORT]) b[36+$urandom_range(1)] ^= 8'(1 << $urandom_range(7));
    if (faults[FAULT_TOTAL_LEN]) b[17] ^= 8'h04;
    if (faults[FAULT_UDP_LEN]) b[39] ^= 8'h10;
    if (faults[FAULT_MAGIC]) b[42+$urandom_range(3)] ^= 8'(1 << $urandom_range(7));
    if (faults[FAULT_PAYLOAD_VERSION]) b[46] = 8'd2;
    if (faults[FAULT_CHAN_COUNT]) b[49] ^= 8'h08;

    csum  = ~header_sum(b);
    b[24] = csum[15:8];
    b[25] = csum[7:0];
    if (faults[FAULT_CSUM]) b[24+$urandom_range(1)] ^= 8'(1 << $urandom_range(7));

    // Length faults
    if (faults[FAULT_PADDING]) repeat (1 + $urandom_range(11)) b.push_back(8'($urandom));
    if (faults[FAULT_TRUNCATED]) begin
      int keep = 58 + $urandom_range(NCHAN - 1);
      while (b.size() > keep) void'(b.pop_back());
    end
    if (faults[FAULT_RUNT]) begin
      int keep = 1 + $urandom_range(56);
      while (b.size() > keep) void'(b.pop_back());
    end
    if (faults[FAULT_LONG]) begin
      int length = 1519 + $urandom_range(40);
      while (b.size() < length) b.push_back(8'($urandom));
    end
    return b;
  endfunction

  // ==========================================================================
  // MONITOR AND SCOREBOARD
  // ==========================================================================
  class frame_rec;
    bytes_t data;  // every tdata byte of the beats taken
    int     length;
    bit     mac_err;
    bit     finished;
    int     last_cycle;
    bit     free_all                                                   = 1;
    bit     free_none                                                  = 1;
    int     claims;
    int     writes                                       [SLOT_WORDS];
  endclass

  int cycle = 0;
  int errors = 0;
  int frames_done = 0;
  int frames_ok = 0;
  int frames_claimed = 0;
  int words_checked = 0;
  int back_to_back = 0;
  int resets = 0;
  int cut_frames = 0;
  int cause_seen[CAUSES];
  bit rst_sampled = 1'b0;
  bit tready_prev = 1'b0;
  int last_beat_cycle = -10;
  frame_rec pending[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check_done(frame_rec f);
    cause_t cause = classify(f.data, f.length, f.mac_err);
    pkt_ev_t want_ev = cause_event(cause);
    bit can_claim = claimable(f.data);
    int beats = f.data.size() / 8;
    logic [47:0] want_seq;

    cause_seen[cause]++;
    frames_done++;
    if (!f.finished) fail("done before the last beat of its frame");
    if (cycle != f.last_cycle + DONE_DELAY) begin
      fail($sformatf("done %0d cycles after the last beat", cycle - f.last_cycle));
    end
    if (done_ok !== (cause == CAUSE_OK)) begin
      fail($sformatf(
           "frame of %0d bytes: ok %0b, expected cause %s", f.length, done_ok, cause.name()));
    end
    if (ev !== want_ev) begin
      fail($sformatf("events %b, expected %b (%s)", ev, want_ev, cause.name()));
    end
    if (f.length >= 58) begin
      for (int i = 0; i < 6; i++) want_seq[8*(5-i)+:8] = f.data[52+i];
      if (done_seq !== want_seq) fail($sformatf("sequence %h, expected %h", done_seq, want_seq));
    end

    // Claim
    if (f.claims > 1) fail($sformatf("%0d claims for one frame", f.claims));
    if (done_claimed !== (f.claims == 1)) fail("claimed flag differs from the claims seen");
    if (!can_claim && f.claims != 0) fail("claim by a frame that fails a header field");
    if (can_claim && f.free_all && f.claims != 1) fail("no claim with a slot on offer");
    if (f.free_none && f.claims != 0) fail("claim with no slot on offer");
    if (f.claims == 1) frames_claimed++;
    if (cause == CAUSE_OK) frames_ok++;

    // Realigned words, each word the frame reaches written once
    for (int k = 0; k < SLOT_WORDS; k++) begin
      int want = (f.claims == 1 && beats >= 9 + k) ? 1 : 0;
      if (f.writes[k] != want) begin
        fail($sformatf("word %0d written %0d times, expected %0d", k, f.writes[k], want));
      end
    end
  endfunction

  function automatic void check_write(frame_rec f);
    int k = int'(wr_word);
    logic [63:0] want;
    if (k >= SLOT_WORDS) begin
      fail($sformatf("write to word %0d", k));
      return;
    end
    for (int i = 0; i < 8; i++) want[8*i+:8] = f.data[58+8*k+i];
    if (wr_data !== want) fail($sformatf("word %0d is %h, expected %h", k, wr_data, want));
    f.writes[k]++;
    words_checked++;
  endfunction

  always @(posedge clk) begin
    // tready follows the reset sampled at the previous edge
    if (cycle > 0 && frame_tready !== rst_sampled) begin
      fail($sformatf("tready %b after an edge with reset %b", frame_tready, !rst_sampled));
    end
    rst_sampled = rst_n;

    if (!rst_n) begin
      if (pending.size() != 0 && !pending[$].finished) cut_frames++;
      pending.delete();
    end else begin
      foreach (pending[i]) begin
        pending[i].free_all &= free_valid;
        pending[i].free_none &= !free_valid;
      end

      if (claim) begin
        if (pending.size() == 0) fail("claim with no frame");
        else pending[0].claims++;
      end
      if (wr_valid) begin
        if (pending.size() == 0) fail("write with no frame");
        else check_write(pending[0]);
      end
      if (done) begin
        if (pending.size() == 0) fail("done with no frame");
        else check_done(pending.pop_front());
      end else if (ev !== '0) begin
        fail($sformatf("events %b without done", ev));
      end

      // Beats taken
      if (frame_tvalid && frame_tready) begin
        frame_rec f;
        if (pending.size() == 0 || pending[$].finished) begin
          f = new();
          pending.push_back(f);
          if (cycle == last_beat_cycle + 1) back_to_back++;
        end
        f = pending[$];
        for (int i = 0; i < 8; i++) f.data.push_back(frame_tdata[8*i+:8]);
        if (frame_tlast) begin
          f.finished = 1;
          f.length = f.data.size() - 8 + $countones(frame_tkeep);
          f.mac_err = frame_tuser;
          f.last_cycle = cycle;
          last_beat_cycle = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  int free_mode = 1;  // 0 none offered, 1 always offered, 2 random
  int cut_beats[7] = '{1, 3, 6, 7, 8, 9, 10};

  always @(negedge clk) begin
    free_slot <= SLOT_W'($urandom);
    case (free_mode)
      0: free_valid <= 1'b0;
      1: free_valid <= 1'b1;
      default: free_valid <= ($urandom_range(99) < 80);
    endcase
  end

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      frame_tvalid = 1'b0;
      frame_tdata  = 64'($urandom) << 32 | 64'($urandom);
      frame_tkeep  = 8'($urandom);
      frame_tlast  = 1'($urandom);
      frame_tuser  = 1'($urandom);
    end
  endtask

  task automatic reset_for(int cycles);
    resets++;
    @(negedge clk);
    rst_n = 1'b0;
    frame_tvalid = 1'b0;
    repeat (cycles - 1) @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Offers each beat until it is taken and returns with the last beat still
  // on the bus, so the next frame follows with no idle cycle. A reset can be
  // put in front of beat reset_beat, which is then held until tready returns.
  task automatic send(bytes_t b, bit mac_err, int idle_before = 0, int gap_pct = 0,
                      int reset_beat = -1, int reset_len = 3);
    int beats = (b.size() + 7) / 8;
    if (b.size() == 0) beats = 1;
    idle(idle_before);
    for (int k = 0; k < beats; k++) begin
      bit last = (k == beats - 1);
      int valid_bytes = last ? b.size() - 8 * k : 8;
      if (k > 0 && gap_pct > 0 && $urandom_range(99) < gap_pct) idle(1 + $urandom_range(2));
      @(negedge clk);
      frame_tvalid = 1'b1;
      for (int i = 0; i < 8; i++) begin
        frame_tdata[8*i+:8] = (i < valid_bytes) ? b[8*k+i] : 8'($urandom);
      end
      frame_tkeep = last ? 8'((1 << valid_bytes) - 1) : 8'($urandom);
      frame_tlast = last;
      frame_tuser = last ? mac_err : 1'($urandom);
      if (k == reset_beat) begin
        resets++;
        rst_n = 1'b0;
        repeat (reset_len) @(negedge clk);
        rst_n = 1'b1;
      end
      while (!frame_tready) @(negedge clk);
    end
  endtask

  // Frames with runt, long and truncated faults sized to land on a boundary
  function automatic bytes_t sized_frame(int length, fault_set_t faults = '0);
    bytes_t b = build_frame(64'($urandom), faults);
    while (b.size() > length) void'(b.pop_back());
    while (b.size() < length) b.push_back(8'($urandom));
    return b;
  endfunction

  function automatic fault_set_t one_fault(fault_t fault);
    fault_set_t faults = '0;
    faults[fault] = 1'b1;
    return faults;
  endfunction

  function automatic fault_set_t two_faults(fault_t first, fault_t second);
    fault_set_t faults = '0;
    faults[first]  = 1'b1;
    faults[second] = 1'b1;
    return faults;
  endfunction

  function automatic logic [63:0] random_seq();
    return {32'($urandom), 32'($urandom)};
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(3);

    // Good frames
    repeat (3) send(build_frame(random_seq(), '0), 0, 2);
    send(build_frame(random_seq(), one_fault(FAULT_PADDING)), 0, 2);
    send(build_frame(random_seq(), one_fault(FAULT_DF)), 0, 2);

    // Every fault alone
    for (int fault = 0; fault < FAULTS; fault++) begin
      send(build_frame(random_seq(), one_fault(fault_t'(fault))), fault == FAULT_MAC_ERR, 3);
    end

    // Two faults, the earlier rule wins
    send(build_frame(random_seq(), one_fault(FAULT_RUNT)), 1, 2);
    send(build_frame(random_seq(), two_faults(FAULT_RUNT, FAULT_ETHERTYPE)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_LONG, FAULT_ETHERTYPE)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_ETHERTYPE, FAULT_IHL)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_IHL, FAULT_MF)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_OFFSET, FAULT_CSUM)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_CSUM, FAULT_PROTO)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_PROTO, FAULT_DST_IP)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_DST_PORT, FAULT_TOTAL_LEN)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_UDP_LEN, FAULT_MAGIC)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_TRUNCATED, FAULT_CHAN_COUNT)), 0, 2);
    send(build_frame(random_seq(), two_faults(FAULT_CSUM, FAULT_PAYLOAD_VERSION)), 0, 2);

    // Length boundaries and tlast on the first beat
    send(sized_frame(57), 0, 2);
    send(sized_frame(57, one_fault(FAULT_ETHERTYPE)), 0, 2);
    send(sized_frame(58, one_fault(FAULT_CSUM)), 0, 2);
    send(sized_frame(58), 0, 2);
    send(sized_frame(FRAME_BYTES - 1), 0, 2);
    send(sized_frame(FRAME_BYTES), 0, 2);
    send(sized_frame(1518), 0, 2);
    send(sized_frame(1519), 0, 2);
    send(sized_frame(2048 + FRAME_BYTES), 0, 2);
    send(sized_frame(4100), 0, 2);
    send(sized_frame(8), 0, 2);
    send(sized_frame(1), 0, 2);
    send(sized_frame(8), 0, 0);
    send(sized_frame(3), 0, 0);

    // Back to back, no idle cycle and no gap
    for (int i = 0; i < 12; i++) begin
      case (i % 4)
        0: send(build_frame(random_seq(), '0), 0, 0);
        1: send(sized_frame(1 + $urandom_range(7)), 0, 0);
        2: send(build_frame(random_seq(), one_fault(FAULT_RUNT)), 0, 0);
        default: send(build_frame(random_seq(), one_fault(FAULT_CSUM)), 0, 0);
      endcase
    end
    repeat (6) send(build_frame(random_seq(), '0), 0, 0);

    // No slot on offer
    idle(4);
    free_mode = 0;
    idle(2);
    send(build_frame(random_seq(), '0), 0, 2);
    send(build_frame(random_seq(), '0), 0, 0);
    idle(4);
    free_mode = 1;
    idle(2);

    // Reset in mid-frame, around the claim and the writes
    foreach (cut_beats[i]) begin
      send(build_frame(random_seq(), '0), 0, 2, 0, cut_beats[i], 1 + i % 3);
      send(build_frame(random_seq(), '0), 0, 0);
    end

    // Reset while a decision is in the pipeline
    for (int wait_cycles = 0; wait_cycles < DONE_DELAY; wait_cycles++) begin
      send(build_frame(random_seq(), '0), 0, 2);
      idle(wait_cycles);
      reset_for(2);
      send(build_frame(random_seq(), '0), 0, 0);
    end

    // Random frames, gaps, offers and resets
    free_mode = 2;
    for (int n = 0; n < RANDOM_FRAMES; n++) begin
      automatic fault_set_t faults = '0;
      automatic int reset_beat = -1;
      if ($urandom_range(99) < 40) begin
        repeat (1 + $urandom_range(1)) faults[$urandom_range(FAULTS-1)] = 1'b1;
      end
      if ($urandom_range(99) < 2) reset_beat = $urandom_range(12);
      send(build_frame(random_seq(), faults), faults[FAULT_MAC_ERR], $urandom_range(3),
           $urandom_range(3) * 10, reset_beat, 1 + $urandom_range(3));
    end

    idle(20);
    finish_test();
  end

  task automatic finish_test();
    if (pending.size() != 0) fail($sformatf("%0d frames never decided", pending.size()));
    $display(
        "frames %0d, valid %0d, claimed %0d, words %0d, back to back %0d, resets %0d, cut %0d",
        frames_done, frames_ok, frames_claimed, words_checked, back_to_back, resets, cut_frames);
    for (int c = 0; c < CAUSES; c++) begin
      cause_t cause = cause_t'(c);
      $display("  %s %0d", cause.name(), cause_seen[c]);
      if (cause_seen[c] == 0) fail($sformatf("no frame with cause %s", cause.name()));
    end
    if (back_to_back < 20) fail("too few frames back to back");
    if (cut_frames < 5) fail("too few frames cut by reset");
    if (frames_claimed < 100) fail("too few claimed frames");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  endtask

endmodule
