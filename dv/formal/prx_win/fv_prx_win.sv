module fv_prx_win
  import igz_pkg::*;
#(
    parameter  int unsigned WINDOW    = 4,
    parameter  int unsigned SLOTS     = 2 * WINDOW,
    parameter  int unsigned GAP_LIMIT = WINDOW,
    parameter  int unsigned SEQ_W     = 8,
    localparam int unsigned NCHAN     = 16,
    localparam int unsigned WORD_W    = 1,
    localparam int unsigned SLOT_W    = $clog2(SLOTS)
) (
    input logic              i_clk,
    input logic              i_claim,
    input logic              i_wr_valid,
    input logic [WORD_W-1:0] i_wr_word,
    input logic              i_done,
    input logic              i_done_ok,
    input logic [ SEQ_W-1:0] i_done_seq,
    input logic              i_spec_ready,
    input logic              i_trig_pending,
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
  // One frame at a time: a claim only of the offered slot and only between
  // frames, writes only while a claim is open, valid frames spaced as at
  // line rate.
  logic free_valid;
  logic [SLOT_W-1:0] free_slot;
  logic open_r;
  logic [7:0] since_r;
  logic claim;
  logic wr_valid;
  logic done_ok;

  assign claim = rst_n && i_claim && free_valid && (!open_r || i_done);
  assign wr_valid = rst_n && i_wr_valid && open_r;
  assign done_ok = i_done_ok && (32'(since_r) + 1 >= PKT_SPACING);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r  <= 1'b0;
      since_r <= '1;
    end else begin
      if (claim) begin
        open_r <= 1'b1;
      end else if (i_done) begin
        open_r <= 1'b0;
      end
      if (i_done && done_ok) begin
        since_r <= '0;
      end else if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end
    end
  end

  // DESIGN
  logic   spec_valid;
  spec_t  spec;
  fe_ev_t fe_ev;
  logic   pkt_full;
  prx_cfg_t win_cfg;

  igz_prx_settings #(
      .GAP_LIMIT(GAP_LIMIT)
  ) u_settings (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_fe_cfg(fe_cfg),
      .o_cfg   (win_cfg)
  );

  igz_prx_win #(
      .NCHAN    (NCHAN),
      .WINDOW   (WINDOW),
      .SLOTS    (SLOTS),
      .GAP_LIMIT(GAP_LIMIT),
      .SEQ_W    (SEQ_W)
  ) u_win (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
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
      .i_cfg         (win_cfg),
      .i_plan        (plan),
      .i_plan_active (i_plan_active),
      .i_trig_pending(i_trig_pending),
      .i_start_ok    (1'b1),
      .o_can_start   (),
      .o_start       (),
      .o_spec_valid  (spec_valid),
      .i_spec_ready  (i_spec_ready),
      .o_spec        (spec),
      .o_fe_ev       (fe_ev),
      .o_pkt_full    (pkt_full)
  );

  // HARNESS AND DESIGN AGREE
  a_open_fv :
  assert property (@(posedge i_clk) !rst_n || (open_r == u_win.u_slots.claim_open_r));
  a_since_fv :
  assert property (@(posedge i_clk) !rst_n || (since_r == u_win.u_seq.since_pkt_r));

endmodule
