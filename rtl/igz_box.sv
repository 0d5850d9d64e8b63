// Boxcar sums of widths 1 to 16 per trial DM, from a per-DM sample history.
module igz_box
  import igz_pkg::*;
#(
    parameter int unsigned NDM_MAX = 1024,
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_dd_valid,
    input  dd_beat_t  i_dd,
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t     i_plan,       // row bases, used at TIERS > 1
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_box_valid,
    output box_beat_t o_box
);

  // ==========================================================================
  // PARAMETERS
  // ==========================================================================
  localparam int unsigned HIST = 15;  // samples kept per DM
  localparam int unsigned SEQ = HIST + LANES;  // history plus the new batch
  localparam int unsigned ROW_W = 192;
  localparam int unsigned ROW_ADDR_W = (NDM_MAX > 1) ? $clog2(NDM_MAX) : 1;
  localparam int unsigned BEAM_BITS = (BEAMS > 1) ? $clog2(BEAMS) : 0;
  localparam int unsigned BEAM_NDM = NDM_MAX / BEAMS;  // rows of one beam
  localparam int unsigned SUM4_W = DD_W + 2;

  typedef logic signed [DD_W-1:0] samp_t;
  typedef logic signed [SUM4_W-1:0] sum4_t;
  typedef logic signed [BOX_W-1:0] sum16_t;

  typedef struct packed {
    dm_t   dm;
    logic  first_dm;
    logic  last_dm;
    tags_t tags;
  } beat_side_t;

  // ==========================================================================
  // HISTORY READ
  // ==========================================================================
  logic                        valid_s1_r;
  logic                        valid_s2_r;
  logic                        valid_s3_r;
  logic                        valid_out_r;
  dd_beat_t                    beat_s1_r;
  dd_beat_t                    beat_s2_r;
  beat_side_t                  side_s3_r;
  logic       [     ROW_W-1:0] row_rdata;
  logic       [     ROW_W-1:0] row_wdata;
  logic       [     ROW_W-1:0] hist_r;
  logic                        ram_en;
  logic                        ram_we;
  logic       [ROW_ADDR_W-1:0] ram_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r  <= 1'b0;
      valid_s2_r  <= 1'b0;
      valid_s3_r  <= 1'b0;
      valid_out_r <= 1'b0;
    end else begin
      valid_s1_r  <= i_dd_valid;
      valid_s2_r  <= valid_s1_r;
      valid_s3_r  <= valid_s2_r;
      valid_out_r <= valid_s3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_s1_r <= i_dd;
    beat_s2_r <= beat_s1_r;
    side_s3_r <= '{
        dm: beat_s2_r.dm,
        first_dm: beat_s2_r.first_dm,
        last_dm: beat_s2_r.last_dm,
        tags: beat_s2_r.tags
    };
    hist_r <= row_rdata;
  end

  // Row of a DM, in its beam's block of rows. DM bits above the beam's
  // trials are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ROW_ADDR_W-1:0] row_of(dm_t dm, beam_t beam);
    if (BEAMS > 1) begin
      row_of = (ROW_ADDR_W'(beam) << (ROW_ADDR_W - BEAM_BITS)) |
               (ROW_ADDR_W'(dm) & ROW_ADDR_W'(BEAM_NDM - 1));
    end else begin
      row_of = ROW_ADDR_W'(dm);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // TIER ROWS
  // ==========================================================================
  logic [ROW_ADDR_W-1:0] row_in;  // of the arriving beat
  logic [ROW_ADDR_W-1:0] row_s2;  // of the beat being written back

  if (TIERS > 1) begin : g_tier_rows
    // The shadow plan may already hold the next plan while old-epoch batches
    // are still swept, so the row bases are copied at the first beat of an
    // epoch and that beat takes them straight from the plan.
    logic                  started_r;
    logic                  epoch_r;
    logic                  new_epoch;
    logic [ROW_ADDR_W-1:0] base_r    [TIERS];
    logic [ROW_ADDR_W-1:0] base_in;
    logic [ROW_ADDR_W-1:0] row_s1_r;
    logic [ROW_ADDR_W-1:0] row_s2_r;

    assign new_epoch = !started_r || (i_dd.tags.epoch != epoch_r);
    assign base_in = new_epoch ? ROW_ADDR_W'(i_plan.tier[i_dd.tags.tier].row_base) :
                                 base_r[i_dd.tags.tier];
    assign row_in = base_in + ROW_ADDR_W'(i_dd.dm);
    assign row_s2 = row_s2_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        started_r <= 1'b0;
        epoch_r   <= 1'b0;
      end else if (i_dd_valid) begin
        started_r <= 1'b1;
        epoch_r   <= i_dd.tags.epoch;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_dd_valid && new_epoch) begin
        for (int k = 0; k < TIERS; k++) begin
          base_r[k] <= ROW_ADDR_W'(i_plan.tier[k].row_base);
        end
      end
      row_s1_r <= row_in;
      row_s2_r <= row_s1_r;
    end
  end else begin : g_rows
    assign row_in = row_of(i_dd.dm, i_dd.tags.beam);
    assign row_s2 = row_of(beat_s2_r.dm, beat_s2_r.tags.beam);
  end

  // Read on arrival, write back two cycles later from the registered row
  assign ram_en   = i_dd_valid || valid_s2_r;
  assign ram_we   = valid_s2_r;
  assign ram_addr = valid_s2_r ? row_s2 : row_in;

  igz_ram_1p #(
      .DEPTH(NDM_MAX),
      .WIDTH(ROW_W)
  ) u_hist_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(row_wdata),
      .i_wmask({ROW_W{1'b1}}),
      .o_rdata(row_rdata)
  );

  // ==========================================================================
  // SAMPLE SEQUENCE
  // ==========================================================================
  samp_t seq[SEQ];

  always_comb begin
    for (int j = 0; j < HIST; j++) begin
      seq[j] = samp_t'(hist_r[j*DD_W+:DD_W]);
    end
    for (int k = 0; k < LANES; k++) begin
      seq[HIST+k] = samp_t'(beat_s2_r.sample[k]);
    end
  end

  always_comb begin
    row_wdata = '0;
    for (int j = 0; j < HIST; j++) begin
      row_wdata[j*DD_W+:DD_W] = seq[j+LANES];
    end
  end

  // ==========================================================================
  // WIDTHS 1, 2 AND 4
  // ==========================================================================
  // Width-4 sums ending at every position from 3 on feed widths 8 and 16
  sum4_t sum1_nxt[  LANES];
  sum4_t sum2_nxt[  LANES];
  sum4_t sum4_nxt[3:SEQ-1];
  sum4_t sum1_r  [  LANES];
  sum4_t sum2_r  [  LANES];
  sum4_t sum4_r  [3:SEQ-1];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      sum1_nxt[k] = sum4_t'(seq[HIST+k]);
      sum2_nxt[k] = sum4_t'(seq[HIST+k-1]) + sum4_t'(seq[HIST+k]);
    end
    for (int j = 3; j < SEQ; j++) begin
      sum4_nxt[j] = sum4_t'(seq[j-3]) + sum4_t'(seq[j-2]) + sum4_t'(seq[j-1]) + sum4_t'(seq[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum1_r <= sum1_nxt;
    sum2_r <= sum2_nxt;
    sum4_r <= sum4_nxt;
  end

  // ==========================================================================
  // WIDTHS 8 AND 16
  // ==========================================================================
  box_beat_t box_nxt;
  box_beat_t box_r;

  always_comb begin
    box_nxt          = '0;
    box_nxt.dm       = side_s3_r.dm;
    box_nxt.first_dm = side_s3_r.first_dm;
    box_nxt.last_dm  = side_s3_r.last_dm;
    box_nxt.tags     = side_s3_r.tags;
    for (int k = 0; k < LANES; k++) begin
      box_nxt.boxcar[k][0] = BOX_W'(sum16_t'(sum1_r[k]));
      box_nxt.boxcar[k][1] = BOX_W'(sum16_t'(sum2_r[k]));
      box_nxt.boxcar[k][2] = BOX_W'(sum16_t'(sum4_r[HIST+k]));
      box_nxt.boxcar[k][3] = BOX_W'(sum16_t'(sum4_r[HIST+k-4]) + sum16_t'(sum4_r[HIST+k]));
      box_nxt.boxcar[k][4] = BOX_W'(sum16_t'(sum4_r[HIST+k-12]) + sum16_t'(sum4_r[HIST+k-8]) +
                                    sum16_t'(sum4_r[HIST+k-4]) + sum16_t'(sum4_r[HIST+k]));
    end
  end

  always_ff @(posedge i_clk) begin
    box_r <= box_nxt;
  end

  assign o_box_valid = valid_out_r;
  assign o_box       = box_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // One beat per 16 cycles keeps the read and the write-back apart
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dd_valid |=> !i_dd_valid [* 15])
  else $error("igz_box: beats closer than 16 cycles");

  a_dm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dd_valid |-> (32'(i_dd.dm) < BEAM_NDM) && (32'(i_dd.tags.beam) < BEAMS))
  else $error("igz_box: DM %0d of beam %0d beyond the beam's rows", i_dd.dm, i_dd.tags.beam);

  if (TIERS > 1) begin : g_tier_checks
    a_tier_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dd_valid |-> (32'(i_dd.tags.tier) < TIERS) &&
                       (32'(g_tier_rows.base_in) + 32'(i_dd.dm) < NDM_MAX))
    else $error("igz_box: trial %0d of tier %0d beyond the rows", i_dd.dm, i_dd.tags.tier);
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_dd_valid));

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_box_valid |-> !$isunknown(
      {o_box.dm, o_box.first_dm, o_box.last_dm}
  ));
`endif

endmodule
