module fv_dbuf_tiers
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN = TEST_NCHAN,
    localparam int unsigned TIERS = TIERS_LIMIT,
    localparam int unsigned NENG  = NCHAN / CHAN_PER_BANK
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_samp_valid,
    input samp_t                         i_samp,
    input logic                          i_sweep_go,
    input logic                          i_rd_go,
    input logic                          i_end_go,
    input logic  [NENG-1:0][DELAY_W-1:0] i_rd_delay,
    input side_t                         i_rd_side,
    input logic                          i_plan_sel
);

  typedef enum logic [1:0] {
    SW_IDLE,
    SW_WRITE,
    SW_READ
  } sweep_e;

  logic                  samp_ready;
  logic                  staged;
  tags_t                 stage_tags;
  logic                  sweep_start;
  logic                  write_done;
  logic                  rd_valid;
  logic                  win_valid;
  logic [NENG-1:0][15:0] win;
  side_t                 win_side;
  logic                  stall;
  logic                  slot_free;
  sweep_e                sweep_r;
  logic                  started_r = 1'b0;
  plan_t                 plan;

  // TIER PLANS
  // Two plans of four tiers with regions 1:1:2:4 and 4:2:1:1, either of them
  // shown in any cycle. The buffer takes the plan shown at the first sweep
  // of an epoch, and the harness follows it to bound each sweep's delays.
  localparam int unsigned RISING[TIERS] = '{256, 256, 512, 1024};
  localparam int unsigned FALLING[TIERS] = '{1024, 512, 256, 256};

  function automatic int unsigned region_of(logic sel, int unsigned k);
    return sel ? FALLING[k] : RISING[k];
  endfunction

  function automatic int unsigned base_of(logic sel, int unsigned k);
    int unsigned words = 0;
    for (int unsigned i = 0; i < k; i++) words += region_of(sel, i) / SAMP_PER_WORD;
    return words;
  endfunction

  always_comb begin
    plan       = '0;
    plan.tiers = TIERS_W'(TIERS);
    for (int k = 0; k < TIERS; k++) begin
      plan.tier[k].region    = TIER_REGION_W'(region_of(i_plan_sel, k));
      plan.tier[k].word_base = WORD_W'(base_of(i_plan_sel, k));
    end
  end

  // SWEEP PROTOCOL
  assign sweep_start = i_rst_n && i_sweep_go && staged && (sweep_r == SW_IDLE);
  assign rd_valid = i_rst_n && i_rd_go && (sweep_r == SW_READ);

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      sweep_r <= SW_IDLE;
    end else begin
      unique case (sweep_r)
        SW_IDLE: begin
          if (sweep_start) begin
            sweep_r <= SW_WRITE;
          end
        end
        SW_WRITE: begin
          if (write_done) sweep_r <= SW_READ;
        end
        default: begin
          if (i_end_go) sweep_r <= SW_IDLE;
        end
      endcase
    end
  end

  igz_dbuf #(
      .NCHAN(NCHAN),
      .TIERS(TIERS)
  ) u_dbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_samp_valid (i_samp_valid),
      .o_samp_ready (samp_ready),
      .i_samp       (i_samp),
      .o_staged     (staged),
      .o_stage_tags (stage_tags),
      .i_sweep_start(sweep_start),
      .o_write_done (write_done),
      .i_rd_valid   (rd_valid),
      .i_rd_delay   (i_rd_delay),
      .i_rd_side    (i_rd_side),
      .o_win_valid  (win_valid),
      .o_win        (win),
      .o_win_side   (win_side),
      .i_plan       (plan),
      .o_stall      (stall),
      .o_slot_free  (slot_free)
  );

  // PLAN OF EACH SWEEP
  logic        swept_r;
  logic        taken_r;
  logic        taken_epoch_r;
  logic        taken_sel_r;
  logic        sweep_sel_r;
  tier_t       sweep_tier_r;
  logic        new_epoch;
  int unsigned sweep_limit;

  assign new_epoch   = !taken_r || (stage_tags.epoch != taken_epoch_r);
  assign sweep_limit = region_of(sweep_sel_r, 32'(sweep_tier_r)) - DELAY_MARGIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_r <= 1'b0;
      taken_r <= 1'b0;
    end else if (sweep_start) begin
      swept_r       <= 1'b1;
      taken_r       <= 1'b1;
      taken_epoch_r <= stage_tags.epoch;
      sweep_tier_r  <= stage_tags.tier;
      if (new_epoch) begin
        taken_sel_r <= i_plan_sel;
        sweep_sel_r <= i_plan_sel;
      end else begin
        sweep_sel_r <= taken_sel_r;
      end
    end
  end

  // ASSUMPTIONS
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  for (genvar e = 0; e < NENG; e++) begin : g_plan_rule
    assume property (@(posedge i_clk) (sweep_r != SW_READ) || (32'(i_rd_delay[e]) <= sweep_limit));
  end

  // The write phase is bounded, so the proof also shows it ends
  assert property (@(posedge i_clk) !i_rst_n || !write_done || (sweep_r == SW_WRITE));

  // LEMMAS
  // Invariants that tie the buffer's pointers and region table to the sweep
  // protocol and the plans, so that induction needs no long unrolling
  assert property (@(posedge i_clk)
      !i_rst_n || (u_dbuf.u_stage.copy_busy_r == (sweep_r == SW_WRITE)));

  assert property (@(posedge i_clk)
      !i_rst_n ||
      !(u_dbuf.u_stage.copy_rd_r || u_dbuf.u_stage.copy_p1_r || u_dbuf.u_stage.copy_p2_r ||
        u_dbuf.u_stage.write_done_r) ||
      u_dbuf.u_stage.copy_busy_r);

  assert property (@(posedge i_clk) !i_rst_n || (sweep_r == SW_IDLE) || swept_r);

  assert property (@(posedge i_clk)
      !i_rst_n || !(|u_dbuf.u_lines.rd_en_r) || (swept_r && (sweep_r != SW_WRITE)));

  assert property (@(posedge i_clk)
      !i_rst_n || (sweep_r != SW_WRITE) ||
      (u_dbuf.u_stage.sweep_next == u_dbuf.u_stage.sweep_word_r));

  assert property (@(posedge i_clk)
      !i_rst_n || !swept_r || (sweep_r == SW_WRITE) ||
      ((u_dbuf.u_stage.sweep_next == u_dbuf.u_stage.sweep_word_r + 1'b1) &&
       u_dbuf.u_lines.written_r[u_dbuf.u_stage.sweep_context]));

  assert property (@(posedge i_clk)
      !i_rst_n || !swept_r ||
      ((32'(u_dbuf.u_stage.sweep_mask) + 1 ==
        region_of(sweep_sel_r, 32'(sweep_tier_r)) / SAMP_PER_WORD) &&
       (32'(u_dbuf.u_stage.sweep_base) == base_of(sweep_sel_r, 32'(sweep_tier_r)))));

  assert property (@(posedge i_clk)
      !i_rst_n || (u_dbuf.u_stage.g_regions.table_valid_r == taken_r) &&
      (!taken_r || (u_dbuf.u_stage.g_regions.table_epoch_r == taken_epoch_r)));

  for (genvar k = 0; k < TIERS; k++) begin : g_table
    assert property (@(posedge i_clk)
        !i_rst_n || !taken_r ||
        ((32'(u_dbuf.u_stage.g_regions.mask_r[k]) + 1 ==
          region_of(taken_sel_r, k) / SAMP_PER_WORD) &&
         (32'(u_dbuf.u_stage.g_regions.base_r[k]) == base_of(taken_sel_r, k))));
  end

endmodule
