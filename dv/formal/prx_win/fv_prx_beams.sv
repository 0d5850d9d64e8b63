module fv_prx_beams
  import igz_pkg::*;
#(
    parameter  int unsigned BEAMS     = 4,
    parameter  int unsigned WINDOW    = 2,
    parameter  int unsigned SLOTS     = 2 * WINDOW,
    parameter  int unsigned GAP_LIMIT = WINDOW,
    parameter  int unsigned SEQ_W     = 6,
    localparam int unsigned NCHAN     = 16,
    localparam int unsigned WORD_W    = 1,
    localparam int unsigned SLOT_W    = $clog2(SLOTS)
) (
    input logic              i_clk,
    input logic              i_claim,
    input beam_t             i_claim_beam,
    input logic              i_wr_valid,
    input logic [WORD_W-1:0] i_wr_word,
    input logic              i_done,
    input logic              i_done_ok,
    input beam_t             i_done_beam,
    input logic [ SEQ_W-1:0] i_done_seq,
    input logic              i_spec_ready,
    input logic [ BEAMS-1:0] i_trig_pending,
    input logic [ BEAMS-1:0] i_beam_ready,
    input logic              i_plan_active,
    input logic [       2:0] i_period,
    input logic [       2:0] i_timeout,
    input logic [       3:0] i_gap_fill_max,
    input logic [       3:0] i_resync_run
);

  localparam int unsigned PKT_SPACING = (GAP_LIMIT + 1 > WINDOW) ? GAP_LIMIT + 1 : WINDOW;

  // RESET AND SETTINGS
  // Reset in the first cycle, settings fixed for the whole trace
  logic started_r = 1'b0;
  logic rst_n;
  fe_cfg_t fe_cfg;
  plan_t plan;
  logic [2:0] period_r;
  logic [2:0] timeout_r;
  logic [3:0] gap_r;
  logic [3:0] run_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      period_r  <= i_period;
      timeout_r <= i_timeout;
      gap_r     <= i_gap_fill_max;
      run_r     <= i_resync_run;
    end
  end

  assign rst_n = started_r;

  always_comb begin
    fe_cfg = '0;
    fe_cfg.period = 24'(period_r);
    fe_cfg.timeout = 24'(timeout_r);
    fe_cfg.gap_fill_max = gap_r;
    fe_cfg.resync_run = run_r;
    plan = '0;
    plan.decim = 4'd1;
    plan.clus_w = 8'd0;
  end

  // PARSER
  // One frame at a time, of one beam in range: a claim only of the slot
  // offered for that beam and only between frames, writes only while a claim
  // is open and never with the decision, valid frames of one beam spaced as
  // at line rate.
  logic free_valid;
  logic [SLOT_W-1:0] free_slot;
  logic spec_valid;
  spec_t spec;
  fe_ev_t [BEAMS-1:0] fe_ev;
  logic pkt_full;
  logic open_r;
  beam_t open_beam_r;
  logic [BEAMS-1:0][7:0] since_r;
  logic claim_beam_ok;
  logic claim;
  beam_t beam;
  logic wr_valid;
  beam_t done_beam;
  logic done_ok;

  assign claim_beam_ok = (32'(i_claim_beam) < BEAMS);
  assign beam = (claim_beam_ok && i_claim && (!open_r || i_done)) ? i_claim_beam : open_beam_r;
  assign claim = rst_n && i_claim && claim_beam_ok && free_valid && (!open_r || i_done);
  assign wr_valid = rst_n && i_wr_valid && open_r && !i_done;
  assign done_beam = open_r ? open_beam_r : i_done_beam;
  assign done_ok = i_done_ok && (32'(done_beam) < BEAMS) &&
      (32'(since_r[done_beam]) + 1 >= PKT_SPACING);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r <= 1'b0;
      open_beam_r <= '0;
      for (int b = 0; b < BEAMS; b++) since_r[b] <= '1;
    end else begin
      if (claim) begin
        open_r <= 1'b1;
        open_beam_r <= i_claim_beam;
      end else if (i_done) begin
        open_r <= 1'b0;
      end
      for (int b = 0; b < BEAMS; b++) begin
        if (i_done && done_ok && (done_beam == beam_t'(b))) begin
          since_r[b] <= '0;
        end else if (since_r[b] != '1) begin
          since_r[b] <= since_r[b] + 1'b1;
        end
      end
    end
  end

  // NORM CREDITS
  // A credit stays until norm takes a first pair of its beam
  logic [BEAMS-1:0] beam_ready;
  logic [BEAMS-1:0] kept_r;

  always_comb begin
    for (int b = 0; b < BEAMS; b++) beam_ready[b] = i_beam_ready[b] || kept_r[b];
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      kept_r <= '0;
    end else begin
      for (int b = 0; b < BEAMS; b++) begin
        kept_r[b] <= beam_ready[b] &&
            !(spec_valid && i_spec_ready && spec.first && (spec.beam == beam_t'(b)));
      end
    end
  end

  // DESIGN
  igz_prx_beams #(
      .NCHAN    (NCHAN),
      .BEAMS    (BEAMS),
      .WINDOW   (WINDOW),
      .SLOTS    (SLOTS),
      .GAP_LIMIT(GAP_LIMIT),
      .SEQ_W    (SEQ_W)
  ) u_beams (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_beam        (beam),
      .o_free_valid  (free_valid),
      .o_free_slot   (free_slot),
      .i_claim       (claim),
      .i_wr_valid    (wr_valid),
      .i_wr_word     (i_wr_word),
      .i_wr_data     ('0),
      .i_done        (i_done && rst_n),
      .i_done_ok     (done_ok),
      .i_done_claimed(open_r),
      .i_done_seq    (count_t'(i_done_seq)),
      .i_done_beam   (done_beam),
      .i_fe_cfg      (fe_cfg),
      .i_plan        (plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .i_beam_ready  (beam_ready),
      .o_spec_valid  (spec_valid),
      .i_spec_ready  (i_spec_ready),
      .o_spec        (spec),
      .o_fe_ev       (fe_ev),
      .o_pkt_full    (pkt_full)
  );

  // A spectrum starts only with its beam's credit, which stays from the
  // grant until the first pair is taken
  logic [BEAMS-1:0] first_pending;

  for (genvar b = 0; b < BEAMS; b++) begin : g_pending
    assign first_pending[b] = u_beams.grant_r[b] ||
        (u_beams.g_beam[b].u_win.u_release.out_valid_r &&
         u_beams.g_beam[b].u_win.u_release.out_spec_r.first);
  end

  a_credit_kept_fv :
  assert property (@(posedge i_clk) !rst_n || ((first_pending & ~kept_r) == '0));
  a_start_with_credit_fv :
  assert property (@(posedge i_clk) !rst_n || !spec_valid || !spec.first || beam_ready[spec.beam]);

  // HARNESS AND DESIGN AGREE
  for (genvar b = 0; b < BEAMS; b++) begin : g_agree
    a_open_fv :
    assert property (@(posedge i_clk) !rst_n ||
        ((open_r && (open_beam_r == beam_t'(b))) == u_beams.g_beam[b].u_win.u_slots.claim_open_r));
    a_since_fv :
    assert property (@(posedge i_clk) !rst_n || (since_r[b] == u_beams.g_beam[b].u_win.u_seq.since_pkt_r));
  end
  a_open_beam_fv :
  assert property (@(posedge i_clk) !rst_n || (32'(open_beam_r) < BEAMS));

endmodule
