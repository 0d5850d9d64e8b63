// Channel adder tree and round accumulator of the dedispersion engines.
module igz_sum
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN = FULL_NCHAN,
    parameter  int unsigned BEAMS = 1,
    parameter  int unsigned TIERS = 1,
    localparam int unsigned NENG  = NCHAN / CHAN_PER_BANK
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // WINDOWS
    input  logic                      i_win_valid,
    input  logic     [NENG-1:0][15:0] i_win,
    input  side_t                     i_win_side,
    input  tags_t                     i_sweep_tags,
    // DEDISPERSED SAMPLES
    output logic                      o_dd_valid,
    output dd_beat_t                  o_dd
);

  localparam int unsigned GROUP_SIZE = (NENG < 4) ? NENG : 4;
  localparam int unsigned GROUPS = NENG / GROUP_SIZE;
  localparam int unsigned GROUP_W = Q_W + $clog2(GROUP_SIZE + 1);
  localparam int unsigned TOTAL_W = Q_W + $clog2(NENG + 1);

  typedef logic signed [GROUP_W-1:0] group_sum_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  // ==========================================================================
  // GROUP SUMS
  // ==========================================================================
  group_sum_t [GROUPS-1:0][LANES-1:0] group_sum_r;
  logic                               valid_p1_r;
  side_t                              side_p1_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      always_ff @(posedge i_clk) begin
        group_sum_t sum;
        sum = '0;
        for (int i = 0; i < GROUP_SIZE; i++) begin
          sum += group_sum_t'(q_t'(i_win[g*GROUP_SIZE+i][Q_W*k+:Q_W]));
        end
        if (i_win_valid) begin
          group_sum_r[g][k] <= sum;
        end
      end
    end
  end

  // ==========================================================================
  // TOTAL
  // ==========================================================================
  total_t [LANES-1:0] total_r;
  logic               valid_p2_r;
  side_t              side_p2_r;

  for (genvar k = 0; k < LANES; k++) begin : g_total
    always_ff @(posedge i_clk) begin
      total_t sum;
      sum = '0;
      for (int g = 0; g < GROUPS; g++) begin
        sum += total_t'(group_sum_r[g][k]);
      end
      if (valid_p1_r) begin
        total_r[k] <= sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_p1_r <= 1'b0;
      valid_p2_r <= 1'b0;
    end else begin
      valid_p1_r <= i_win_valid;
      valid_p2_r <= valid_p1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    side_p1_r <= i_win_side;
    side_p2_r <= side_p1_r;
  end

  // ==========================================================================
  // ROUND ACCUMULATION
  // ==========================================================================
  dd_t      [LANES-1:0] acc_r;
  dd_t      [LANES-1:0] acc_nxt;
  tags_t                tags_r;
  logic                 dd_valid_r;
  dd_beat_t             dd_r;
  logic                 last_round;

  assign last_round = (side_p2_r.round == round_t'(ROUNDS - 1));

  for (genvar k = 0; k < LANES; k++) begin : g_acc
    assign acc_nxt[k] = ((side_p2_r.round == '0) ? dd_t'(0) : acc_r[k]) + dd_t'(total_r[k]);
  end

  always_ff @(posedge i_clk) begin
    if (valid_p2_r) begin
      acc_r <= acc_nxt;
    end
    if (valid_p2_r && last_round) begin
      dd_r.dm       <= side_p2_r.dm;
      dd_r.first_dm <= side_p2_r.first_dm;
      dd_r.last_dm  <= side_p2_r.last_dm;
      dd_r.sample   <= acc_nxt;
      dd_r.tags     <= tags_r;
    end
  end

  // The sweep's tags are held by the sequencer until the next sweep starts,
  // long after this sweep's first window
  always_ff @(posedge i_clk) begin
    if (i_win_valid && i_win_side.first_dm && (i_win_side.round == '0)) begin
      tags_r <= i_sweep_tags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dd_valid_r <= 1'b0;
    end else begin
      dd_valid_r <= valid_p2_r && last_round;
    end
  end

  assign o_dd_valid = dd_valid_r;
  assign o_dd = dd_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
`ifndef FORMAL
  // Round counter: every channel of a trial is added exactly once
  round_t expect_round_r;
  dm_t    trial_dm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_round_r <= '0;
    end else if (i_win_valid) begin
      expect_round_r <= i_win_side.round + 1'b1;
    end
    if (i_win_valid && (i_win_side.round == '0)) begin
      trial_dm_r <= i_win_side.dm;
    end
  end

  a_round_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid |-> (i_win_side.round == expect_round_r))
  else $error("igz_sum: round %0d where %0d was due", i_win_side.round, expect_round_r);

  a_round_dm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid && (i_win_side.round != '0) |-> (i_win_side.dm == trial_dm_r));

  a_win_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_win_valid
  ) && (i_win_valid -> !$isunknown(
      {i_win_side, i_win}
  )));

  a_dd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dd_valid |-> !$isunknown(o_dd));

  a_dd_beam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dd_valid |-> (32'(o_dd.tags.beam) < BEAMS));

  a_dd_tier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dd_valid |-> (32'(o_dd.tags.tier) < TIERS));
`endif
`endif

endmodule
