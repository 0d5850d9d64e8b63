// Batch staging and per-channel delay lines of the dedispersion engines.
module igz_dbuf
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN = FULL_NCHAN,
    parameter  int unsigned BEAMS = 1,
    localparam int unsigned NENG  = NCHAN / CHAN_PER_BANK
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // SAMPLES FROM RFI
    input  logic                          i_samp_valid,
    output logic                          o_samp_ready,
    input  samp_t                         i_samp,
    // STAGED BATCH
    output logic                          o_staged,
    output tags_t                         o_stage_tags,
    input  logic                          i_sweep_start,
    output logic                          o_write_done,
    // SWEEP READS
    input  logic                          i_rd_valid,
    input  logic  [NENG-1:0][DELAY_W-1:0] i_rd_delay,
    input  side_t                         i_rd_side,
    output logic                          o_win_valid,
    output logic  [NENG-1:0][       15:0] o_win,
    output side_t                         o_win_side,
    // EVENTS
    output logic                          o_stall,
    output logic  [BEAMS-1:0]             o_slot_free
);

  // ==========================================================================
  // GEOMETRY
  // ==========================================================================
  localparam int unsigned SLOTS = STAGE_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BEAM_BITS = $clog2(BEAMS);  // 0 at one beam
  localparam int unsigned BIDX_W = (BEAMS > 1) ? BEAM_BITS : 1;
  localparam int unsigned REGION_W = WORD_W - BEAM_BITS;  // word index in a beam's region
  localparam int unsigned REGION_WORDS = WORDS / BEAMS;
  localparam int unsigned BANKS_PER_STAGE = (NENG < 4) ? NENG : 4;
  localparam int unsigned STAGE_RAMS = NENG / BANKS_PER_STAGE;
  localparam int unsigned CPS = BANKS_PER_STAGE * CHAN_PER_BANK;  // channels per staging RAM
  localparam int unsigned CPS_W = $clog2(CPS);
  localparam int unsigned STAGE_DEPTH = BEAMS * SLOTS * CPS;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned WORD_BITS = SAMP_PER_WORD * Q_W;
  localparam int unsigned CHAN_PER_ROW = 4;
  localparam int unsigned ROW_BITS = CHAN_PER_ROW * WORD_BITS;
  localparam int unsigned BANK_ROWS = (WORDS / 2) * (CHAN_PER_BANK / CHAN_PER_ROW);
  localparam int unsigned ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned BANK_SEL_W = (BANKS_PER_STAGE > 1) ? $clog2(BANKS_PER_STAGE) : 1;
  localparam int unsigned EVEN = 0;
  localparam int unsigned ODD = 1;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WORD_BITS-1:0] chan_word_t;
  typedef logic [BIDX_W-1:0] bidx_t;
  typedef logic [REGION_W-1:0] region_word_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Bank word of a region word, and the same over two: the beam sits above
  // the region index
  function automatic word_t bank_word(bidx_t beam, region_word_t word);
    if (BEAMS > 1) begin
      bank_word = word_t'((32'(beam) << REGION_W) | 32'(word));
    end else begin
      bank_word = word_t'(word);
    end
  endfunction

  function automatic logic [WORD_W-2:0] bank_pair(bidx_t beam, logic [REGION_W-2:0] pair);
    if (BEAMS > 1) begin
      bank_pair = (WORD_W - 1)'((32'(beam) << (REGION_W - 1)) | 32'(pair));
    end else begin
      bank_pair = (WORD_W - 1)'(pair);
    end
  endfunction

  // ==========================================================================
  // STAGING INPUT
  // ==========================================================================
  logic                            take;
  logic  [        1:0]             lane;
  logic                            batch_end;
  bidx_t                           in_beam;
  slot_t                           in_slot;
  logic  [ CHAN_W-1:0]             chan_r;
  slot_t                           fill_slot_r [BEAMS];
  slot_t                           head_slot_r [BEAMS];
  logic  [  BEAMS-1:0][SLOTS-1:0]  staged_r;
  tags_t                           tags_r      [BEAMS][SLOTS];
  logic  [  BEAMS-1:0]             full_r;  // fill slot of the beam is staged
  logic                            stall_r;
  logic                            live_r;
  bidx_t                           sweep_beam_r;  // beam of the batch in its sweep
  region_word_t                    sweep_word_r;  // word n of the sweep in its region
  region_word_t                    wr_word_r   [BEAMS];  // next word of each region

  // Entries of the sample's beam and of the swept beam. With one beam they
  // are indexed by a constant, so no read can pass the end of an array.
  logic         in_full;  // every slot of the valid sample's beam is staged
  logic         in_restart;  // restart of the slot being filled so far
  slot_t        sweep_head;  // slot of the batch in its sweep
  region_word_t sweep_next;  // next word of the swept beam's region

  if (BEAMS > 1) begin : g_in_beam
    assign in_beam    = bidx_t'(i_samp.beam);
    assign in_slot    = fill_slot_r[in_beam];
    assign in_full    = i_samp_valid && full_r[in_beam];
    assign in_restart = tags_r[in_beam][in_slot].restart;
    assign sweep_head = head_slot_r[sweep_beam_r];
    assign sweep_next = wr_word_r[sweep_beam_r];
  end else begin : g_in_one
    assign in_beam    = '0;
    assign in_slot    = fill_slot_r[0];
    assign in_full    = full_r[0];
    assign in_restart = tags_r[0][in_slot].restart;
    assign sweep_head = head_slot_r[0];
    assign sweep_next = wr_word_r[0];
  end

  // Every beam has its own slots, so a full beam holds back only its own
  // samples. Credits at norm keep this from happening in operation. The
  // full flags are registered to keep the path from the sample's beam to
  // ready short. The beam of an invalid sample is not looked at, so ready
  // stays known while the input holds unwritten data after reset.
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
      tags_r[in_beam][in_slot].count[lane] <= i_samp.count;
      tags_r[in_beam][in_slot].fill[lane]  <= i_samp.fill;
      if ((BEAMS > 1) || (lane == 2'd0)) begin
        tags_r[in_beam][in_slot].epoch <= i_samp.epoch;
      end
      if (lane == 2'd0) begin
        tags_r[in_beam][in_slot].t       <= {i_samp.t[TIME_W-1:2], 2'b00};
        tags_r[in_beam][in_slot].beam    <= beam_t'(in_beam);
        tags_r[in_beam][in_slot].restart <= i_samp.restart;
      end else begin
        tags_r[in_beam][in_slot].restart <= in_restart | i_samp.restart;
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
    if (BEAMS > 1) begin : g_beam_addr
      assign wr_addr = {in_beam, in_slot, chan_r[CPS_W-1:0]};
      assign rd_addr = {sweep_beam_r, sweep_head, copy_index_r};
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
  logic  [BEAMS-1:0][SLOTS-1:0] staged_nxt;
  slot_t                        fill_slot_nxt[BEAMS];
  logic  [BEAMS-1:0]            full_nxt;

  always_comb begin
    staged_nxt = staged_r;
    for (int b = 0; b < BEAMS; b++) begin
      fill_slot_nxt[b] = fill_slot_r[b];
    end
    if (batch_end) begin
      staged_nxt[in_beam][in_slot] = 1'b1;
      fill_slot_nxt[in_beam]       = in_slot + 1'b1;
    end
    if (write_done_r) begin
      staged_nxt[sweep_beam_r][sweep_head] = 1'b0;
    end
    for (int b = 0; b < BEAMS; b++) begin
      full_nxt[b] = staged_nxt[b][fill_slot_nxt[b]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        fill_slot_r[b] <= '0;
        head_slot_r[b] <= '0;
      end
      staged_r <= '0;
      full_r   <= '0;
    end else begin
      staged_r <= staged_nxt;
      full_r   <= full_nxt;
      for (int b = 0; b < BEAMS; b++) begin
        fill_slot_r[b] <= fill_slot_nxt[b];
      end
      if (write_done_r) begin
        head_slot_r[sweep_beam_r] <= sweep_head + 1'b1;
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
      for (int b = 0; b < BEAMS; b++) begin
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
        copy_busy_r             <= 1'b0;
        wr_word_r[sweep_beam_r] <= sweep_word_r + 1'b1;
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
    bidx_t             rr_pick;
    logic              pick_valid_r;
    bidx_t             pick_r;
    bidx_t             last_beam_r;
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
      front_waiting = |(ready_beam & ~(head_epoch ^ {BEAMS{front_epoch_r}}));
      due = ready_beam & (front_waiting ? ~(head_epoch ^ {BEAMS{front_epoch_r}}) : '1);
    end

    // Round robin from the beam after the last one swept
    always_comb begin
      rr_pick = last_beam_r;
      for (int step = BEAMS; step >= 1; step--) begin
        if (due[bidx_t'(32'(last_beam_r) + 32'(step))]) begin
          rr_pick = bidx_t'(32'(last_beam_r) + 32'(step));
        end
      end
    end

    // The choice is held from the cycle it is shown until its sweep starts,
    // so the sequencer's tags and the copied slot are of the same batch. It
    // is made only between copies, once the swept slot has been freed.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pick_valid_r  <= 1'b0;
        pick_r        <= '0;
        last_beam_r   <= bidx_t'(BEAMS - 1);
        front_epoch_r <= 1'b0;
        sweep_beam_r  <= '0;
      end else begin
        if (batch_end && (staged_r == '0)) begin
          front_epoch_r <= tags_r[in_beam][in_slot].epoch;
        end
        if (i_sweep_start) begin
          pick_valid_r  <= 1'b0;
          last_beam_r   <= pick_r;
          sweep_beam_r  <= pick_r;
          front_epoch_r <= o_stage_tags.epoch;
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
          slot_free_r[b] <= copy_p1_r && (copy_index_p1_r == CPS_W'(CPS - 1)) && (sweep_beam_r == bidx_t'(b));
        end
      end
    end

    assign o_staged     = pick_valid_r;
    assign o_stage_tags = tags_r[pick_r][head_slot_r[pick_r]];
    assign o_slot_free  = slot_free_r;

`ifndef SYNTHESIS
`ifndef FORMAL
    a_pick_staged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> ready_beam[pick_r] && !copy_busy_r);

    a_pick_beam :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> (o_stage_tags.beam == beam_t'(pick_r)));

    // Every slot freed is announced once
    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|slot_free_r) == write_done_r);
`endif
`endif
  end else begin : g_one_choice
    assign sweep_beam_r = '0;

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
  // READ REQUESTS
  // ==========================================================================
  logic  [NENG-1:0][1:0] rd_en_r;  // [engine][EVEN, ODD]
  row_t  [NENG-1:0][1:0] rd_row_r;
  logic  [NENG-1:0][1:0] rd_offset_r;
  logic  [NENG-1:0]      rd_low_odd_r;  // first word of the window is odd
  logic                  rd_valid_r;
  side_t                 rd_side_r;

  // A region holds DEPTH / BEAMS samples, so the window start wraps in it
  for (genvar e = 0; e < NENG; e++) begin : g_req
    logic         [REGION_W+1:0] start;
    region_word_t                first_word;
    logic         [REGION_W-2:0] even_pair;  // word index over two
    logic         [REGION_W-2:0] odd_pair;
    logic                        aligned;

    assign start = {sweep_word_r, 2'b00} - i_rd_delay[e][REGION_W+1:0];
    assign first_word = start[REGION_W+1:2];
    assign even_pair = first_word[REGION_W-1:1] + (REGION_W - 1)'(first_word[0]);
    assign odd_pair = first_word[REGION_W-1:1];
    assign aligned = (start[1:0] == 2'd0);

    // An aligned window needs only its first word, so the other RAM stays off
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_en_r[e] <= '0;
      end else begin
        rd_en_r[e][EVEN] <= i_rd_valid && (!first_word[0] || !aligned);
        rd_en_r[e][ODD]  <= i_rd_valid && (first_word[0] || !aligned);
      end
    end

    always_ff @(posedge i_clk) begin
      rd_row_r[e][EVEN] <= {bank_pair(sweep_beam_r, even_pair), i_rd_side.round[ROUND_W-1:2]};
      rd_row_r[e][ODD]  <= {bank_pair(sweep_beam_r, odd_pair), i_rd_side.round[ROUND_W-1:2]};
      rd_offset_r[e]    <= start[1:0];
      rd_low_odd_r[e]   <= first_word[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_side_r <= i_rd_side;
  end

  // ==========================================================================
  // BANKS
  // ==========================================================================
  logic  [    NENG-1:0][1:0][ROW_BITS-1:0] bank_rdata;
  logic  [    NENG-1:0][1:0]               bank_wr;
  word_t                                   wr_word;
  row_t                                    wr_row;
  logic  [ROW_BITS-1:0]                    wr_mask;

  assign wr_word = bank_word(sweep_beam_r, sweep_word_r);
  assign wr_row  = {wr_word[WORD_W-1:1], copy_index_p2_r[3:2]};
  assign wr_mask = ROW_BITS'({WORD_BITS{1'b1}}) << (WORD_BITS * copy_index_p2_r[1:0]);

  for (genvar e = 0; e < NENG; e++) begin : g_bank
    localparam int unsigned GROUP = e / BANKS_PER_STAGE;
    localparam int unsigned BANK_IN_GROUP = e % BANKS_PER_STAGE;
    logic bank_hit;

    if (BANKS_PER_STAGE > 1) begin : g_sel
      assign bank_hit = (copy_index_p2_r[CPS_W-1:4] == BANK_SEL_W'(BANK_IN_GROUP));
    end else begin : g_one
      assign bank_hit = 1'b1;
    end

    for (genvar side = 0; side < 2; side++) begin : g_side
      logic en;
      row_t addr;

      assign bank_wr[e][side] = copy_p2_r && bank_hit && (wr_word[0] == side[0]);
      assign en = bank_wr[e][side] || rd_en_r[e][side];
      assign addr = bank_wr[e][side] ? wr_row : rd_row_r[e][side];

      igz_ram_1p #(
          .DEPTH(BANK_ROWS),
          .WIDTH(ROW_BITS)
      ) u_bank_ram (
          .i_clk  (i_clk),
          .i_en   (en),
          .i_we   (bank_wr[e][side]),
          .i_addr (addr),
          .i_wdata({CHAN_PER_ROW{stage_word_r[GROUP]}}),
          .i_wmask(wr_mask),
          .o_rdata(bank_rdata[e][side])
      );
    end
  end

  // ==========================================================================
  // READ PIPELINE
  // ==========================================================================
  logic                                 rd_valid_p2_r;
  side_t                                rd_side_p2_r;
  logic  [NENG-1:0][ 1:0]               rd_en_p2_r;
  logic  [NENG-1:0][ 1:0]               rd_offset_p2_r;
  logic  [NENG-1:0]                     rd_low_odd_p2_r;
  logic                                 rd_valid_p3_r;
  side_t                                rd_side_p3_r;
  logic  [NENG-1:0][ 1:0]               rd_offset_p3_r;
  logic  [NENG-1:0]                     rd_low_odd_p3_r;
  logic  [NENG-1:0][ 1:0][ROW_BITS-1:0] row_data_r;
  logic                                 win_valid_r;
  side_t                                win_side_r;
  logic  [NENG-1:0][15:0]               win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_p2_r <= 1'b0;
      rd_valid_p3_r <= 1'b0;
      win_valid_r   <= 1'b0;
    end else begin
      rd_valid_p2_r <= rd_valid_r;
      rd_valid_p3_r <= rd_valid_p2_r;
      win_valid_r   <= rd_valid_p3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_side_p2_r    <= rd_side_r;
    rd_en_p2_r      <= rd_en_r;
    rd_offset_p2_r  <= rd_offset_r;
    rd_low_odd_p2_r <= rd_low_odd_r;
    rd_side_p3_r    <= rd_side_p2_r;
    rd_offset_p3_r  <= rd_offset_p2_r;
    rd_low_odd_p3_r <= rd_low_odd_p2_r;
    win_side_r      <= rd_side_p3_r;
  end

  // RAM outputs go straight into these registers
  for (genvar e = 0; e < NENG; e++) begin : g_capture
    for (genvar side = 0; side < 2; side++) begin : g_side
      always_ff @(posedge i_clk) begin
        if (rd_en_p2_r[e][side]) begin
          row_data_r[e][side] <= bank_rdata[e][side];
        end
      end
    end
  end

  // Channel select and window alignment
  for (genvar e = 0; e < NENG; e++) begin : g_align
    chan_word_t                   even_chan;
    chan_word_t                   odd_chan;
    logic       [2*WORD_BITS-1:0] pair;

    assign even_chan = row_data_r[e][EVEN][WORD_BITS*rd_side_p3_r.round[1:0]+:WORD_BITS];
    assign odd_chan = row_data_r[e][ODD][WORD_BITS*rd_side_p3_r.round[1:0]+:WORD_BITS];
    assign pair = rd_low_odd_p3_r[e] ? {even_chan, odd_chan} : {odd_chan, even_chan};

    always_ff @(posedge i_clk) begin
      if (rd_valid_p3_r) begin
        win_r[e] <= pair[Q_W*rd_offset_p3_r[e]+:WORD_BITS];
      end
    end
  end

  assign o_win_valid = win_valid_r;
  assign o_win = win_r;
  assign o_win_side = win_side_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Distance of every enabled read behind the last word written in the swept
  // beam's region. The next word to be written there sits at distance
  // REGION_WORDS - 1, so a live read is at most REGION_WORDS - 2 behind. The
  // read must also lie in that region and be in a region written since reset.
  region_word_t             last_word;
  logic         [BEAMS-1:0] written_r;
  logic                     read_live_ok;
  logic                     write_own_ok;

  assign last_word = sweep_next - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (write_done_r) begin
      written_r[sweep_beam_r] <= 1'b1;
    end
  end

  always_comb begin
    read_live_ok = 1'b1;
    for (int e = 0; e < NENG; e++) begin
      for (int side = 0; side < 2; side++) begin
        word_t read_word;
        read_word = {rd_row_r[e][side][ROW_W-1:2], side[0]};
        if (rd_en_r[e][side]) begin
          if (read_word != bank_word(sweep_beam_r, region_word_t'(read_word))) begin
            read_live_ok = 1'b0;
          end
          if (region_word_t'(last_word - region_word_t'(read_word)) > region_word_t'(REGION_WORDS - 2)) begin
            read_live_ok = 1'b0;
          end
          if (copy_busy_r || !written_r[sweep_beam_r]) begin
            read_live_ok = 1'b0;
          end
        end
      end
    end
  end

  // A write goes to the swept beam's region at its write pointer
  always_comb begin
    write_own_ok = 1'b1;
    for (int e = 0; e < NENG; e++) begin
      for (int side = 0; side < 2; side++) begin
        if (bank_wr[e][side]) begin
          if ({wr_row[ROW_W-1:2], side[0]} != bank_word(sweep_beam_r, sweep_next)) begin
            write_own_ok = 1'b0;
          end
          if (!copy_busy_r) begin
            write_own_ok = 1'b0;
          end
        end
      end
    end
  end

  // One-expression forms, also taken by the formal proofs
  a_read_live_fv :
  assert property (@(posedge i_clk) !i_rst_n || read_live_ok);

  a_write_own_fv :
  assert property (@(posedge i_clk) !i_rst_n || write_own_ok);

`ifndef FORMAL
  for (genvar e = 0; e < NENG; e++) begin : g_assert_bank
    for (genvar side = 0; side < 2; side++) begin : g_side
      word_t read_word;

      assign read_word = {rd_row_r[e][side][ROW_W-1:2], 1'(side)};

      a_read_live :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rd_en_r[e][side] |->
          written_r[sweep_beam_r] && !copy_busy_r &&
          (region_word_t'(last_word - region_word_t'(read_word)) <= region_word_t'(REGION_WORDS - 2)))
      else $error("igz_dbuf: engine %0d reads a word outside the live window", e);

      a_read_own_region :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rd_en_r[e][side] |-> (read_word == bank_word(sweep_beam_r, region_word_t'(read_word))))
      else $error("igz_dbuf: engine %0d reads word %0d outside region %0d", e, read_word, sweep_beam_r);

      a_no_read_in_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_wr[e][side] && rd_en_r[e][side]));
    end
  end

  // Accepted plans keep every delay inside a region
  for (genvar e = 0; e < NENG; e++) begin : g_assert_delay
    a_delay_in_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid |-> (32'(i_rd_delay[e]) + DELAY_MARGIN <= DEPTH / BEAMS))
    else $error("igz_dbuf: engine %0d delay %0d beyond the region", e, i_rd_delay[e]);
  end

  a_rd_outside_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !copy_busy_r && !i_sweep_start);

  a_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_rd_valid
  ) && (i_rd_valid -> !$isunknown(
      {i_rd_delay, i_rd_side}
  )));

  a_sweep_start_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_start |-> o_staged);

  // Old-epoch batches first. Each flip of the epoch in the sample stream
  // starts a plan generation, and a batch belongs to the generation of the
  // epoch it carries when staged. Once a sweep has started, no batch of an
  // earlier generation than the latest sweep's may be or become staged, in
  // any beam.
  int   stream_gen_r;  // plan generations seen in the samples
  logic stream_epoch_r;
  logic stream_seen_r;
  int   slot_gen_r     [BEAMS][SLOTS];
  int   sweep_gen_r;
  logic swept_r;
  int   offer_gen;
  int   floor_gen;
  logic old_staged;

  if (BEAMS > 1) begin : g_offer_beam
    bidx_t offer_beam;

    assign offer_beam = bidx_t'(o_stage_tags.beam);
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
      slot_gen_r[in_beam][in_slot] <= (tags_r[in_beam][in_slot].epoch == stream_epoch_r) ?
          stream_gen_r : stream_gen_r - 1;
    end
  end

  always_comb begin
    old_staged = 1'b0;
    for (int b = 0; b < BEAMS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (staged_r[b][s] && (slot_gen_r[b][s] < floor_gen)) begin
          old_staged = 1'b1;
        end
      end
    end
  end

  a_old_epoch_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_sweep_start || swept_r) |-> !old_staged)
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (i_samp.first == (chan_r == '0)));

  // A beam's samples come in lane order, and a sample's channels are not
  // split by another beam's
  logic  [1:0] expect_lane_r[BEAMS];
  bidx_t       samp_beam_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        expect_lane_r[b] <= '0;
      end
    end else if (take && i_samp.last) begin
      expect_lane_r[in_beam] <= expect_lane_r[in_beam] + 1'b1;
    end
    if (take && (chan_r == '0)) begin
      samp_beam_r <= in_beam;
    end
  end

  a_samp_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (lane == expect_lane_r[in_beam]))
  else $error("igz_dbuf: beam %0d lane %0d where lane %0d was due", in_beam, lane, expect_lane_r[in_beam]);

  a_samp_beam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && (chan_r != '0) |-> (in_beam == samp_beam_r));

  a_samp_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_samp_valid |-> (32'(i_samp.beam) < BEAMS));

  a_samp_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_samp.last == (chan_r == CHAN_W'(NCHAN - 1))));

  a_write_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_done_r |=> !write_done_r);

  a_win_side_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_valid_r |-> !$isunknown(win_side_r));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_samp_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !take);
`endif
`endif

endmodule
