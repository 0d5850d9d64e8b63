// Searched time, trial positions and horizon of the clusterer's tiers.
module igz_clus_horizon
  import igz_pkg::*;
#(
    parameter  int unsigned TIERS = TIERS_LIMIT,
    localparam int unsigned POS_W = TRIAL_POS_W
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // EVENT AT THE HEAD
    input  logic                         i_switch,      // plan switch taken
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, a few fields are used
    input  plan_t                        i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_end,         // batch end taken by the table
    input  tier_t                        i_tier,
    input  time_t                        i_t,
    input  dm_t                          i_dm,
    // LAST BATCH START
    input  time_t                        i_batch_t,
    input  tier_t                        i_batch_tier,
    output time_t                        o_batch_time,
    // CLUSTER TABLE
    output time_t                        o_hit_time,    // decimated time of the hit
    output logic  [POS_W-1:0]            o_hit_pos,
    output time_t [TIERS-1:0]            o_end_time,
    output logic  [TIERS-1:0]            o_bounded,
    output logic  [TIERS-1:0][POS_W+1:0] o_reach,
    // RELEASE
    output time_t                        o_horizon
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  typedef logic [POS_W-1:0] pos_t;  // one-tier position offset by 2^20

  typedef struct packed {
    logic  valid;
    time_t t;
  } unsearched_t;

  logic [TIERS_W-1:0] tiers_r;  // tiers of the plan held, zero before the first
  logic [TIERS_W-1:0] tiers_nxt;
  time_t searched_r[TIERS];
  time_t searched_nxt[TIERS];
  pos_t base_r[TIERS];  // position of each tier's trial 0
  logic [POS_W+1:0] reach_r[TIERS];
  unsearched_t unsearched_r[TIERS];
  unsearched_t pair_r[2];
  time_t horizon_r;
  time_t switch_time;

  // ==========================================================================
  // FUNCTIONS
  // ==========================================================================
  // Last decimated sample of tier sample t
  function automatic time_t tier_time(time_t t, tier_t k);
    tier_time = (t << k) | ((time_t'(1) << k) - 1'b1);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pos_t tier_base(plan_t plan, int k);
    tier_base = POS_ZERO + (pos_t'(plan.tier[k].dm0) << k) - pos_t'(plan.tier[0].dm0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic unsearched_t earliest_of(unsearched_t a, unsearched_t b);
    if (!a.valid || (b.valid && time_before(b.t, a.t))) begin
      earliest_of = b;
    end else begin
      earliest_of = a;
    end
  endfunction

  // ==========================================================================
  // SEARCHED TIME
  // ==========================================================================
  // A switch starts the tiers it adds one sample before the switch, and the
  // tiers it drops count as searched without bound from then on.
  assign tiers_nxt   = i_switch ? i_plan.tiers : tiers_r;
  assign switch_time = i_t << i_tier;

  always_comb begin
    for (int k = 0; k < TIERS; k++) begin
      searched_nxt[k] = searched_r[k];
      if (i_switch && (32'(tiers_r) <= k) && (k < 32'(i_plan.tiers))) begin
        searched_nxt[k] = switch_time - 1'b1;
      end
      if (i_end && (i_tier == tier_t'(k))) begin
        searched_nxt[k] = ((i_t + time_t'(LANES)) << k) - 1'b1;
      end
      o_end_time[k] = searched_nxt[k];
      o_bounded[k]  = (k < 32'(tiers_nxt));
      o_reach[k]    = reach_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tiers_r <= '0;
    end else begin
      tiers_r <= tiers_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TIERS; k++) begin
      searched_r[k] <= searched_nxt[k];
    end
  end

  // ==========================================================================
  // POSITIONS
  // ==========================================================================
  // The reach of tier k is the lowest r_hi whose window meets tier k + 1
  always_ff @(posedge i_clk) begin
    if (i_switch) begin
      for (int k = 0; k < TIERS; k++) begin
        base_r[k]  <= tier_base(i_plan, k);
        reach_r[k] <= '0;
        if (k + 1 < TIERS) begin
          reach_r[k] <= {2'b00, tier_base(i_plan, k + 1)} -
              ((POS_W + 2)'(i_plan.clus_dmwin) << (k + 1));
        end
      end
    end
  end

  assign o_hit_time   = tier_time(i_t, i_tier);
  assign o_hit_pos    = base_r[i_tier] + (pos_t'(i_dm) << i_tier);
  assign o_batch_time = tier_time(i_batch_t, i_batch_tier);

  // ==========================================================================
  // HORIZON
  // ==========================================================================
  // Three register stages behind the searched times, so a batch end shows in
  // the horizon four cycles after it. It spends at least five cycles in the
  // table and the storm step, and the horizon is taken in the sixth, two
  // cycles after it is ready.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TIERS; k++) begin
      unsearched_r[k] <= '{valid: (k < 32'(tiers_r)), t: searched_r[k] + 1'b1};
    end
    pair_r[0] <= earliest_of(unsearched_r[0], unsearched_r[1]);
    pair_r[1] <= earliest_of(unsearched_r[2], unsearched_r[3]);
    horizon_r <= earliest_of(pair_r[0], pair_r[1]).t;
  end

  assign o_horizon = horizon_r;

  if (TIERS != TIERS_LIMIT) begin : g_bad_tiers
    $error("igz_clus_horizon: TIERS must be 4");
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_tiers_planned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_switch |-> ((i_plan.tiers != '0) && (32'(i_plan.tiers) <= TIERS)));

  // A finer tier is never behind a coarser one, because the batches that one
  // decimated sample completes are swept in ascending tier. Tiers outside the
  // plan keep stale times and are left out.
  for (genvar k = 1; k < TIERS; k++) begin : g_order_check
    a_finer_not_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(tiers_r) > k) |-> !time_before(
        searched_r[k-1], searched_r[k]
    ))
    else $error("igz_clus_horizon: tier %0d searched beyond tier %0d", k, k - 1);
  end
`endif

endmodule
