// Packet reorder window: payload slots, sequence decisions, hold timeout and read-out.
module igz_prx_win
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned WINDOW = 8,  // numbers held from E on, a power of two
    parameter int unsigned SLOTS = 16,
    parameter int unsigned GAP_LIMIT = GAP_FILL_LIMIT,
    parameter int unsigned SEQ_W = COUNT_W,  // narrower only in the proof
    parameter bit PAIRED = 1'b0,  // two channels per transfer
    localparam int unsigned PAYLOAD_WORDS = NCHAN / 8,
    localparam int unsigned PAYLOAD_WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // SLOT OFFER
    output logic                         o_free_valid,
    output logic    [        SLOT_W-1:0] o_free_slot,
    // PARSER
    input  logic                         i_claim,
    input  logic                         i_wr_valid,
    input  logic    [PAYLOAD_WORD_W-1:0] i_wr_word,
    input  logic    [              63:0] i_wr_data,
    input  logic                         i_done,
    input  logic                         i_done_ok,
    input  logic                         i_done_claimed,
    input  count_t                       i_done_seq,
    // SETTINGS
    input  prx_cfg_t                     i_cfg,
    input  plan_t                        i_plan,
    input  logic                         i_plan_active,
    input  logic                         i_trig_pending,
    // OUTPUT ARBITER
    input  logic                         i_start_ok,
    output logic                         o_can_start,
    output logic                         o_start,
    // SPECTRUM STREAM
    output logic                         o_spec_valid,
    input  logic                         i_spec_ready,
    output spec_t                        o_spec,
    // EVENTS
    output fe_ev_t                       o_fe_ev,
    output logic                         o_pkt_full
);

  logic [SLOT_W-1:0] claim_slot;
  logic drop;
  logic [SLOT_W-1:0] drop_slot;
  logic drain;
  logic drain_held;
  logic [SLOT_W-1:0] drain_slot;
  logic fills_full;
  logic [SLOT_W-1:0] head_slot;
  logic [SEQ_W-1:0] head_count;
  logic head_resync;
  logic sent;
  logic [SLOT_W-1:0] sent_slot;

  // ==========================================================================
  // SLOT POOL
  // ==========================================================================
  igz_prx_slots #(
      .SLOTS(SLOTS)
  ) u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_free_valid(o_free_valid),
      .o_free_slot (o_free_slot),
      .i_claim     (i_claim),
      .i_done      (i_done),
      .o_claim_slot(claim_slot),
      .i_drop      (drop),
      .i_drop_slot (drop_slot),
      .i_sent      (sent),
      .i_sent_slot (sent_slot)
  );

  // ==========================================================================
  // SEQUENCE DECISIONS AND HOLD TIMEOUT
  // ==========================================================================
  igz_prx_seq #(
      .WINDOW   (WINDOW),
      .SLOTS    (SLOTS),
      .GAP_LIMIT(GAP_LIMIT),
      .SEQ_W    (SEQ_W)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_done        (i_done),
      .i_done_ok     (i_done_ok),
      .i_done_claimed(i_done_claimed),
      .i_done_seq    (i_done_seq),
      .i_claim_slot  (claim_slot),
      .i_cfg         (i_cfg),
      .i_plan        (i_plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .o_drop        (drop),
      .o_drop_slot   (drop_slot),
      .o_drain       (drain),
      .o_drain_held  (drain_held),
      .o_drain_slot  (drain_slot),
      .i_fills_full  (fills_full),
      .i_head_slot   (head_slot),
      .o_head_count  (head_count),
      .o_head_resync (head_resync),
      .o_fe_ev       (o_fe_ev),
      .o_pkt_full    (o_pkt_full)
  );

  // ==========================================================================
  // RELEASE QUEUE AND READ-OUT
  // ==========================================================================
  igz_prx_release #(
      .NCHAN(NCHAN),
      .SLOTS(SLOTS),
      .SEQ_W(SEQ_W),
      .PAIRED(PAIRED)
  ) u_release (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (i_wr_valid),
      .i_wr_word    (i_wr_word),
      .i_wr_data    (i_wr_data),
      .i_claim_slot (claim_slot),
      .i_drain      (drain),
      .i_drain_held (drain_held),
      .i_drain_slot (drain_slot),
      .o_fills_full (fills_full),
      .o_head_slot  (head_slot),
      .i_head_count (head_count),
      .i_head_resync(head_resync),
      .i_start_ok   (i_start_ok),
      .o_can_start  (o_can_start),
      .o_start      (o_start),
      .o_sent       (sent),
      .o_sent_slot  (sent_slot),
      .o_spec_valid (o_spec_valid),
      .i_spec_ready (i_spec_ready),
      .o_spec       (o_spec)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // Invariants that join the state of the three units, which the proof needs
  // together
`ifndef SYNTHESIS
  localparam int unsigned QPTR_W = SLOT_W + 1;

  logic [SLOTS-1:0] writing_r;  // claimed and not yet past the first decision stage
  logic [SLOTS-1:0] own_claim;
  logic [SLOTS-1:0] slot_held;
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0] owned;
  logic owners_ok;
  logic queue_counts_ok;
  logic rd_issue;
  logic [SLOT_W-1:0] rd_slot;

  assign slot_held = u_seq.slot_held;
  assign slot_queued = u_release.slot_queued;
  assign rd_issue = u_release.rd_issue;
  assign rd_slot = u_release.f_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writing_r <= '0;
    end else begin
      writing_r <= (writing_r & ~u_seq.own_st1) | (i_claim ? SLOTS'(1) << o_free_slot : SLOTS'(0));
    end
  end

  // SLOT OWNERSHIP
  // A slot in use has exactly one owner: the open claim, a decision stage,
  // the line, the release queue, the spectrum being sent or the last channel
  // waiting at the output.
  always_comb begin
    own_claim = '0;
    if (u_slots.claim_open_r) own_claim[claim_slot] = 1'b1;
    owned = own_claim | u_seq.own_st1 | u_seq.own_st2 | slot_held | slot_queued |
        u_release.own_cur | u_release.own_out;
    owners_ok = (owned == u_slots.busy_r) && (writing_r == (own_claim | u_seq.own_st1)) &&
        (32'($countones(own_claim)) + 32'($countones(u_seq.own_st1)) +
        32'($countones(u_seq.own_st2)) + 32'($countones(slot_held)) + 32'($countones(slot_queued)) +
        32'($countones(u_release.own_cur)) + 32'($countones(u_release.own_out)) ==
        32'($countones(owned)));
  end

  // Counts along the release queue: each data entry follows the fills queued
  // ahead of it, and the release pointer follows the queue tail.
  always_comb begin
    logic [SEQ_W-1:0] base;
    logic [SLOT_W-1:0] slot;
    logic [QPTR_W-1:0] q_wr;
    logic [QPTR_W-1:0] q_rd;
    logic out_started;
    q_wr = u_release.q_wr_r;
    q_rd = u_release.q_rd_r;
    out_started = u_release.out_started_r;
    queue_counts_ok = 1'b1;
    slot = '0;
    base = u_release.cur_count_r + 1'b1;
    for (int unsigned pos = 0; pos < SLOTS; pos++) begin
      if (QPTR_W'(pos) < QPTR_W'(q_wr - q_rd)) begin
        slot = u_release.q_slot_r[SLOT_W'(q_rd)+SLOT_W'(pos)];
        if ((pos == 0) && !out_started) begin
          if (u_release.slot_fills_r[slot] != '0) queue_counts_ok = 1'b0;
        end else if (!u_seq.slot_resync_r[slot] &&
                     (u_seq.slot_count_r[slot] !=
                      base + SEQ_W'(u_release.slot_fills_r[slot]))) begin
          queue_counts_ok = 1'b0;
        end
        base = u_seq.slot_count_r[slot] + 1'b1;
      end
    end
    if (!out_started && (q_wr == q_rd) && (u_release.tail_fills_r != '0)) queue_counts_ok = 1'b0;
    if (u_seq.drain_valid_r && (out_started || (q_wr != q_rd)) &&
        (u_seq.drain_count_r != base + SEQ_W'(u_release.tail_fills_r))) begin
      queue_counts_ok = 1'b0;
    end
    if (u_seq.drain_valid_r != u_seq.e_valid_r) queue_counts_ok = 1'b0;
    if ((u_release.busy_out_r || u_release.out_valid_r) && !out_started) queue_counts_ok = 1'b0;
    if (u_seq.e_valid_r && !out_started && (q_wr == q_rd) &&
        ((u_seq.pending == '0) || !u_seq.line_held_r[u_seq.r_idx_r])) begin
      queue_counts_ok = 1'b0;
    end
    if (!u_seq.e_valid_r && ((u_seq.pending != '0) || (u_seq.line_held_r != '0) ||
                             (q_wr != q_rd) || (u_release.tail_fills_r != '0) || out_started)) begin
      queue_counts_ok = 1'b0;
    end
  end

  // One-expression forms, also taken by the formal proof
  a_owners_fv :
  assert property (@(posedge i_clk) !i_rst_n || owners_ok);
  a_queue_counts_fv :
  assert property (@(posedge i_clk) !i_rst_n || queue_counts_ok);
  a_held_not_free_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_held & ~u_slots.busy_r) == '0));
  a_held_not_writing_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_held & writing_r) == '0));
  a_held_not_queued_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_held & slot_queued) == '0));
  a_queued_busy_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((slot_queued & ~u_slots.busy_r) == '0));
  a_read_not_written_fv :
  assert property (@(posedge i_clk) !i_rst_n || !rd_issue || !writing_r[rd_slot]);
  a_read_busy_fv :
  assert property (@(posedge i_clk) !i_rst_n || !rd_issue || u_slots.busy_r[rd_slot]);

`ifndef FORMAL
  // Parser handshake
  a_write_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> u_slots.claim_open_r);
  a_done_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done && i_done_claimed |-> u_slots.claim_open_r);
`endif
`endif

endmodule
