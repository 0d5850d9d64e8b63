// Spectrum slots of several beams in one RAM, credited round-robin choice and two channels per transfer.
module igz_srx_send
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN  = 256,
    parameter  int unsigned BEAMS  = 4,
    localparam int unsigned BEATS  = NCHAN / 8,
    localparam int unsigned BEAT_W = $clog2(BEATS),
    localparam int unsigned SLOT_W = $clog2(INPUT_SLOTS)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // SLOT WRITES
    input  logic                             i_wr_en,
    input  beam_t                            i_wr_beam,
    input  logic   [BEAMS-1:0][SLOT_W-1:0]   i_wr_slot,
    input  logic   [BEAT_W-1:0]              i_wr_beat,
    input  logic   [63:0]                    i_wr_data,
    // BEAMS
    input  logic   [BEAMS-1:0]               i_beam_ready,
    input  logic   [BEAMS-1:0]               i_pending,
    output logic   [BEAMS-1:0]               o_start,
    input  logic   [BEAMS-1:0]               i_start_fill,
    input  logic   [BEAMS-1:0]               i_start_resync,
    input  count_t [BEAMS-1:0]               i_start_count,
    input  logic   [BEAMS-1:0][SLOT_W-1:0]   i_rd_slot,
    output logic   [BEAMS-1:0]               o_release,
    // SPECTRUM STREAM
    output logic                             o_spec_valid,
    input  logic                             i_spec_ready,
    output spec_t                            o_spec
);

  localparam int unsigned PAIRS = 4;  // channel pairs per beat
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned RAM_DEPTH = BEAMS * INPUT_SLOTS * BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned HELD = 2;  // words read ahead of the output
  localparam int unsigned HELD_W = 2;

  typedef logic [63:0] beat_t;

  typedef struct packed {
    logic   fill;
    logic   resync;
    beam_t  beam;
    count_t count;
    logic   first;  // beat 0
    logic   last;   // beat BEATS-1
  } word_tag_t;

  // ==========================================================================
  // SLOT WRITES
  // ==========================================================================
  // Registered on the way in, which keeps the input pins off the RAM
  logic wr_en_r;
  logic [RAM_ADDR_W-1:0] wr_addr_r;
  beat_t wr_data_r;
  logic [SLOT_W-1:0] wr_slot;

  always_comb begin
    wr_slot = '0;
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (i_wr_beam == beam_t'(b)) begin
        wr_slot = i_wr_slot[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= i_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      wr_addr_r <= {i_wr_beam, wr_slot, i_wr_beat};
      wr_data_r <= i_wr_data;
    end
  end

  // ==========================================================================
  // CHOICE
  // ==========================================================================
  // A beam is chosen at most once per credit: it is held from its choice until
  // norm has taken the first pair of that spectrum, because the credit falls
  // only then.
  logic [BEAMS-1:0] hold_r;
  logic [BEAMS-1:0] hold_nxt;
  logic [BEAMS-1:0] eligible;
  logic choice_valid_r;
  beam_t choice_beam_r;
  beam_t last_beam_r;
  logic choice_load;
  logic pick_valid;
  beam_t pick_beam;
  beam_t candidate;
  logic gen_take;
  logic first_taken;

  assign eligible = i_pending & i_beam_ready & ~hold_r;
  assign choice_load = !choice_valid_r || gen_take;
  assign pick_valid = |eligible;
  assign first_taken = o_spec_valid && i_spec_ready && o_spec.first;

  // Round-robin from the beam after the last one chosen
  always_comb begin
    pick_beam = last_beam_r;
    candidate = last_beam_r;
    for (int unsigned k = BEAMS; k >= 1; k--) begin
      candidate = last_beam_r + beam_t'(k);
      if (eligible[candidate]) begin
        pick_beam = candidate;
      end
    end
  end

  always_comb begin
    hold_nxt = hold_r;
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (first_taken && (o_spec.beam == beam_t'(b))) begin
        hold_nxt[b] = 1'b0;
      end
      if (choice_load && pick_valid && (pick_beam == beam_t'(b))) begin
        hold_nxt[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      choice_valid_r <= 1'b0;
      last_beam_r <= '0;
    end else begin
      hold_r <= hold_nxt;
      if (choice_load) begin
        choice_valid_r <= pick_valid;
      end
      if (choice_load && pick_valid) begin
        last_beam_r <= pick_beam;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (choice_load && pick_valid) begin
      choice_beam_r <= pick_beam;
    end
  end

  // ==========================================================================
  // READ GENERATOR
  // ==========================================================================
  // Word buffer and output
  beat_t word_data_r[HELD];
  word_tag_t word_tag_r[HELD];
  logic word_wr_r;
  logic word_rd_r;
  logic [HELD_W-1:0] word_count_r;
  logic [PAIR_W-1:0] pair_r;
  logic out_valid_r;
  spec_t out_spec_r;
  logic out_load;
  logic emit;
  logic pop;
  beat_t head_data;
  word_tag_t head_tag;

  // Generator
  logic gen_busy_r;
  beam_t gen_beam_r;
  logic [SLOT_W-1:0] gen_slot_r;
  logic gen_fill_r;
  logic gen_resync_r;
  count_t gen_count_r;
  logic [BEAT_W-1:0] gen_word_r;
  logic [HELD_W-1:0] held;  // words read and not yet sent
  logic issue;
  logic gen_last;
  logic start_fill;
  logic start_resync;
  count_t start_count;
  logic [SLOT_W-1:0] start_slot;
  logic rd_en;
  logic [RAM_ADDR_W-1:0] rd_addr;
  beat_t rd_data;
  logic tag_valid_r;
  word_tag_t tag_r;

  assign held = word_count_r + HELD_W'(tag_valid_r);
  assign issue = gen_busy_r && (held < HELD_W'(HELD));
  assign gen_last = issue && (gen_word_r == BEAT_W'(BEATS - 1));
  assign gen_take = choice_valid_r && (!gen_busy_r || gen_last);

  always_comb begin
    start_fill = 1'b0;
    start_resync = 1'b0;
    start_count = '0;
    start_slot = '0;
    for (int unsigned b = 0; b < BEAMS; b++) begin
      o_start[b] = gen_take && (choice_beam_r == beam_t'(b));
      o_release[b] = gen_last && !gen_fill_r && (gen_beam_r == beam_t'(b));
      if (choice_beam_r == beam_t'(b)) begin
        start_fill = i_start_fill[b];
        start_resync = i_start_resync[b];
        start_count = i_start_count[b];
        start_slot = i_rd_slot[b];
      end
    end
  end

  // Fills read nothing, their powers are zero
  assign rd_en = issue && !gen_fill_r;
  assign rd_addr = {gen_beam_r, gen_slot_r, gen_word_r};

  igz_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(64)
  ) u_slots (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data_r),
      .i_wr_mask('1),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_busy_r <= 1'b0;
      gen_word_r <= '0;
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= issue;
      if (gen_take) begin
        gen_busy_r <= 1'b1;
        gen_word_r <= '0;
      end else if (gen_last) begin
        gen_busy_r <= 1'b0;
      end else if (issue) begin
        gen_word_r <= gen_word_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_take) begin
      gen_beam_r <= choice_beam_r;
      gen_slot_r <= start_slot;
      gen_fill_r <= start_fill;
      gen_resync_r <= start_resync;
      gen_count_r <= start_count;
    end
    if (issue) begin
      tag_r.fill <= gen_fill_r;
      tag_r.resync <= gen_resync_r;
      tag_r.beam <= gen_beam_r;
      tag_r.count <= gen_count_r;
      tag_r.first <= (gen_word_r == '0);
      tag_r.last <= (gen_word_r == BEAT_W'(BEATS - 1));
    end
  end

  // ==========================================================================
  // WORD BUFFER AND OUTPUT
  // ==========================================================================
  assign out_load = !out_valid_r || i_spec_ready;
  assign emit = out_load && (word_count_r != '0);
  assign pop = emit && (pair_r == PAIR_W'(PAIRS - 1));
  assign head_data = word_data_r[word_rd_r];
  assign head_tag = word_tag_r[word_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_wr_r <= 1'b0;
      word_rd_r <= 1'b0;
      word_count_r <= '0;
      pair_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      word_wr_r <= word_wr_r ^ tag_valid_r;
      word_rd_r <= word_rd_r ^ pop;
      word_count_r <= word_count_r + HELD_W'(tag_valid_r) - HELD_W'(pop);
      if (emit) begin
        pair_r <= pair_r + 1'b1;
      end
      if (out_load) begin
        out_valid_r <= emit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_valid_r) begin
      word_data_r[word_wr_r] <= tag_r.fill ? '0 : rd_data;
      word_tag_r[word_wr_r]  <= tag_r;
    end
    if (emit) begin
      out_spec_r.power    <= head_data[16*pair_r+:POWER_W];
      out_spec_r.power_hi <= head_data[16*pair_r+8+:POWER_W];
      out_spec_r.first    <= head_tag.first && (pair_r == '0);
      out_spec_r.last     <= head_tag.last && (pair_r == PAIR_W'(PAIRS - 1));
      out_spec_r.fill     <= head_tag.fill;
      out_spec_r.resync   <= head_tag.resync;
      out_spec_r.beam     <= head_tag.beam;
      out_spec_r.count    <= head_tag.count;
    end
  end

  assign o_spec_valid = out_valid_r;
  assign o_spec = out_spec_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_start_had_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gen_take |-> i_beam_ready[choice_beam_r] && i_pending[choice_beam_r]);
  a_choice_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      choice_valid_r |-> hold_r[choice_beam_r]);
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_start));
  a_held_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= HELD_W'(HELD));
  a_buffer_not_full_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_valid_r |-> (word_count_r < HELD_W'(HELD)) || pop);
  // Round robin: a waiting beam sees fewer than BEAMS choices of other beams
  int unsigned passed[BEAMS];

  always @(posedge i_clk) begin
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (!i_rst_n || !eligible[b] || (choice_load && pick_valid && (pick_beam == beam_t'(b)))) begin
        passed[b] <= 0;
      end else if (choice_load && pick_valid) begin
        passed[b] <= passed[b] + 1;
      end
    end
  end

  for (genvar b = 0; b < BEAMS; b++) begin : g_fair
    a_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed[b] < BEAMS);
  end

  if (BEAMS != 2 ** BEAM_W) begin : g_bad_beams
    $error("igz_srx_send: BEAMS must be %0d", 2 ** BEAM_W);
  end
`endif

endmodule
