// Release queue, payload RAM and read-out of the packet window.
module igz_prx_release
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN          = 256,
    parameter  int unsigned SLOTS          = 16,
    parameter  int unsigned SEQ_W          = COUNT_W,                // narrower only in the proof
    parameter  bit          PAIRED         = 1'b0,                   // two channels per transfer
    localparam int unsigned PAYLOAD_WORDS  = NCHAN / 8,
    localparam int unsigned PAYLOAD_WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int unsigned SLOT_W         = $clog2(SLOTS)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // PARSER WRITES
    input  logic                       i_wr_valid,
    input  logic  [PAYLOAD_WORD_W-1:0] i_wr_word,
    input  logic  [              63:0] i_wr_data,
    input  logic  [        SLOT_W-1:0] i_claim_slot,
    // LINE
    input  logic                       i_drain,
    input  logic                       i_drain_held,
    input  logic  [        SLOT_W-1:0] i_drain_slot,
    output logic                       o_fills_full,   // the hold timeout must wait
    output logic  [        SLOT_W-1:0] o_head_slot,
    input  logic  [         SEQ_W-1:0] i_head_count,
    input  logic                       i_head_resync,
    // OUTPUT ARBITER
    input  logic                       i_start_ok,     // a spectrum may start
    output logic                       o_can_start,    // a spectrum is ready to start
    output logic                       o_start,
    // SLOTS
    output logic                       o_sent,         // the last channel of a slot is taken
    output logic  [        SLOT_W-1:0] o_sent_slot,
    // SPECTRUM STREAM
    output logic                       o_spec_valid,
    input  logic                       i_spec_ready,
    output spec_t                      o_spec
);

  localparam int unsigned BYTES_PER_WORD = 8;
  localparam int unsigned CH_STEP = PAIRED ? 2 : 1;
  localparam int unsigned CH_W = $clog2(NCHAN);
  localparam int unsigned RAM_DEPTH = SLOTS * PAYLOAD_WORDS;
  localparam int unsigned RAM_ADDR_W = SLOT_W + PAYLOAD_WORD_W;
  localparam int unsigned QPTR_W = SLOT_W + 1;  // queue pointers with a wrap bit
  localparam int unsigned FILLS_W = 16;  // fills queued, the hold timeout waits at 2^15
  localparam int unsigned PF_DEPTH = 4;  // prefetched payload words
  localparam int unsigned PF_W = $clog2(PF_DEPTH);
  localparam int unsigned SEQ_LOW_W = (SEQ_W >= 16) ? 8 : SEQ_W - 2;  // carry-select split
  localparam int unsigned SEQ_GROUPS = (SEQ_W + SEQ_LOW_W - 1) / SEQ_LOW_W;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SEQ_GROUPS-1:0] seq_groups_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [FILLS_W-1:0] fills_t;
  typedef logic [63:0] word_t;

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic live_r;

  // Release queue
  slot_t q_slot_r[SLOTS];
  logic [QPTR_W-1:0] q_wr_r;
  logic [QPTR_W-1:0] q_rd_r;
  fills_t slot_fills_r[SLOTS];  // fills queued just ahead of the slot
  fills_t tail_fills_r;
  fills_t tail_fills_nxt;

  // Payload fetch
  logic f_active_r;
  slot_t f_slot_r;
  logic [PAYLOAD_WORD_W-1:0] f_word_r;
  logic [QPTR_W-1:0] f_ptr_r;
  logic rd_d1_r;
  logic rd_d2_r;
  word_t ram_word_r;
  word_t pf_word_r[PF_DEPTH];
  logic [PF_W-1:0] pf_wr_r;
  logic [PF_W-1:0] pf_rd_r;
  logic [PF_W:0] pf_count_r;

  // Output
  logic busy_out_r;
  logic [CH_W-1:0] out_ch_r;
  logic cur_fill_r;
  logic cur_resync_r;
  seq_t cur_count_r;
  slot_t cur_slot_r;
  seq_groups_t cur_group_ones_r;
  seq_t out_next_r;  // one above cur_count_r, a cycle behind it
  logic out_stale_r;
  logic out_valid_r;
  spec_t out_spec_r;
  logic out_data_r;
  slot_t out_slot_r;

  // ==========================================================================
  // RELEASE QUEUE AND OUTPUT
  // ==========================================================================
  logic q_empty;
  slot_t head_slot;
  fills_t head_fills;
  logic out_load;
  logic start;
  logic start_fill;
  logic start_data;
  logic emit;
  logic emit_fill;
  logic emit_resync;
  seq_t emit_count;
  slot_t emit_slot;
  logic [CH_W-1:0] emit_ch;
  logic emit_last;
  word_t emit_word;
  logic pf_pop;

  assign q_empty = (q_wr_r == q_rd_r);
  assign head_slot = q_slot_r[q_rd_r[SLOT_W-1:0]];
  assign head_fills = q_empty ? tail_fills_r : slot_fills_r[head_slot];
  assign o_head_slot = head_slot;

  assign out_load = !out_valid_r || i_spec_ready;
  assign start_fill = !busy_out_r && (head_fills != '0);
  assign start_data = !busy_out_r && !q_empty && (head_fills == '0) && (pf_count_r != '0);
  assign start = out_load && (start_fill || start_data) && i_start_ok;
  assign o_can_start = start_fill || start_data;
  assign o_start = start;

  assign emit = start || (out_load && busy_out_r && (cur_fill_r || (pf_count_r != '0)));
  assign emit_ch = busy_out_r ? out_ch_r : '0;
  assign emit_fill = busy_out_r ? cur_fill_r : start_fill;
  assign emit_resync = busy_out_r ? cur_resync_r : (start_data && i_head_resync);
  assign emit_count = busy_out_r ? cur_count_r : (start_fill ? out_next_r : i_head_count);
  assign emit_slot = busy_out_r ? cur_slot_r : head_slot;
  assign emit_last = (emit_ch == CH_W'(NCHAN - CH_STEP));
  assign emit_word = pf_word_r[pf_rd_r];
  assign pf_pop = emit && !emit_fill && (emit_ch[2:0] == 3'(BYTES_PER_WORD - CH_STEP));

  assign o_sent = out_valid_r && i_spec_ready && out_spec_r.last && out_data_r;
  assign o_sent_slot = out_slot_r;

  // Tail fills: one may start and one may be added in the same cycle
  logic   tail_taken;
  logic   tail_added;
  fills_t tail_fills_less;

  assign tail_taken = start && start_fill && q_empty;
  assign tail_added = i_drain && !i_drain_held;
  assign tail_fills_less = tail_fills_r - 1'b1;

  always_comb begin
    tail_fills_nxt = tail_fills_r;
    if (i_drain && i_drain_held) begin
      tail_fills_nxt = '0;
    end else if (tail_added && !tail_taken) begin
      tail_fills_nxt = tail_fills_r + 1'b1;
    end else if (tail_taken && !tail_added) begin
      tail_fills_nxt = tail_fills_less;
    end
  end

  assign o_fills_full = tail_fills_r[FILLS_W-1];

  // ==========================================================================
  // PAYLOAD FETCH
  // ==========================================================================
  logic f_load;
  logic rd_issue;
  logic pf_credit;
  logic ram_en;
  logic [RAM_ADDR_W-1:0] ram_addr;
  word_t ram_rdata;

  assign f_load = !f_active_r && (f_ptr_r != q_wr_r);
  assign pf_credit = (32'(pf_count_r) + 32'(rd_d1_r) + 32'(rd_d2_r)) < PF_DEPTH;
  assign rd_issue = live_r && f_active_r && pf_credit && !i_wr_valid;

  // Parser writes take the port, reads fill in the gaps
  assign ram_en = live_r && (i_wr_valid || rd_issue);
  assign ram_addr = i_wr_valid ? {i_claim_slot, i_wr_word} : {f_slot_r, f_word_r};

  igz_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(64)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (i_wr_valid),
      .i_addr (ram_addr),
      .i_wdata(i_wr_data),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      out_stale_r <= 1'b1;
      q_wr_r <= '0;
      q_rd_r <= '0;
      tail_fills_r <= '0;
      f_active_r <= 1'b0;
      f_ptr_r <= '0;
      rd_d1_r <= 1'b0;
      rd_d2_r <= 1'b0;
      pf_wr_r <= '0;
      pf_rd_r <= '0;
      pf_count_r <= '0;
      busy_out_r <= 1'b0;
      out_ch_r <= '0;
      out_valid_r <= 1'b0;
      out_data_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
      out_stale_r <= start;
      if (i_drain && i_drain_held) begin
        q_wr_r <= q_wr_r + 1'b1;
      end
      if (start && start_data) begin
        q_rd_r <= q_rd_r + 1'b1;
      end
      tail_fills_r <= tail_fills_nxt;
      if (f_load) begin
        f_active_r <= 1'b1;
        f_ptr_r <= f_ptr_r + 1'b1;
      end else if (rd_issue && (f_word_r == PAYLOAD_WORD_W'(PAYLOAD_WORDS - 1))) begin
        f_active_r <= 1'b0;
      end
      rd_d1_r <= rd_issue;
      rd_d2_r <= rd_d1_r;
      if (rd_d2_r) begin
        pf_wr_r <= pf_wr_r + 1'b1;
      end
      if (pf_pop) begin
        pf_rd_r <= pf_rd_r + 1'b1;
      end
      pf_count_r <= pf_count_r + (PF_W + 1)'(rd_d2_r) - (PF_W + 1)'(pf_pop);
      if (start) begin
        busy_out_r <= 1'b1;
        out_ch_r   <= CH_W'(CH_STEP);
      end else if (out_load && busy_out_r && emit) begin
        out_ch_r <= out_ch_r + CH_W'(CH_STEP);
        if (emit_last) begin
          busy_out_r <= 1'b0;
        end
      end
      if (out_load) begin
        out_valid_r <= emit;
      end
      if (out_load && emit) begin
        out_data_r <= !emit_fill;
      end
    end
  end

  // Payload and counts, qualified by the control state above
  always_ff @(posedge i_clk) begin
    if (i_drain && i_drain_held) begin
      q_slot_r[q_wr_r[SLOT_W-1:0]] <= i_drain_slot;
      slot_fills_r[i_drain_slot]   <= tail_taken ? tail_fills_less : tail_fills_r;
    end
    if (start && start_fill && !q_empty) begin
      slot_fills_r[head_slot] <= head_fills - 1'b1;
    end

    if (f_load) begin
      f_slot_r <= q_slot_r[f_ptr_r[SLOT_W-1:0]];
      f_word_r <= '0;
    end else if (rd_issue) begin
      f_word_r <= f_word_r + 1'b1;
    end
    ram_word_r <= ram_rdata;
    if (rd_d2_r) begin
      pf_word_r[pf_wr_r] <= ram_word_r;
    end

    if (start) begin
      cur_fill_r <= start_fill;
      cur_resync_r <= emit_resync;
      cur_count_r <= emit_count;
      cur_slot_r <= emit_slot;
      cur_group_ones_r <= seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(emit_count);
    end
    out_next_r <= seq_ops#(SEQ_W, SEQ_LOW_W)::increment(cur_count_r, cur_group_ones_r);
    if (out_load && emit) begin
      out_spec_r.power  <= emit_fill ? '0 : emit_word[BYTES_PER_WORD*emit_ch[2:0]+:POWER_W];
      out_spec_r.first  <= (emit_ch == '0);
      out_spec_r.last   <= emit_last;
      out_spec_r.fill   <= emit_fill;
      out_spec_r.resync <= emit_resync;
      out_spec_r.count  <= count_t'(emit_count);
      out_spec_r.beam   <= '0;
      out_spec_r.power_hi <= (!PAIRED || emit_fill) ? '0 :
          emit_word[BYTES_PER_WORD*{emit_ch[2:1], 1'b1}+:POWER_W];
      out_slot_r        <= emit_slot;
    end
  end

  assign o_spec_valid = out_valid_r;
  assign o_spec = out_spec_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  seq_groups_t cur_ones;  // group flags as they should be
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0] own_cur;  // slot being sent
  logic [SLOTS-1:0] own_out;  // slot of the last channel waiting at the output
  logic queue_distinct_ok;
  logic out_order_ok;
  logic fetch_ok;
  logic out_started_r;

  assign cur_ones = seq_ops#(SEQ_W, SEQ_LOW_W)::group_ones(cur_count_r);

  always_comb begin
    slot_queued = '0;
    for (int unsigned pos = 0; pos < SLOTS; pos++) begin
      if (QPTR_W'(pos) < QPTR_W'(q_wr_r - q_rd_r)) begin
        slot_queued[q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(pos)]] = 1'b1;
      end
    end
    own_cur = '0;
    own_out = '0;
    if (busy_out_r && !cur_fill_r) own_cur[cur_slot_r] = 1'b1;
    if (out_valid_r && out_data_r && out_spec_r.last) own_out[out_slot_r] = 1'b1;
  end

  // No slot sits twice in the queue
  always_comb begin
    queue_distinct_ok = 1'b1;
    for (int unsigned j = 0; j < SLOTS; j++) begin
      for (int unsigned k = j + 1; k < SLOTS; k++) begin
        if ((QPTR_W'(k) < QPTR_W'(q_wr_r - q_rd_r)) &&
            (q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(j)] == q_slot_r[SLOT_W'(q_rd_r)+SLOT_W'(k)])) begin
          queue_distinct_ok = 1'b0;
        end
      end
    end
  end

  // Data leave the output in number order
  assign out_order_ok = !(start && start_data) || !out_started_r || i_head_resync ||
      (i_head_count == out_next_r);

  // Words in the prefetch path are those fetched and not yet sent
  always_comb begin
    int cur_left;
    int expected;
    cur_left = (busy_out_r && !cur_fill_r) ? PAYLOAD_WORDS - 32'(out_ch_r[CH_W-1:3]) : 0;
    expected = 32'(QPTR_W'(f_ptr_r - q_rd_r)) * PAYLOAD_WORDS + cur_left -
        (f_active_r ? PAYLOAD_WORDS - 32'(f_word_r) : 0);
    fetch_ok = (32'(pf_count_r) + 32'(rd_d1_r) + 32'(rd_d2_r) == expected) &&
        (QPTR_W'(f_ptr_r - q_rd_r) <= QPTR_W'(q_wr_r - q_rd_r)) &&
        (32'(pf_count_r) + 32'(rd_d1_r) + 32'(rd_d2_r) <= PF_DEPTH);
    if (f_active_r) begin
      if (f_ptr_r == q_rd_r) begin
        if (!busy_out_r || cur_fill_r || (f_slot_r != cur_slot_r)) fetch_ok = 1'b0;
      end else if (f_slot_r != q_slot_r[SLOT_W'(f_ptr_r-1'b1)]) begin
        fetch_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_started_r <= 1'b0;
    end else if (start) begin
      out_started_r <= 1'b1;
    end
  end

  // One-expression forms, also taken by the formal proof
  a_queue_distinct_fv :
  assert property (@(posedge i_clk) !i_rst_n || queue_distinct_ok);
  a_queue_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || (32'(QPTR_W'(q_wr_r - q_rd_r)) <= SLOTS));
  a_fetch_fv :
  assert property (@(posedge i_clk) !i_rst_n || fetch_ok);
  a_prefetch_bound_fv :
  assert property (@(posedge i_clk) !i_rst_n || (32'(pf_count_r) <= PF_DEPTH));

  // Values formed a cycle late are not read in that cycle
  a_cur_groups_fv :
  assert property (@(posedge i_clk) !i_rst_n || !out_started_r || (cur_group_ones_r == cur_ones));
  a_out_next_fv :
  assert property (@(posedge i_clk) !i_rst_n || !out_started_r || out_stale_r ||
      (out_next_r == cur_count_r + 1'b1));
  a_out_settled_fv :
  assert property (@(posedge i_clk) !i_rst_n || !out_stale_r || !start);

  // Each number leaves once and in order: a data spectrum carries the count
  // after the one before it, unless it starts a new numbering.
  a_in_order_fv :
  assert property (@(posedge i_clk) !i_rst_n || out_order_ok);
  // Channel position of the output against the channel waiting in it
  a_last_idle_fv :
  assert property (@(posedge i_clk) !i_rst_n || !busy_out_r || !out_valid_r || !out_spec_r.last);
  a_idle_last_fv :
  assert property (@(posedge i_clk) !i_rst_n || busy_out_r || !out_valid_r || out_spec_r.last);
  a_pair_channel_fv :
  assert property (@(posedge i_clk) !i_rst_n || !PAIRED || !out_ch_r[0]);
  a_busy_channel_fv :
  assert property (@(posedge i_clk) !i_rst_n || !busy_out_r || (out_ch_r != '0));
  a_first_channel_fv :
  assert property (@(posedge i_clk) !i_rst_n || !busy_out_r || !out_valid_r || !out_spec_r.first ||
      (out_ch_r == CH_W'(CH_STEP)));
  a_first_is_data_fv :
  assert property (@(posedge i_clk) !i_rst_n || !start || out_started_r || start_data);

`ifndef FORMAL
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid && !i_spec_ready |=> o_spec_valid && $stable(
      o_spec
  ));
  a_fills_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&tail_fills_r));
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_spec_valid, ram_en}));
`endif

  if ((NCHAN % BYTES_PER_WORD != 0) || (NCHAN < 16) || (2 ** PAYLOAD_WORD_W != PAYLOAD_WORDS)) begin : g_bad_nchan
    $error("igz_prx_release: NCHAN must be a power of two of at least 16");
  end
`endif

endmodule
