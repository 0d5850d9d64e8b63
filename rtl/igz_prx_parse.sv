// Packet parser: frame checks, payload realignment and slot writes for the reorder window.
module igz_prx_parse
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned SLOTS = 16,
    parameter int unsigned BEAMS = 1,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned SLOT_WORDS = NCHAN / 8,
    localparam int unsigned SLOT_WORD_W = $clog2(SLOT_WORDS),
    localparam int unsigned DATA_W = 64,
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // FRAME INPUT
    input  logic                      i_frame_tvalid,
    output logic                      o_frame_tready,
    input  logic    [     DATA_W-1:0] i_frame_tdata,
    input  logic    [     KEEP_W-1:0] i_frame_tkeep,
    input  logic                      i_frame_tlast,
    input  logic                      i_frame_tuser,
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, the parser reads the address fields
    input  fe_cfg_t                   i_fe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // SLOT OFFER
    input  logic                      i_free_valid,
    input  logic    [     SLOT_W-1:0] i_free_slot,
    // SLOT WRITES AND DECISIONS
    output beam_t                     o_beam,          // beam of the claim and the writes
    output logic                      o_claim,
    output logic                      o_wr_valid,
    output logic    [SLOT_WORD_W-1:0] o_wr_word,
    output logic    [     DATA_W-1:0] o_wr_data,
    output logic                      o_done,
    output logic                      o_done_ok,
    output logic                      o_done_claimed,
    output logic    [    COUNT_W-1:0] o_done_seq,
    output beam_t                     o_done_beam,
    // EVENTS
    output pkt_ev_t                   o_ev
);

  localparam int unsigned BEAT_W = 8;  // beats of a frame, saturating
  localparam int unsigned LEN_W = BEAT_W + 4;
  localparam int unsigned CSUM_W = 20;  // ten 16-bit words without overflow
  localparam int unsigned PART_W = 18;  // four 16-bit words
  localparam int unsigned FIELD_W = 16;  // two-byte fields and checksum words
  localparam int unsigned FOLD_W = FIELD_W + 1;
  localparam int unsigned CSUM_WORDS = DATA_W / FIELD_W;  // checksum words per beat
  localparam int unsigned IP_ADDR_W = 32;
  localparam int unsigned FRAG_W = 14;  // MF and the fragment offset
  localparam int unsigned SEQ_LOW_W = 16;  // sequence bits ahead of channel 0
  localparam int unsigned CARRY_W = DATA_W - SEQ_LOW_W;  // kept for the next payload word

  // Header beats
  localparam logic [BEAT_W-1:0] BEAT_ETH = BEAT_W'(1);  // EtherType, version and IHL
  localparam logic [BEAT_W-1:0] BEAT_IP = BEAT_W'(2);  // total length, fragment, protocol
  localparam logic [BEAT_W-1:0] BEAT_ADDR = BEAT_W'(3);  // checksum, destination address high half
  localparam logic [BEAT_W-1:0] BEAT_UDP = BEAT_W'(4);  // address low half, port, UDP length
  localparam logic [BEAT_W-1:0] BEAT_MAGIC = BEAT_W'(5);  // magic, version and beam id
  localparam logic [BEAT_W-1:0] BEAT_COUNT = BEAT_W'(6);  // channel count, sequence high bytes
  localparam logic [BEAT_W-1:0] BEAT_SEQ = BEAT_W'(7);  // sequence low bytes, channels 0 to 5
  localparam logic [BEAT_W-1:0] BEAT_WORD0 = BEAT_W'(8);  // completes payload word 0
  localparam logic [BEAT_W-1:0] BEAT_WORD_END = BEAT_W'(8 + SLOT_WORDS);

  // Field values
  localparam logic [FIELD_W-1:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] VERSION_IHL = 8'h45;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [FIELD_W-1:0] IP_TOTAL_LEN = FIELD_W'(44 + NCHAN);
  localparam logic [FIELD_W-1:0] UDP_LEN = FIELD_W'(24 + NCHAN);
  localparam logic [FIELD_W-1:0] CHAN_COUNT = FIELD_W'(NCHAN);
  localparam logic [LEN_W-1:0] LEN_MIN = LEN_W'(58);
  localparam logic [LEN_W-1:0] LEN_MAX = LEN_W'(1518);
  localparam logic [LEN_W-1:0] LEN_FULL = LEN_W'(58 + NCHAN);

  // Drop causes in the order of the rules, the second length rule after DST
  typedef enum int unsigned {
    RULE_MAC_ERR   = 0,
    RULE_LEN_FRAME = 1,
    RULE_ETHERTYPE = 2,
    RULE_IP_HDR    = 3,
    RULE_FRAGMENT  = 4,
    RULE_IP_CSUM   = 5,
    RULE_PROTO     = 6,
    RULE_DST       = 7,
    RULE_LEN_IP    = 8,
    RULE_PAYLOAD   = 9,
    RULE_BEAM      = 10
  } rule_e;
  localparam int unsigned RULES = 11;

  // ==========================================================================
  // INPUT REGISTER
  // ==========================================================================
  logic              live_r;
  logic              in_valid_r;
  logic [DATA_W-1:0] in_data_r;
  logic [KEEP_W-1:0] in_keep_r;
  logic              in_last_r;
  logic              in_user_r;

  assign o_frame_tready = live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      in_valid_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
      in_valid_r <= i_frame_tvalid && live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_tvalid && live_r) begin
      in_data_r <= i_frame_tdata;
      in_keep_r <= i_frame_tkeep;
      in_last_r <= i_frame_tlast;
      in_user_r <= i_frame_tuser;
    end
  end

  // ==========================================================================
  // BEAT POSITION
  // ==========================================================================
  logic [BEAT_W-1:0] beat_r;
  logic in_end;

  assign in_end = in_valid_r && in_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (in_end) begin
      beat_r <= '0;
    end else if (in_valid_r && (beat_r != '1)) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  function automatic logic at_beat(logic [BEAT_W-1:0] beat);
    at_beat = in_valid_r && (beat_r == beat);
  endfunction

  logic [KEEP_W-1:0][7:0] beat_bytes;  // byte n of the registered beat

  assign beat_bytes = in_data_r;

  // ==========================================================================
  // HEADER FIELD CHECKS
  // ==========================================================================
  logic   [IP_ADDR_W-1:0] dst_ip_r;
  logic   [  FIELD_W-1:0] dst_port_r;
  logic                   ethertype_ok_r;
  logic                   ip_hdr_ok_r;
  logic                   total_len_ok_r;
  logic                   fragment_ok_r;
  logic                   proto_ok_r;
  logic                   dst_high_ok_r;
  logic                   dst_low_ok_r;
  logic                   port_ok_r;
  logic                   udp_len_ok_r;
  logic                   magic_ok_r;
  logic                   version_ok_r;
  logic                   chan_ok_r;
  count_t                 seq_r;
  logic                   beam_ok;
  beam_t                  beam;
  logic   [   FRAG_W-1:0] frag_field;
  logic                   fields_ok;

  assign frag_field = FRAG_W'({beat_bytes[4], beat_bytes[5]});

  // Every field but the checksum, all known by the sequence beat
  assign fields_ok = ethertype_ok_r && ip_hdr_ok_r && total_len_ok_r && fragment_ok_r &&
      proto_ok_r && dst_high_ok_r && dst_low_ok_r && port_ok_r && udp_len_ok_r && magic_ok_r &&
      version_ok_r && chan_ok_r && beam_ok;

  always_ff @(posedge i_clk) begin
    dst_ip_r   <= i_fe_cfg.dst_ip;
    dst_port_r <= i_fe_cfg.dst_port;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ethertype_ok_r <= 1'b0;
      ip_hdr_ok_r <= 1'b0;
      total_len_ok_r <= 1'b0;
      fragment_ok_r <= 1'b0;
      proto_ok_r <= 1'b0;
      dst_high_ok_r <= 1'b0;
      dst_low_ok_r <= 1'b0;
      port_ok_r <= 1'b0;
      udp_len_ok_r <= 1'b0;
      magic_ok_r <= 1'b0;
      version_ok_r <= 1'b0;
      chan_ok_r <= 1'b0;
      seq_r <= '0;
    end else begin
      if (at_beat(BEAT_ETH)) begin
        ethertype_ok_r <= ({beat_bytes[4], beat_bytes[5]} == ETHERTYPE_IPV4);
        ip_hdr_ok_r <= (beat_bytes[6] == VERSION_IHL);
      end
      if (at_beat(BEAT_IP)) begin
        total_len_ok_r <= ({beat_bytes[0], beat_bytes[1]} == IP_TOTAL_LEN);
        fragment_ok_r <= (frag_field == '0);
        proto_ok_r <= (beat_bytes[7] == PROTO_UDP);
      end
      if (at_beat(BEAT_ADDR)) begin
        dst_high_ok_r <= ({beat_bytes[6], beat_bytes[7]} == dst_ip_r[IP_ADDR_W-1:FIELD_W]);
      end
      if (at_beat(BEAT_UDP)) begin
        dst_low_ok_r <= ({beat_bytes[0], beat_bytes[1]} == dst_ip_r[FIELD_W-1:0]);
        port_ok_r <= ({beat_bytes[4], beat_bytes[5]} == dst_port_r);
        udp_len_ok_r <= ({beat_bytes[6], beat_bytes[7]} == UDP_LEN);
      end
      if (at_beat(BEAT_MAGIC)) begin
        magic_ok_r <= ({beat_bytes[2], beat_bytes[3], beat_bytes[4], beat_bytes[5]} ==
                       PAYLOAD_MAGIC);
        version_ok_r <= (beat_bytes[6] == PAYLOAD_VERSION);
      end
      if (at_beat(BEAT_COUNT)) begin
        chan_ok_r <= ({beat_bytes[0], beat_bytes[1]} == CHAN_COUNT);
        seq_r[COUNT_W-1:SEQ_LOW_W] <= {beat_bytes[4], beat_bytes[5], beat_bytes[6], beat_bytes[7]};
      end
      if (at_beat(BEAT_SEQ)) begin
        seq_r[SEQ_LOW_W-1:0] <= {beat_bytes[0], beat_bytes[1]};
      end
    end
  end

  // Beam id, ignored in the single-beam build
  if (BEAMS > 1) begin : g_beam
    logic  beam_ok_r;
    beam_t beam_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beam_ok_r <= 1'b0;
      end else if (at_beat(BEAT_MAGIC)) begin
        beam_ok_r <= (beat_bytes[7] < 8'(BEAMS));
      end
    end

    always_ff @(posedge i_clk) begin
      if (at_beat(BEAT_MAGIC)) begin
        beam_r <= beam_t'(beat_bytes[7]);
      end
    end

    assign beam_ok = beam_ok_r;
    assign beam = beam_r;
  end else begin : g_one_beam
    assign beam_ok = 1'b1;
    assign beam = '0;
  end

  assign o_beam = beam;

  // ==========================================================================
  // HEADER CHECKSUM
  // ==========================================================================
  // The ten header words are bytes 14-33: the top word of beat 1, all of
  // beats 2 and 3, the bottom word of beat 4.
  logic [CSUM_WORDS-1:0] word_mask;
  logic [PART_W-1:0] part_sum;
  logic part_valid_r;
  logic part_first_r;
  logic part_last_r;
  logic [PART_W-1:0] part_r;
  logic acc_done_r;
  logic [CSUM_W-1:0] acc_r;
  logic fold_valid_r;
  logic [FOLD_W-1:0] fold_r;
  logic csum_ok_r;

  always_comb begin
    word_mask = '0;
    if (in_valid_r) begin
      unique case (beat_r)
        BEAT_ETH: word_mask[CSUM_WORDS-1] = 1'b1;
        BEAT_IP, BEAT_ADDR: word_mask = '1;
        BEAT_UDP: word_mask[0] = 1'b1;
        default: word_mask = '0;
      endcase
    end
  end

  always_comb begin
    part_sum = '0;
    for (int w = 0; w < CSUM_WORDS; w++) begin
      if (word_mask[w]) begin
        part_sum = part_sum + PART_W'({beat_bytes[2*w], beat_bytes[2*w+1]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
      part_first_r <= 1'b0;
      part_last_r <= 1'b0;
      acc_done_r <= 1'b0;
      acc_r <= '0;
      fold_valid_r <= 1'b0;
      csum_ok_r <= 1'b0;
    end else begin
      part_valid_r <= (word_mask != '0);
      part_first_r <= at_beat(BEAT_ETH);
      part_last_r  <= at_beat(BEAT_UDP);

      if (part_valid_r) begin
        acc_r <= part_first_r ? CSUM_W'(part_r) : acc_r + CSUM_W'(part_r);
      end
      acc_done_r   <= part_valid_r && part_last_r;

      // A carry out of the fold leaves at most 8 in the low half, so adding
      // that carry back can never give all ones and the second add is left out.
      fold_valid_r <= acc_done_r;
      if (fold_valid_r) begin
        csum_ok_r <= (fold_r == FOLD_W'({FIELD_W{1'b1}}));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_r <= part_sum;
    fold_r <= FOLD_W'(acc_r[FIELD_W-1:0]) + FOLD_W'(acc_r[CSUM_W-1:FIELD_W]);
  end

  // ==========================================================================
  // SLOT CLAIM
  // ==========================================================================
  // The claim waits for no checksum, length or MAC error result, so a frame
  // that fails only those holds its slot until its decision frees it.
  logic claim_due_r;
  logic claimed_r;
  logic claim_now;

  assign claim_now = claim_due_r && i_free_valid;
  assign o_claim   = claim_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_due_r <= 1'b0;
      claimed_r   <= 1'b0;
    end else begin
      claim_due_r <= at_beat(BEAT_SEQ) && !in_last_r && fields_ok;
      if (in_end) begin
        claimed_r <= 1'b0;
      end else if (claim_now) begin
        claimed_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // PAYLOAD REALIGNMENT
  // ==========================================================================
  // Channel 0 is byte 2 of the sequence beat, so word k takes the upper six
  // bytes of beat 7 + k and the lower two of beat 8 + k.
  logic [CARRY_W-1:0] prev_high_r;
  logic payload_beat;
  logic wr_valid_r;
  logic [SLOT_WORD_W-1:0] wr_word_r;
  logic [DATA_W-1:0] wr_data_r;
  logic [SLOT_WORD_W-1:0] word_offset;

  assign payload_beat = in_valid_r && (beat_r >= BEAT_WORD0) && (beat_r < BEAT_WORD_END);
  assign word_offset  = SLOT_WORD_W'(beat_r - BEAT_WORD0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= payload_beat && (claimed_r || claim_now);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      prev_high_r <= in_data_r[DATA_W-1:SEQ_LOW_W];
    end
    if (payload_beat) begin
      wr_word_r <= word_offset;
      wr_data_r <= {in_data_r[SEQ_LOW_W-1:0], prev_high_r};
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_word  = wr_word_r;
  assign o_wr_data  = wr_data_r;

  // ==========================================================================
  // FRAME END
  // ==========================================================================
  logic end_valid_r;
  logic [LEN_W-1:0] end_len_r;
  logic end_mac_err_r;
  logic end_claimed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r   <= 1'b0;
      end_claimed_r <= 1'b0;
    end else begin
      end_valid_r   <= in_end;
      end_claimed_r <= in_end && (claimed_r || claim_now);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_end) begin
      end_len_r <= LEN_W'(beat_r) * LEN_W'(KEEP_W) + LEN_W'($countones(in_keep_r));
      end_mac_err_r <= in_user_r;
    end
  end

  // ==========================================================================
  // CAUSES
  // ==========================================================================
  // Every field flag still belongs to this frame here: the next frame writes
  // its first flag two cycles after this stage at the earliest.
  logic [RULES-1:0] fail_now;
  logic cause_valid_r;
  logic [RULES-1:0] fail_r;
  logic cause_claimed_r;
  count_t cause_seq_r;
  beam_t cause_beam_r;

  always_comb begin
    fail_now = '0;
    fail_now[RULE_MAC_ERR] = end_mac_err_r;
    fail_now[RULE_LEN_FRAME] = (end_len_r < LEN_MIN) || (end_len_r > LEN_MAX);
    fail_now[RULE_ETHERTYPE] = !ethertype_ok_r;
    fail_now[RULE_IP_HDR] = !ip_hdr_ok_r;
    fail_now[RULE_FRAGMENT] = !fragment_ok_r;
    fail_now[RULE_IP_CSUM] = !csum_ok_r;
    fail_now[RULE_PROTO] = !proto_ok_r;
    fail_now[RULE_DST] = !(dst_high_ok_r && dst_low_ok_r && port_ok_r);
    // A correct total length makes "shorter than 14 plus it" a constant
    fail_now[RULE_LEN_IP] = !total_len_ok_r || !udp_len_ok_r || (end_len_r < LEN_FULL);
    fail_now[RULE_PAYLOAD] = !(magic_ok_r && version_ok_r && chan_ok_r);
    fail_now[RULE_BEAM] = !beam_ok;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_valid_r   <= 1'b0;
      cause_claimed_r <= 1'b0;
    end else begin
      cause_valid_r   <= end_valid_r;
      cause_claimed_r <= end_claimed_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_valid_r) begin
      fail_r <= fail_now;
      cause_seq_r <= seq_r;
      cause_beam_r <= beam;
    end
  end

  // ==========================================================================
  // DECISION
  // ==========================================================================
  logic [RULES-1:0] first_fail;
  pkt_ev_t ev_nxt;
  logic done_r;
  logic done_ok_r;
  logic done_claimed_r;
  count_t done_seq_r;
  beam_t done_beam_r;
  pkt_ev_t ev_r;

  // Lowest set bit
  assign first_fail = fail_r & (~fail_r + 1'b1);

  always_comb begin
    ev_nxt = '0;
    if (cause_valid_r) begin
      ev_nxt.frames = 1'b1;
      ev_nxt.mac_err = first_fail[RULE_MAC_ERR];
      ev_nxt.length = first_fail[RULE_LEN_FRAME] || first_fail[RULE_LEN_IP];
      ev_nxt.ethertype = first_fail[RULE_ETHERTYPE];
      ev_nxt.ip_hdr = first_fail[RULE_IP_HDR];
      ev_nxt.fragment = first_fail[RULE_FRAGMENT];
      ev_nxt.ip_csum = first_fail[RULE_IP_CSUM];
      ev_nxt.proto = first_fail[RULE_PROTO];
      ev_nxt.dst = first_fail[RULE_DST];
      ev_nxt.payload = first_fail[RULE_PAYLOAD];
      ev_nxt.beam_id = first_fail[RULE_BEAM];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      done_ok_r <= 1'b0;
      done_claimed_r <= 1'b0;
      done_seq_r <= '0;
      done_beam_r <= '0;
      ev_r <= '0;
    end else begin
      done_r <= cause_valid_r;
      done_ok_r <= cause_valid_r && (fail_r == '0);
      done_claimed_r <= cause_claimed_r;
      if (cause_valid_r) begin
        done_seq_r  <= cause_seq_r;
        done_beam_r <= cause_beam_r;
      end
      ev_r <= ev_nxt;
    end
  end

  assign o_done = done_r;
  assign o_done_ok = done_ok_r;
  assign o_done_claimed = done_claimed_r;
  assign o_done_seq = done_seq_r;
  assign o_done_beam = done_beam_r;
  assign o_ev = ev_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int unsigned DONE_DELAY = 4;  // last beat taken to o_done

  // Frame state at the window side, opened by o_claim and closed by o_done
  logic frame_claimed_r;
  logic [SLOT_WORD_W:0] words_written_r;
  logic last_taken;

  assign last_taken = i_frame_tvalid && o_frame_tready && i_frame_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_claimed_r <= 1'b0;
      words_written_r <= '0;
    end else if (o_done) begin
      frame_claimed_r <= 1'b0;
      words_written_r <= '0;
    end else begin
      if (o_claim) begin
        frame_claimed_r <= 1'b1;
      end
      if (o_wr_valid) begin
        words_written_r <= words_written_r + 1'b1;
      end
    end
  end

  // The edge that first samples reset can still take a beat, which is dropped
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_frame_tready);

  // Claims
  a_one_claim_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim |-> !frame_claimed_r);
  a_claim_slot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim |-> !$isunknown(i_free_slot));

  // Payload words 0 up, once each, only inside a claimed frame
  a_write_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> frame_claimed_r);
  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> (32'(words_written_r) < SLOT_WORDS) &&
      (32'(o_wr_word) == 32'(words_written_r)))
  else $error("igz_prx_parse: word %0d written after %0d words", o_wr_word, words_written_r);
  a_write_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> !o_done);

  // Decisions
  a_done_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> (o_done_claimed == frame_claimed_r));
  a_claimed_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_claimed |-> o_done);
  a_valid_payload_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && o_done_ok && o_done_claimed |-> (32'(words_written_r) == SLOT_WORDS));
  a_done_after_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_taken |-> ##DONE_DELAY o_done);
  a_done_has_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(
      last_taken, DONE_DELAY
  ));
  a_one_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> o_ev.frames && !o_ev.full && ($countones(
      o_ev
  ) == (o_done_ok ? 1 : 2)));
  a_events_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_done |-> (o_ev == '0));
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_frame_tready, o_claim, o_wr_valid, o_done, o_done_ok, o_done_claimed, o_ev}
  ));
  a_beam_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_claim |-> 32'(o_beam) < BEAMS) and (o_done_claimed |-> 32'(o_done_beam) < BEAMS));
  a_beam_fixed_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_claimed_r && !o_done |-> $stable(o_beam));

  if (NCHAN % 8 != 0 || NCHAN < 32 || NCHAN > NCHAN_LIMIT) begin : g_bad_nchan
    $error("igz_prx_parse: NCHAN must be a multiple of 8 in 32..256");
  end
`endif

endmodule
