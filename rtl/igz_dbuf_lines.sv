// Delay-line banks and window reads of the delay buffer.
module igz_dbuf_lines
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
    // SWEPT REGION AND COPY
    input logic [CIDX_W-1:0] i_sweep_context,
    input logic [REGION_W-1:0] i_sweep_word,
    input logic [REGION_W-1:0] i_sweep_next,  // for the read checks
    input word_t i_sweep_base,
    input logic [REGION_W-1:0] i_sweep_mask,
    input logic i_copy_busy,  // for the read checks
    input logic i_write_done,  // for the read checks
    input logic i_copy_write,
    input logic [CPS_W-1:0] i_copy_index,
    input logic [STAGE_RAMS-1:0][WORD_BITS-1:0] i_stage_word,
    // SWEEP READS
    input logic i_rd_valid,
    input logic [NENG-1:0][DELAY_W-1:0] i_rd_delay,
    input side_t i_rd_side,
    output logic o_win_valid,
    output logic [NENG-1:0][15:0] o_win,
    output side_t o_win_side
);

  // ==========================================================================
  // GEOMETRY
  // ==========================================================================
  localparam int unsigned REGION_WORDS = WORDS / BEAMS;
  localparam int unsigned CHAN_PER_ROW = 4;
  localparam int unsigned ROW_BITS = CHAN_PER_ROW * WORD_BITS;
  localparam int unsigned BANK_ROWS = (WORDS / 2) * (CHAN_PER_BANK / CHAN_PER_ROW);
  localparam int unsigned ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned BANK_SEL_W = (BANKS_PER_STAGE > 1) ? $clog2(BANKS_PER_STAGE) : 1;
  localparam int unsigned EVEN = 0;
  localparam int unsigned ODD = 1;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WORD_BITS-1:0] chan_word_t;
  typedef logic [CIDX_W-1:0] cidx_t;
  typedef logic [REGION_W-1:0] region_word_t;

  // Bank word of a region word, and the same over two: the beam sits above
  // the region index
  function automatic word_t bank_word(cidx_t beam, region_word_t word);
    if (BEAMS > 1) begin
      bank_word = word_t'((32'(beam) << REGION_W) | 32'(word));
    end else begin
      bank_word = word_t'(word);
    end
  endfunction

  function automatic logic [WORD_W-2:0] bank_pair(cidx_t beam, logic [REGION_W-2:0] pair);
    if (BEAMS > 1) begin
      bank_pair = (WORD_W - 1)'((32'(beam) << (REGION_W - 1)) | 32'(pair));
    end else begin
      bank_pair = (WORD_W - 1)'(pair);
    end
  endfunction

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

    assign start = {i_sweep_word, 2'b00} - i_rd_delay[e][REGION_W+1:0];
    assign first_word = start[REGION_W+1:2];
    assign aligned = (start[1:0] == 2'd0);

    // A tier's pair index wraps under its own mask and sits above its base
    if (TIERS > 1) begin : g_tier_pair
      logic [REGION_W-2:0] pair_mask;
      logic [REGION_W-2:0] next_pair;

      assign pair_mask = i_sweep_mask[REGION_W-1:1];
      assign next_pair = first_word[REGION_W-1:1] + (REGION_W - 1)'(first_word[0]);
      assign even_pair = i_sweep_base[WORD_W-1:1] + (next_pair & pair_mask);
      assign odd_pair  = i_sweep_base[WORD_W-1:1] + (first_word[REGION_W-1:1] & pair_mask);
    end else begin : g_pair
      assign even_pair = first_word[REGION_W-1:1] + (REGION_W - 1)'(first_word[0]);
      assign odd_pair  = first_word[REGION_W-1:1];
    end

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
      rd_row_r[e][EVEN] <= {bank_pair(i_sweep_context, even_pair), i_rd_side.round[ROUND_W-1:2]};
      rd_row_r[e][ODD]  <= {bank_pair(i_sweep_context, odd_pair), i_rd_side.round[ROUND_W-1:2]};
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

  if (TIERS > 1) begin : g_tier_wr_word
    assign wr_word = i_sweep_base + word_t'(i_sweep_word & i_sweep_mask);
  end else begin : g_wr_word
    assign wr_word = bank_word(i_sweep_context, i_sweep_word);
  end
  assign wr_row  = {wr_word[WORD_W-1:1], i_copy_index[3:2]};
  assign wr_mask = ROW_BITS'({WORD_BITS{1'b1}}) << (WORD_BITS * i_copy_index[1:0]);

  for (genvar e = 0; e < NENG; e++) begin : g_bank
    localparam int unsigned GROUP = e / BANKS_PER_STAGE;
    localparam int unsigned BANK_IN_GROUP = e % BANKS_PER_STAGE;
    logic bank_hit;

    if (BANKS_PER_STAGE > 1) begin : g_sel
      assign bank_hit = (i_copy_index[CPS_W-1:4] == BANK_SEL_W'(BANK_IN_GROUP));
    end else begin : g_one
      assign bank_hit = 1'b1;
    end

    for (genvar side = 0; side < 2; side++) begin : g_side
      logic en;
      row_t addr;

      assign bank_wr[e][side] = i_copy_write && bank_hit && (wr_word[0] == side[0]);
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
          .i_wdata({CHAN_PER_ROW{i_stage_word[GROUP]}}),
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
  // context's region. The next word to be written there sits at distance
  // REGION_WORDS - 1, so a live read is at most REGION_WORDS - 2 behind. The
  // read must also lie in that region and be in a region written since reset.
  // A tier's region has its own base and size, taken from the sweep.
  region_word_t last_word;
  region_word_t next_in_tier;  // write pointer within a tier's region

  // The word lies at or above the base and within the mask
  function automatic logic tier_word_ok(word_t word, word_t base, region_word_t mask);
    logic [WORD_W:0] offset;
    offset = {1'b0, word} - {1'b0, base};
    tier_word_ok = !offset[WORD_W] && ((region_word_t'(offset) & ~mask) == '0);
  endfunction
  logic [CONTEXTS-1:0] written_r;
  logic                read_live_ok;
  logic                write_own_ok;

  assign last_word = i_sweep_next - 1'b1;
  assign next_in_tier = i_sweep_next & i_sweep_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_write_done) begin
      written_r[i_sweep_context] <= 1'b1;
    end
  end

  always_comb begin
    read_live_ok = 1'b1;
    for (int e = 0; e < NENG; e++) begin
      for (int side = 0; side < 2; side++) begin
        word_t read_word;
        read_word = {rd_row_r[e][side][ROW_W-1:2], side[0]};
        if (rd_en_r[e][side] && (TIERS > 1)) begin
          if (!tier_word_ok(read_word, i_sweep_base, i_sweep_mask)) begin
            read_live_ok = 1'b0;
          end
          if (region_word_t'((last_word - region_word_t'(read_word - i_sweep_base)) &
                             i_sweep_mask) > i_sweep_mask - 1'b1) begin
            read_live_ok = 1'b0;
          end
        end else if (rd_en_r[e][side]) begin
          if (read_word != bank_word(i_sweep_context, region_word_t'(read_word))) begin
            read_live_ok = 1'b0;
          end
          if (region_word_t'(last_word - region_word_t'(read_word)) >
              region_word_t'(REGION_WORDS - 2)) begin
            read_live_ok = 1'b0;
          end
        end
        if (rd_en_r[e][side]) begin
          if (i_copy_busy || !written_r[i_sweep_context]) begin
            read_live_ok = 1'b0;
          end
        end
      end
    end
  end

  // A write goes to the swept context's region at its write pointer
  always_comb begin
    write_own_ok = 1'b1;
    for (int e = 0; e < NENG; e++) begin
      for (int side = 0; side < 2; side++) begin
        if (bank_wr[e][side] && (TIERS > 1)) begin
          if ({wr_row[ROW_W-1:2], side[0]} != i_sweep_base + word_t'(next_in_tier)) begin
            write_own_ok = 1'b0;
          end
        end else if (bank_wr[e][side]) begin
          if ({wr_row[ROW_W-1:2], side[0]} != bank_word(i_sweep_context, i_sweep_next)) begin
            write_own_ok = 1'b0;
          end
        end
        if (bank_wr[e][side]) begin
          if (!i_copy_busy) begin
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

      if (TIERS > 1) begin : g_tier
        region_word_t behind;

        assign behind = region_word_t'((last_word - region_word_t'(read_word - i_sweep_base)) &
                                       i_sweep_mask);

        a_read_live :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            rd_en_r[e][side] |->
            written_r[i_sweep_context] && !i_copy_busy && (behind <= i_sweep_mask - 1'b1))
        else
          $error(
              "igz_dbuf: engine %0d reads tier %0d word %0d outside the live window",
              e,
              i_sweep_context,
              read_word
          );

        a_read_own_region :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en_r[e][side] |-> tier_word_ok(
            read_word, i_sweep_base, i_sweep_mask
        ))
        else
          $error(
              "igz_dbuf: engine %0d reads word %0d outside the region of tier %0d",
              e,
              read_word,
              i_sweep_context
          );
      end else begin : g_beam
        a_read_live :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            rd_en_r[e][side] |->
            written_r[i_sweep_context] && !i_copy_busy &&
            (region_word_t'(last_word - region_word_t'(read_word)) <=
             region_word_t'(REGION_WORDS - 2)))
        else $error("igz_dbuf: engine %0d reads a word outside the live window", e);

        a_read_own_region :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            rd_en_r[e][side] |-> (read_word == bank_word(
            i_sweep_context, region_word_t'(read_word)
        )))
        else
          $error(
              "igz_dbuf: engine %0d reads word %0d outside region %0d",
              e,
              read_word,
              i_sweep_context
          );
      end

      a_no_read_in_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(bank_wr[e][side] && rd_en_r[e][side]));
    end
  end

  // Accepted plans keep every delay inside a region
  for (genvar e = 0; e < NENG; e++) begin : g_assert_delay
    if (TIERS > 1) begin : g_tier
      a_delay_in_region :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rd_valid |-> (32'(i_rd_delay[e]) + DELAY_MARGIN <= 4 * (32'(i_sweep_mask) + 1)))
      else
        $error(
            "igz_dbuf: engine %0d delay %0d beyond the region of tier %0d",
            e,
            i_rd_delay[e],
            i_sweep_context
        );
    end else begin : g_beam
      a_delay_in_region :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rd_valid |-> (32'(i_rd_delay[e]) + DELAY_MARGIN <= DEPTH / BEAMS))
      else $error("igz_dbuf: engine %0d delay %0d beyond the region", e, i_rd_delay[e]);
    end
  end

  a_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_rd_valid
  ) && (i_rd_valid -> !$isunknown(
      {i_rd_delay, i_rd_side}
  )));

  a_win_side_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_valid_r |-> !$isunknown(win_side_r));

`endif
`endif

endmodule
