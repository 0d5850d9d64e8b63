// Batch staging and per-channel delay lines of the dedispersion engines.
module igz_dbuf
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN = FULL_NCHAN,
    parameter  int unsigned BEAMS = 1,
    parameter  int unsigned TIERS = 1,
    localparam int unsigned NENG  = NCHAN / CHAN_PER_BANK
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // SAMPLES FROM RFI
    input  logic                           i_samp_valid,
    output logic                           o_samp_ready,
    input  samp_t                          i_samp,
    // STAGED BATCH
    output logic                           o_staged,
    output tags_t                          o_stage_tags,
    input  logic                           i_sweep_start,
    output logic                           o_write_done,
    // SWEEP READS
    input  logic                           i_rd_valid,
    input  logic  [ NENG-1:0][DELAY_W-1:0] i_rd_delay,
    input  side_t                          i_rd_side,
    output logic                           o_win_valid,
    output logic  [ NENG-1:0][       15:0] o_win,
    output side_t                          o_win_side,
    // PLAN
    input  plan_t                          i_plan,
    // EVENTS
    output logic                           o_stall,
    output logic  [BEAMS-1:0]              o_slot_free
);

  // GEOMETRY
  localparam int unsigned CONTEXTS = BEAMS * TIERS;
  localparam int unsigned CIDX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned REGION_W = WORD_W - $clog2(BEAMS);
  localparam int unsigned BANKS_PER_STAGE = (NENG < 4) ? NENG : 4;
  localparam int unsigned STAGE_RAMS = NENG / BANKS_PER_STAGE;
  localparam int unsigned CPS_W = $clog2(BANKS_PER_STAGE * CHAN_PER_BANK);
  localparam int unsigned WORD_BITS = SAMP_PER_WORD * Q_W;

  // SWEPT REGION AND COPY
  logic [CIDX_W-1:0] sweep_context;
  logic [REGION_W-1:0] sweep_word;
  logic [REGION_W-1:0] sweep_next;
  word_t sweep_base;
  logic [REGION_W-1:0] sweep_mask;
  logic copy_busy;
  logic copy_write;
  logic [CPS_W-1:0] copy_index;
  logic [STAGE_RAMS-1:0][WORD_BITS-1:0] stage_word;

  // STAGING AND SWEEP ORDER
  igz_dbuf_stage #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_stage (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_samp_valid   (i_samp_valid),
      .o_samp_ready   (o_samp_ready),
      .i_samp         (i_samp),
      .o_staged       (o_staged),
      .o_stage_tags   (o_stage_tags),
      .i_sweep_start  (i_sweep_start),
      .o_write_done   (o_write_done),
      .i_plan         (i_plan),
      .o_sweep_context(sweep_context),
      .o_sweep_word   (sweep_word),
      .o_sweep_next   (sweep_next),
      .o_sweep_base   (sweep_base),
      .o_sweep_mask   (sweep_mask),
      .o_copy_busy    (copy_busy),
      .o_copy_write   (copy_write),
      .o_copy_index   (copy_index),
      .o_stage_word   (stage_word),
      .o_stall        (o_stall),
      .o_slot_free    (o_slot_free)
  );

  // DELAY LINES
  igz_dbuf_lines #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_lines (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep_context(sweep_context),
      .i_sweep_word   (sweep_word),
      .i_sweep_next   (sweep_next),
      .i_sweep_base   (sweep_base),
      .i_sweep_mask   (sweep_mask),
      .i_copy_busy    (copy_busy),
      .i_write_done   (o_write_done),
      .i_copy_write   (copy_write),
      .i_copy_index   (copy_index),
      .i_stage_word   (stage_word),
      .i_rd_valid     (i_rd_valid),
      .i_rd_delay     (i_rd_delay),
      .i_rd_side      (i_rd_side),
      .o_win_valid    (o_win_valid),
      .o_win          (o_win),
      .o_win_side     (o_win_side)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  a_rd_outside_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> !copy_busy && !i_sweep_start);
`endif
`endif

endmodule
