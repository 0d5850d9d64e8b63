// Staging slots, batch tags and sweep order of the delay buffer.
module igz_dbuf_stage
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = FULL_NCHAN,
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1,
    localparam int unsigned NENG = NCHAN / CHAN_PER_BANK,
    localparam int unsigned CONTEXTS = BEAMS * TIERS,
    localparam int unsigned CIDX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned REGION_W = WORD_W - $clog2(BEAMS),
    localparam int unsigned BANKS_PER_STAGE = (NENG < 4) ? NENG : 4,
    localparam int unsigned STAGE_RAMS = NENG / BANKS_PER_STAGE,
    localparam int unsigned CPS_W = $clog2(BANKS_PER_STAGE * CHAN_PER_BANK),
    localparam int unsigned WORD_BITS = SAMP_PER_WORD * Q_W
) (
    input logic i_clk,
    input logic i_rst_n,
    // SAMPLES FROM RFI
    input logic i_samp_valid,
    output logic o_samp_ready,
    input samp_t i_samp,
    // STAGED BATCH
    output logic o_staged,
    output tags_t o_stage_tags,
    input logic i_sweep_start,
    output logic o_write_done,
    // PLAN
    /* verilator lint_off UNUSEDSIGNAL */  // tier regions only, at TIERS > 1
    input plan_t i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    // SWEPT REGION AND COPY
    output logic [CIDX_W-1:0] o_sweep_context,
    output logic [REGION_W-1:0] o_sweep_word,
    output logic [REGION_W-1:0] o_sweep_next,  // for the read checks
    output word_t o_sweep_base,
    output logic [REGION_W-1:0] o_sweep_mask,
    output logic o_copy_busy,
    output logic o_copy_write,
    output logic [CPS_W-1:0] o_copy_index,
    output logic [STAGE_RAMS-1:0][WORD_BITS-1:0] o_stage_word,
    // EVENTS
    output logic o_stall,
    output logic [BEAMS-1:0] o_slot_free
);

  // ==========================================================================
  // GEOMETRY
  // ==========================================================================
  localparam int unsigned SLOTS = STAGE_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned REGION_WORDS = WORDS / BEAMS;
  localparam int unsigned CPS = BANKS_PER_STAGE * CHAN_PER_BANK;  // channels per staging RAM
  localparam int unsigned STAGE_DEPTH = CONTEXTS * SLOTS * CPS;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);

  typedef logic [WORD_BITS-1:0] chan_word_t;
  typedef logic [CIDX_W-1:0] cidx_t;
  typedef logic [REGION_W-1:0] region_word_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ==========================================================================
  // STAGING INPUT
  // ==========================================================================
  logic take;
  logic [1:0] lane;
  logic batch_end;
  cidx_t in_context;
  slot_t in_slot;
  logic [CHAN_W-1:0] chan_r;
  slot_t fill_slot_r[CONTEXTS];
  slot_t head_slot_r[CONTEXTS];
  logic [CONTEXTS-1:0][SLOTS-1:0] staged_r;
  tags_t tags_r[CONTEXTS][SLOTS];
  logic [CONTEXTS-1:0] full_r;  // fill slot of the context is staged
  logic stall_r;
  logic live_r;
  cidx_t sweep_context;  // beam or tier of the batch in its sweep
  region_word_t sweep_word_r;  // word n of the sweep in its region
  region_word_t wr_word_r[CONTEXTS];  // next word of each region

  // Entries of the sample's context and of the swept one. With one context
  // they are indexed by a constant, so no read can pass the end of an array.
  logic in_full;  // every slot of the valid sample's context is staged
  logic in_restart;  // restart of the slot being filled so far
  slot_t sweep_head;  // slot of the batch in its sweep
  region_word_t sweep_next;  // next word of the swept context's region

  if (CONTEXTS > 1) begin : g_in_beam
    assign in_context = (TIERS > 1) ? cidx_t'(i_samp.tier) : cidx_t'(i_samp.beam);
    assign in_slot    = fill_slot_r[in_context];
    assign in_full    = i_samp_valid && full_r[in_context];
    assign in_restart = tags_r[in_context][in_slot].restart;
    assign sweep_head = head_slot_r[sweep_context];
    assign sweep_next = wr_word_r[sweep_context];
  end else begin : g_in_one
    assign in_context = '0;
    assign in_slot    = fill_slot_r[0];
    assign in_full    = full_r[0];
    assign in_restart = tags_r[0][in_slot].restart;
    assign sweep_head = head_slot_r[0];
    assign sweep_next = wr_word_r[0];
  end

  // Every beam or tier has its own slots. At BEAMS > 1 the credits at norm
  // keep a beam from filling its slots. Tiers get no credits, so a full tier
  // holds ready low and every sample behind it waits. The full flags are
  // registered to keep the path to ready short. The context of an invalid
  // sample is not looked at, so ready stays known after reset.
  assign lane = i_samp.t[1:0];
  assign o_samp_ready = live_r && !in_full;
  assign take = i_samp_valid && o_samp_ready;
  assign batch_end = take && i_samp.last && (lane == 2'd3);

  // Ready comes from this register, never from the reset pin, to keep the
  // reset net off every output path. It is low in reset and in the first cycle
  // after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_r <= '0;
    end else if (take) begin
      chan_r <= i_samp.last ? '0 : chan_r + 1'b1;
    end
  end

  // Batch tags come from channel 0 of each lane. With several beams the
  // epoch is taken from every lane, so the last lane's wins: a beam caught
  // mid-batch by a plan switch carries the new epoch from that lane on, and
  // the batch must be swept under the new plan.
  always_ff @(posedge i_clk) begin
    if (take && (chan_r == '0)) begin
      tags_r[in_context][in_slot].count[lane] <= i_samp.count;
      tags_r[in_context][in_slot].fill[lane]  <= i_samp.fill;
      if ((BEAMS > 1) || (lane == 2'd0)) begin
        tags_r[in_context][in_slot].epoch <= i_samp.epoch;
      end
      if (lane == 2'd0) begin
        tags_r[in_context][in_slot].t       <= {i_samp.t[TIME_W-1:2], 2'b00};
        tags_r[in_context][in_slot].beam    <= (BEAMS > 1) ? beam_t'(in_context) : '0;
        tags_r[in_context][in_slot].tier    <= i_samp.tier;
        tags_r[in_context][in_slot].restart <= i_samp.restart;
      end else begin
        tags_r[in_context][in_slot].restart <= in_restart | i_samp.restart;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
    end else begin
      stall_r <= i_samp_valid && !o_samp_ready;
    end
  end

  assign o_stall = stall_r;

  // ==========================================================================
  // STAGING RAMS
  // ==========================================================================
  logic                        copy_busy_r;
  logic                        copy_rd_r;
  logic       [     CPS_W-1:0] copy_index_r;
  logic                        copy_p1_r;
  logic       [     CPS_W-1:0] copy_index_p1_r;
  logic                        copy_p2_r;
  logic       [     CPS_W-1:0] copy_index_p2_r;
  logic                        write_done_r;
  chan_word_t [STAGE_RAMS-1:0] stage_rdata;
  chan_word_t [STAGE_RAMS-1:0] stage_word_r;

  for (genvar g = 0; g < STAGE_RAMS; g++) begin : g_stage
    logic                          wr_en;
    logic       [STAGE_ADDR_W-1:0] wr_addr;
    logic       [STAGE_ADDR_W-1:0] rd_addr;
    chan_word_t                    wr_mask;

    if (STAGE_RAMS > 1) begin : g_group
      assign wr_en = take && (chan_r[CHAN_W-1:CPS_W] == (CHAN_W - CPS_W)'(g));
    end else begin : g_single
      assign wr_en = take;
    end
    if (CONTEXTS > 1) begin : g_beam_addr
      assign wr_addr = {in_context, in_slot, chan_r[CPS_W-1:0]};
      assign rd_addr = {sweep_context, sweep_head, copy_index_r};
    end else begin : g_one_addr
      assign wr_addr = {in_slot, chan_r[CPS_W-1:0]};
      assign rd_addr = {sweep_head, copy_index_r};
    end
    assign wr_mask = chan_word_t'({Q_W{1'b1}}) << (Q_W * lane);

    igz_ram_2p #(
        .DEPTH(STAGE_DEPTH),
        .WIDTH(WORD_BITS)
    ) u_stage_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data({SAMP_PER_WORD{i_samp.q}}),
        .i_wr_mask(wr_mask),
        .i_rd_en  (copy_rd_r),
        .i_rd_addr(rd_addr),
        .o_rd_data(stage_rdata[g])
    );

    always_ff @(posedge i_clk) begin
      if (copy_p1_r) begin
        stage_word_r[g] <= stage_rdata[g];
      end
    end
  end

  // ==========================================================================
  // SLOT AND COPY CONTROL
  // ==========================================================================
  logic  [CONTEXTS-1:0][SLOTS-1:0] staged_nxt;
  slot_t                           fill_slot_nxt[CONTEXTS];
  logic  [CONTEXTS-1:0]            full_nxt;

  always_comb begin
    staged_nxt = staged_r;
    for (int b = 0; b < CONTEXTS; b++) begin
      fill_slot_nxt[b] = fill_slot_r[b];
    end
    if (batch_end) begin
      staged_nxt[in_context][in_slot] = 1'b1;
      fill_slot_nxt[in_context]       = in_slot + 1'b1;
    end
    if (write_done_r) begin
      staged_nxt[sweep_context][sweep_head] = 1'b0;
    end
    for (int b = 0; b < CONTEXTS; b++) begin
      full_nxt[b] = staged_nxt[b][fill_slot_nxt[b]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < CONTEXTS; b++) begin
        fill_slot_r[b] <= '0;
        head_slot_r[b] <= '0;
      end
      staged_r <= '0;
      full_r   <= '0;
    end else begin
      staged_r <= staged_nxt;
      full_r   <= full_nxt;
      for (int b = 0; b < CONTEXTS; b++) begin
        fill_slot_r[b] <= fill_slot_nxt[b];
      end
      if (write_done_r) begin
        head_slot_r[sweep_context] <= sweep_head + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_busy_r  <= 1'b0;
      copy_rd_r    <= 1'b0;
      copy_index_r <= '0;
      copy_p1_r    <= 1'b0;
      copy_p2_r    <= 1'b0;
      write_done_r <= 1'b0;
      for (int b = 0; b < CONTEXTS; b++) begin
        wr_word_r[b] <= '0;
      end
    end else begin
      if (i_sweep_start) begin
        copy_busy_r  <= 1'b1;
        copy_rd_r    <= 1'b1;
        copy_index_r <= '0;
      end else if (copy_rd_r) begin
        copy_rd_r    <= (copy_index_r != CPS_W'(CPS - 1));
        copy_index_r <= copy_index_r + 1'b1;
      end
      copy_p1_r    <= copy_rd_r;
      copy_p2_r    <= copy_p1_r;
      write_done_r <= copy_p1_r && (copy_index_p1_r == CPS_W'(CPS - 1));
      if (write_done_r) begin
        copy_busy_r              <= 1'b0;
        wr_word_r[sweep_context] <= sweep_word_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    copy_index_p1_r <= copy_index_r;
    copy_index_p2_r <= copy_index_p1_r;
  end

  assign o_write_done = write_done_r;

  // ==========================================================================
  // SWEEP CHOICE
  // ==========================================================================
  if (BEAMS > 1) begin : g_choice
    logic  [BEAMS-1:0] ready_beam;  // head batch staged
    logic  [BEAMS-1:0] head_epoch;
    logic  [BEAMS-1:0] due;
    logic              front_waiting;
    cidx_t             rr_pick;
    logic              pick_valid_r;
    cidx_t             pick_r;
    cidx_t             last_beam_r;
    logic              front_epoch_r;  // epoch being swept
    logic  [BEAMS-1:0] slot_free_r;

    // Old-epoch batches first. Every batch staged after a plan switch
    // carries the new epoch, and all old-epoch batches are staged before the
    // first new one, so a head batch of the front epoch is always older.
    always_comb begin
      for (int b = 0; b < BEAMS; b++) begin
        ready_beam[b] = staged_r[b][head_slot_r[b]];
        head_epoch[b] = tags_r[b][head_slot_r[b]].epoch;
      end
      // Formatting is off for these two lines, because the formatter writes
      // the XOR as "^{", which reads as a reduction.
      // verilog_format: off
      front_waiting = |(ready_beam & ~(head_epoch ^ {BEAMS{front_epoch_r}}));
      due = ready_beam & (front_waiting ? ~(head_epoch ^ {BEAMS{front_epoch_r}}) : '1);
      // verilog_format: on
    end

    // Round robin from the beam after the last one swept
    always_comb begin
      rr_pick = last_beam_r;
      for (int step = BEAMS; step >= 1; step--) begin
        if (due[cidx_t'(32'(last_beam_r)+32'(step))]) begin
          rr_pick = cidx_t'(32'(last_beam_r) + 32'(step));
        end
      end
    end

    cidx_t sweep_context_r;

    assign sweep_context = sweep_context_r;

    // The choice is held from the cycle it is shown until its sweep starts,
    // so the sequencer's tags and the copied slot are of the same batch. It
    // is made only between copies, once the swept slot has been freed.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pick_valid_r    <= 1'b0;
        pick_r          <= '0;
        last_beam_r     <= cidx_t'(BEAMS - 1);
        front_epoch_r   <= 1'b0;
        sweep_context_r <= '0;
      end else begin
        if (batch_end && (staged_r == '0)) begin
          front_epoch_r <= tags_r[in_context][in_slot].epoch;
        end
        if (i_sweep_start) begin
          pick_valid_r    <= 1'b0;
          last_beam_r     <= pick_r;
          sweep_context_r <= pick_r;
          front_epoch_r   <= o_stage_tags.epoch;
        end else if (!pick_valid_r && !copy_busy_r && (due != '0)) begin
          pick_valid_r <= 1'b1;
          pick_r       <= rr_pick;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sweep_start) begin
        sweep_word_r <= wr_word_r[pick_r];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_free_r <= '0;
      end else begin
        for (int b = 0; b < BEAMS; b++) begin
          slot_free_r[b] <= copy_p1_r && (copy_index_p1_r == CPS_W'(CPS - 1)) &&
              (sweep_context_r == cidx_t'(b));
        end
      end
    end

    assign o_staged     = pick_valid_r;
    assign o_stage_tags = tags_r[pick_r][head_slot_r[pick_r]];
    assign o_slot_free  = slot_free_r;

  end else if (TIERS > 1) begin : g_tier_choice
    localparam int unsigned ORDER_DEPTH = CONTEXTS * SLOTS;
    localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH + 1);

    cidx_t               order_r       [ORDER_DEPTH];  // tiers of the staged batches, oldest first
    logic  [ORDER_W-1:0] order_count_r;
    logic  [ORDER_W-2:0] push_index;
    cidx_t               front;

    // Batches are swept in the order they complete. The tiers' passes of one
    // decimated sample arrive in ascending tier, and a switch never splits a
    // tier batch, so the old epoch's batches always come out first.
    assign front = order_r[0];
    assign push_index = (ORDER_W - 1)'(order_count_r - ORDER_W'(i_sweep_start));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        order_count_r <= '0;
      end else begin
        order_count_r <= order_count_r + ORDER_W'(batch_end) - ORDER_W'(i_sweep_start);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sweep_start) begin
        for (int i = 0; i < ORDER_DEPTH - 1; i++) begin
          order_r[i] <= order_r[i+1];
        end
      end
      if (batch_end) begin
        order_r[push_index] <= in_context;
      end
    end

    cidx_t sweep_context_r;

    assign sweep_context = sweep_context_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sweep_context_r <= '0;
      end else if (i_sweep_start) begin
        sweep_context_r <= front;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sweep_start) begin
        sweep_word_r <= wr_word_r[front];
      end
    end

    assign o_staged     = (order_count_r != '0) && !copy_busy_r;
    assign o_stage_tags = tags_r[front][head_slot_r[front]];
    assign o_slot_free  = '0;

  end else begin : g_one_choice
    assign sweep_context = '0;

    always_ff @(posedge i_clk) begin
      if (i_sweep_start) begin
        sweep_word_r <= wr_word_r[0];
      end
    end

    assign o_staged     = staged_r[0][head_slot_r[0]] && !copy_busy_r;
    assign o_stage_tags = tags_r[0][head_slot_r[0]];
    assign o_slot_free  = '0;
  end

  // ==========================================================================
  // TIER REGIONS
  // ==========================================================================
  // A tier's region starts at its base word and holds a power of two of
  // words, so its word index wraps under a mask. Bases and masks follow the
  // plan of the swept batch's epoch. They are taken from the shadow plan at
  // the first sweep of a new epoch, which then still holds the plan being
  // switched to.
  word_t        sweep_base;
  region_word_t sweep_mask;

  if (TIERS > 1) begin : g_regions
    word_t        [TIERS-1:0] base_r;
    region_word_t [TIERS-1:0] mask_r;
    logic                     table_valid_r;
    logic                     table_epoch_r;
    logic                     new_epoch;
    tier_t                    offer_tier;
    word_t                    sweep_base_r;
    region_word_t             sweep_mask_r;

    assign new_epoch  = !table_valid_r || (o_stage_tags.epoch != table_epoch_r);
    assign offer_tier = o_stage_tags.tier;
    assign sweep_base = sweep_base_r;
    assign sweep_mask = sweep_mask_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        table_valid_r <= 1'b0;
        table_epoch_r <= 1'b0;
      end else if (i_sweep_start) begin
        table_valid_r <= 1'b1;
        table_epoch_r <= o_stage_tags.epoch;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sweep_start && new_epoch) begin
        for (int k = 0; k < TIERS; k++) begin
          base_r[k] <= i_plan.tier[k].word_base;
          mask_r[k] <= region_word_t'(i_plan.tier[k].region[TIER_REGION_W-1:2] - 1'b1);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sweep_start) begin
        if (new_epoch) begin
          sweep_base_r <= i_plan.tier[offer_tier].word_base;
          sweep_mask_r <= region_word_t'(i_plan.tier[offer_tier].region[TIER_REGION_W-1:2] - 1'b1);
        end else begin
          sweep_base_r <= base_r[offer_tier];
          sweep_mask_r <= mask_r[offer_tier];
        end
      end
    end
  end else begin : g_no_regions
    assign sweep_base = '0;
    assign sweep_mask = region_word_t'(REGION_WORDS - 1);
  end

  // ==========================================================================
  // OUTPUTS TO THE DELAY LINES
  // ==========================================================================
  assign o_sweep_context = sweep_context;
  assign o_sweep_word = sweep_word_r;
  assign o_sweep_next = sweep_next;
  assign o_sweep_base = sweep_base;
  assign o_sweep_mask = sweep_mask;
  assign o_copy_busy = copy_busy_r;
  assign o_copy_write = copy_p2_r;
  assign o_copy_index = copy_index_p2_r;
  assign o_stage_word = stage_word_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  a_sweep_start_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_start |-> o_staged);

  // Old-epoch batches first. Each flip of the epoch in the sample stream
  // starts a plan generation, and a batch belongs to the generation of the
  // epoch it carries when staged. Once a sweep has started, no batch of an
  // earlier generation than the latest sweep's may be or become staged, in
  // any beam or tier.
  int stream_gen_r;  // plan generations seen in the samples
  logic stream_epoch_r;
  logic stream_seen_r;
  int sweep_gen_r;
  logic swept_r;
  int offer_gen;
  int floor_gen;
  logic old_staged;
  int slot_gen_r[CONTEXTS][SLOTS];

  if (CONTEXTS > 1) begin : g_offer_beam
    cidx_t offer_beam;

    assign offer_beam = (TIERS > 1) ? cidx_t'(o_stage_tags.tier) : cidx_t'(o_stage_tags.beam);
    assign offer_gen  = slot_gen_r[offer_beam][head_slot_r[offer_beam]];
  end else begin : g_offer_one
    assign offer_gen = slot_gen_r[0][head_slot_r[0]];
  end

  assign floor_gen = i_sweep_start ? offer_gen : sweep_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_gen_r   <= 0;
      stream_epoch_r <= 1'b0;
      stream_seen_r  <= 1'b0;
      sweep_gen_r    <= 0;
      swept_r        <= 1'b0;
    end else begin
      if (take && (chan_r == '0)) begin
        stream_epoch_r <= i_samp.epoch;
        stream_seen_r  <= 1'b1;
        if (stream_seen_r && (i_samp.epoch != stream_epoch_r)) begin
          stream_gen_r <= stream_gen_r + 1;
        end
      end
      if (i_sweep_start) begin
        sweep_gen_r <= offer_gen;
        swept_r     <= 1'b1;
      end
    end
  end

  // The tag epoch of a staged batch is either the stream's or the one before
  always_ff @(posedge i_clk) begin
    if (batch_end) begin
      slot_gen_r[in_context][in_slot] <= (tags_r[in_context][in_slot].epoch == stream_epoch_r) ?
          stream_gen_r : stream_gen_r - 1;
    end
  end

  always_comb begin
    old_staged = 1'b0;
    for (int b = 0; b < CONTEXTS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (staged_r[b][s] && (slot_gen_r[b][s] < floor_gen)) begin
          old_staged = 1'b1;
        end
      end
    end
  end

  a_old_epoch_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sweep_start || swept_r) |-> !old_staged)
  else $error("igz_dbuf: a batch of an older epoch is staged after a newer epoch's sweep started");

  a_samp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_samp_valid));

  // The offer may change while reset is low, because nothing is taken then
  a_samp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_samp_valid && !o_samp_ready |=> !i_rst_n || (i_samp_valid && $stable(
      i_samp
  )));

  a_samp_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_samp.first == (chan_r == '0)));

  // A context's samples come in lane order, and a sample's channels are not
  // split by another context's
  logic  [1:0] expect_lane_r[CONTEXTS];
  cidx_t       samp_beam_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < CONTEXTS; b++) begin
        expect_lane_r[b] <= '0;
      end
    end else if (take && i_samp.last) begin
      expect_lane_r[in_context] <= expect_lane_r[in_context] + 1'b1;
    end
    if (take && (chan_r == '0)) begin
      samp_beam_r <= in_context;
    end
  end

  a_samp_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (lane == expect_lane_r[in_context]))
  else
    $error(
        "igz_dbuf: context %0d lane %0d where lane %0d was due",
        in_context,
        lane,
        expect_lane_r[in_context]
    );

  a_samp_beam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && (chan_r != '0) |-> (in_context == samp_beam_r));

  a_samp_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_samp_valid |-> (32'(i_samp.beam) < BEAMS));

  a_samp_tier_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_samp_valid |-> (32'(i_samp.tier) < TIERS));

  a_samp_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_samp.last == (chan_r == CHAN_W'(NCHAN - 1))));

  a_write_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_done_r |=> !write_done_r);

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_samp_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !take);

  // SWEEP CHOICE CHECKS
  if (BEAMS > 1) begin : g_assert_choice
    a_pick_staged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_choice.pick_valid_r |-> g_choice.ready_beam[g_choice.pick_r] && !copy_busy_r);

    a_pick_beam :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_choice.pick_valid_r |-> (o_stage_tags.beam == beam_t'(g_choice.pick_r)));

    // Every slot freed is announced once
    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (|g_choice.slot_free_r) == write_done_r);
  end else if (TIERS > 1) begin : g_assert_order
    a_order_front_staged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (g_tier_choice.order_count_r != '0) && !copy_busy_r |->
        staged_r[g_tier_choice.front][head_slot_r[g_tier_choice.front]]);

    a_order_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(g_tier_choice.order_count_r) <= CONTEXTS * SLOTS);

    a_order_tier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_staged |-> (o_stage_tags.tier == tier_t'(g_tier_choice.front)));
  end
`endif
`endif

endmodule
