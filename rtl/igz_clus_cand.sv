// Candidate FIFO of each beam and the two-beat record stream.
module igz_clus_cand
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // RECORDS IN
    input  logic         i_push_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // one beam: a single FIFO
    input  beam_t        i_push_beam,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the beam is implied by the FIFO
    input  rec_t         i_push_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         o_push_ready,   // the FIFO of i_push_beam has room
    // CANDIDATE STREAM
    output logic         o_cand_tvalid,
    input  logic         i_cand_tready,
    output logic  [63:0] o_cand_tdata,
    output logic         o_cand_tlast
);

  localparam int unsigned BEAT_W = 64;
  localparam int unsigned FIFO_DEPTH = CAND_FIFO_DEPTH;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BODY_W = $bits(rec_t) - BEAM_W - 2 * REC_TOP_W;  // beam not stored
  localparam int unsigned STORE_W = (TIERS > 1) ? $bits(rec_t) : BODY_W;  // tier and top bits

  logic            beat_r;
  logic            head_valid;
  rec_t            head;
  logic            head_done;
  logic            skid_ready;
  logic            skid_accept;
  logic [BEAT_W:0] skid_in;
  logic [BEAT_W:0] skid_out;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  if (BEAMS == 1) begin : g_single
    logic [STORE_W-1:0] head_body;

    igz_fifo #(
        .WIDTH(STORE_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_push_valid),
        .o_ready(o_push_ready),
        .i_data (i_push_rec[STORE_W-1:0]),
        .o_valid(head_valid),
        .i_ready(head_done),
        .o_data (head_body),
        /* verilator lint_off PINCONNECTEMPTY */  // level not needed
        .o_level()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign head = rec_t'($bits(rec_t)'(head_body));
  end else begin : g_beams
    // Four FIFOs in one RAM, beam above the pointer in the address. A read
    // pops the record into the RAM's output register, which holds it as the
    // head until its second beat is taken, and the next read is issued in that
    // cycle, so back-to-back records need no extra stage.
    localparam int unsigned RAM_ADDR_W = $clog2(BEAMS * FIFO_DEPTH);

    logic  [  BEAMS-1:0][  PTR_W-1:0] wr_ptr_r;
    logic  [  BEAMS-1:0][  PTR_W-1:0] rd_ptr_r;
    logic  [  BEAMS-1:0][LEVEL_W-1:0] level_r;
    logic  [  BEAMS-1:0]              avail;
    logic                             live_r;
    logic                             head_valid_r;
    beam_t                            head_beam_r;
    beam_t                            last_beam_r;  // round-robin pointer
    beam_t                            pick;
    logic                             read;
    logic                             push;
    logic  [  PTR_W-1:0]              push_ptr;
    logic  [LEVEL_W-1:0]              push_level;
    logic  [  PTR_W-1:0]              pick_ptr;
    logic  [ BODY_W-1:0]              head_body;

    always_comb begin
      push_ptr   = wr_ptr_r[0];
      push_level = level_r[0];
      pick_ptr   = rd_ptr_r[0];
      for (int b = 1; b < BEAMS; b++) begin
        if (i_push_beam == beam_t'(b)) begin
          push_ptr   = wr_ptr_r[b];
          push_level = level_r[b];
        end
        if (pick == beam_t'(b)) begin
          pick_ptr = rd_ptr_r[b];
        end
      end
    end

    // Ready comes from a register that is low in reset and the cycle after it
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_r <= 1'b0;
      end else begin
        live_r <= 1'b1;
      end
    end

    assign o_push_ready = live_r && (push_level != LEVEL_W'(FIFO_DEPTH));
    assign push = i_push_valid && o_push_ready;

    // READ-OUT, round-robin after the beam served last
    always_comb begin
      for (int b = 0; b < BEAMS; b++) begin
        avail[b] = (level_r[b] != '0);
      end
      pick = last_beam_r;
      for (int offset = BEAMS; offset >= 1; offset--) begin
        if (avail[beam_t'(last_beam_r+beam_t'(offset))]) begin
          pick = last_beam_r + beam_t'(offset);
        end
      end
    end

    assign read = (avail != '0) && (!head_valid_r || head_done);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        level_r <= '0;
        head_valid_r <= 1'b0;
        head_beam_r <= '0;
        last_beam_r <= beam_t'(BEAMS - 1);
      end else begin
        for (int b = 0; b < BEAMS; b++) begin
          if (push && (i_push_beam == beam_t'(b))) begin
            wr_ptr_r[b] <= wr_ptr_r[b] + 1'b1;
          end
          if (read && (pick == beam_t'(b))) begin
            rd_ptr_r[b] <= rd_ptr_r[b] + 1'b1;
          end
          level_r[b] <= level_r[b] + LEVEL_W'(push && (i_push_beam == beam_t'(b))) -
              LEVEL_W'(read && (pick == beam_t'(b)));
        end
        if (read) begin
          head_valid_r <= 1'b1;
          head_beam_r  <= pick;
          last_beam_r  <= pick;
        end else if (head_done) begin
          head_valid_r <= 1'b0;
        end
      end
    end

    igz_ram_2p #(
        .DEPTH(BEAMS * FIFO_DEPTH),
        .WIDTH(BODY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (push),
        .i_wr_addr(RAM_ADDR_W'({i_push_beam, push_ptr})),
        .i_wr_data(i_push_rec[BODY_W-1:0]),
        .i_wr_mask({BODY_W{1'b1}}),
        .i_rd_en  (read),
        .i_rd_addr(RAM_ADDR_W'({pick, pick_ptr})),
        .o_rd_data(head_body)
    );

    assign head_valid = head_valid_r;

    assign head = rec_t'({(2 * REC_TOP_W)'(0), head_beam_r, head_body});

    // ASSERTIONS
`ifndef SYNTHESIS
    for (genvar b = 0; b < BEAMS; b++) begin : g_check
      a_level_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r[b] <= LEVEL_W'(FIFO_DEPTH));
      a_pointers :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ((wr_ptr_r[b] - rd_ptr_r[b]) == PTR_W'(level_r[b])));
      a_read_filled :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (read && (pick == beam_t'(b))) |-> (level_r[b] != '0));
    end
    a_none_taken_after_reset :
    assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !push);
    // A beam with records waits at most BEAMS - 1 reads of other beams
    a_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (read && (pick == last_beam_r)) |-> (avail == (BEAMS'(1) << pick)));
`endif
  end

  // ==========================================================================
  // CANDIDATE STREAM
  // ==========================================================================
  assign skid_in = beat_r ? {1'b1, rec_beat1(head)} : {1'b0, rec_beat0(head)};
  assign skid_accept = head_valid && skid_ready;
  assign head_done = skid_accept && beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else if (skid_accept) begin
      beat_r <= !beat_r;
    end
  end

  igz_skid #(
      .WIDTH(BEAT_W + 1)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(head_valid),
      .o_ready(skid_ready),
      .i_data (skid_in),
      .o_valid(o_cand_tvalid),
      .i_ready(i_cand_tready),
      .o_data (skid_out)
  );

  assign o_cand_tdata = skid_out[BEAT_W-1:0];
  assign o_cand_tlast = skid_out[BEAT_W];

endmodule
