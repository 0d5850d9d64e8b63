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
    input  word_t                         i_rd_word,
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
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned BANKS_PER_STAGE = (NENG < 4) ? NENG : 4;
  localparam int unsigned STAGE_RAMS = NENG / BANKS_PER_STAGE;
  localparam int unsigned CPS = BANKS_PER_STAGE * CHAN_PER_BANK;  // channels per staging RAM
  localparam int unsigned CPS_W = $clog2(CPS);
  localparam int unsigned STAGE_DEPTH = SLOTS * CPS;
  localparam int unsigned STAGE_ADDR_W = SLOT_W + CPS_W;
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

  // ==========================================================================
  // STAGING INPUT
  // ==========================================================================
  logic               take;
  logic  [       1:0] lane;
  logic               batch_end;
  logic  [CHAN_W-1:0] chan_r;
  logic  [SLOT_W-1:0] fill_slot_r;
  logic  [SLOT_W-1:0] head_slot_r;
  logic  [ SLOTS-1:0] staged_r;
  tags_t              tags_r      [SLOTS];
  logic               stall_r;
  logic               live_r;

  assign lane = i_samp.t[1:0];
  assign o_samp_ready = live_r && !staged_r[fill_slot_r];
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

  // Batch tags come from channel 0 of each lane
  always_ff @(posedge i_clk) begin
    if (take && (chan_r == '0)) begin
      tags_r[fill_slot_r].count[lane] <= i_samp.count;
      tags_r[fill_slot_r].fill[lane]  <= i_samp.fill;
      if (lane == 2'd0) begin
        tags_r[fill_slot_r].t       <= {i_samp.t[TIME_W-1:2], 2'b00};
        tags_r[fill_slot_r].beam    <= i_samp.beam;
        tags_r[fill_slot_r].epoch   <= i_samp.epoch;
        tags_r[fill_slot_r].restart <= i_samp.restart;
      end else begin
        tags_r[fill_slot_r].restart <= tags_r[fill_slot_r].restart | i_samp.restart;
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
  assign o_slot_free = '0;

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
  word_t                       wr_word_r;
  chan_word_t [STAGE_RAMS-1:0] stage_rdata;
  chan_word_t [STAGE_RAMS-1:0] stage_word_r;

  for (genvar g = 0; g < STAGE_RAMS; g++) begin : g_stage
    logic                          wr_en;
    logic       [STAGE_ADDR_W-1:0] wr_addr;
    chan_word_t                    wr_mask;

    if (STAGE_RAMS > 1) begin : g_group
      assign wr_en = take && (chan_r[CHAN_W-1:CPS_W] == (CHAN_W - CPS_W)'(g));
    end else begin : g_single
      assign wr_en = take;
    end
    assign wr_addr = {fill_slot_r, chan_r[CPS_W-1:0]};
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
        .i_rd_addr({head_slot_r, copy_index_r}),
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_slot_r <= '0;
      head_slot_r <= '0;
      staged_r    <= '0;
    end else begin
      if (batch_end) begin
        staged_r[fill_slot_r] <= 1'b1;
        fill_slot_r           <= fill_slot_r + 1'b1;
      end
      if (write_done_r) begin
        staged_r[head_slot_r] <= 1'b0;
        head_slot_r           <= head_slot_r + 1'b1;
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
      wr_word_r    <= '0;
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
        copy_busy_r <= 1'b0;
        wr_word_r   <= wr_word_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    copy_index_p1_r <= copy_index_r;
    copy_index_p2_r <= copy_index_p1_r;
  end

  assign o_staged = staged_r[head_slot_r] && !copy_busy_r;
  assign o_stage_tags = tags_r[head_slot_r];
  assign o_write_done = write_done_r;

  // ==========================================================================
  // READ REQUESTS
  // ==========================================================================
  logic  [NENG-1:0][1:0] rd_en_r;  // [engine][EVEN, ODD]
  row_t  [NENG-1:0][1:0] rd_row_r;
  logic  [NENG-1:0][1:0] rd_offset_r;
  logic  [NENG-1:0]      rd_low_odd_r;  // first word of the window is odd
  logic                  rd_valid_r;
  side_t                 rd_side_r;

  for (genvar e = 0; e < NENG; e++) begin : g_req
    logic  [DELAY_W-1:0] start;
    word_t               first_word;
    logic  [ WORD_W-2:0] even_pair;  // word index over two
    logic  [ WORD_W-2:0] odd_pair;
    logic                aligned;

    assign start = {i_rd_word, 2'b00} - i_rd_delay[e];
    assign first_word = start[DELAY_W-1:2];
    assign even_pair = first_word[WORD_W-1:1] + (WORD_W - 1)'(first_word[0]);
    assign odd_pair = first_word[WORD_W-1:1];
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
      rd_row_r[e][EVEN] <= {even_pair, i_rd_side.round[ROUND_W-1:2]};
      rd_row_r[e][ODD]  <= {odd_pair, i_rd_side.round[ROUND_W-1:2]};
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
  logic [    NENG-1:0][1:0][ROW_BITS-1:0] bank_rdata;
  logic [    NENG-1:0][1:0]               bank_wr;
  logic                                   wr_odd;
  row_t                                   wr_row;
  logic [ROW_BITS-1:0]                    wr_mask;

  assign wr_odd  = wr_word_r[0];
  assign wr_row  = {wr_word_r[WORD_W-1:1], copy_index_p2_r[3:2]};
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

      assign bank_wr[e][side] = copy_p2_r && bank_hit && (wr_odd == side[0]);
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
  // Distance of every enabled read behind the last word written. The next
  // word to be written sits at distance WORDS - 1, so a live read is at most
  // WORDS - 2 behind.
  word_t last_word;
  logic  written_r;
  logic  read_live_ok;

  assign last_word = wr_word_r - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else if (write_done_r) begin
      written_r <= 1'b1;
    end
  end

  always_comb begin
    read_live_ok = 1'b1;
    for (int e = 0; e < NENG; e++) begin
      for (int side = 0; side < 2; side++) begin
        if (rd_en_r[e][side]) begin
          if (word_t'(last_word - {rd_row_r[e][side][ROW_W-1:2], side[0]}) > word_t'(WORDS - 2)) begin
            read_live_ok = 1'b0;
          end
          if (copy_busy_r || !written_r) begin
            read_live_ok = 1'b0;
          end
        end
      end
    end
  end

  // One-expression form, also taken by the formal proof
  a_read_live_fv :
  assert property (@(posedge i_clk) !i_rst_n || read_live_ok);

`ifndef FORMAL
  for (genvar e = 0; e < NENG; e++) begin : g_assert_bank
    for (genvar side = 0; side < 2; side++) begin : g_side
      a_read_live :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rd_en_r[e][side] |->
          written_r && !copy_busy_r &&
          (word_t'(last_word - {rd_row_r[e][side][ROW_W-1:2], 1'(side)}) <= word_t'(WORDS - 2)))
      else $error("igz_dbuf: engine %0d reads a word outside the live window", e);

      a_no_read_in_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_wr[e][side] && rd_en_r[e][side]));
    end
  end

  a_rd_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> (i_rd_word == last_word))
  else $error("igz_dbuf: read word %0d, last written %0d", i_rd_word, last_word);

  a_rd_outside_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !copy_busy_r && !i_sweep_start);

  a_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_rd_valid
  ) && (i_rd_valid -> !$isunknown(
      {i_rd_word, i_rd_delay, i_rd_side}
  )));

  a_sweep_start_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_start |-> o_staged);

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

  logic [1:0] expect_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_lane_r <= '0;
    end else if (take && i_samp.last) begin
      expect_lane_r <= expect_lane_r + 1'b1;
    end
  end

  a_samp_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (lane == expect_lane_r))
  else $error("igz_dbuf: lane %0d where lane %0d was due", lane, expect_lane_r);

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
