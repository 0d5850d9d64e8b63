// Fire, close and truncate decision of every cluster at a batch end.
module igz_clus_close
  import igz_pkg::*;
#(
    parameter  int unsigned TIERS = 1,
    localparam int unsigned POS_W = (TIERS > 1) ? TRIAL_POS_W : DM_W
) (
    input  logic                                i_clk,
    // LIMITS, TAKEN WITH EACH COMMAND
    input  logic                                i_load,
    input  logic  [             7:0]            i_w,
    input  logic  [            15:0]            i_span_max,
    input  time_t [       TIERS-1:0]            i_end_time,   // searched time of each tier
    /* verilator lint_off UNUSEDSIGNAL */  // every entry waits on tier 0 at one tier
    input  logic  [       TIERS-1:0]            i_bounded,
    input  logic  [       TIERS-1:0][POS_W+1:0] i_reach,      // signed
    // ENTRIES
    input  logic                                i_tier_step,  // take each entry's waiting tier
    input  logic  [CLUS_ENTRIES-1:0][POS_W-1:0] i_dm_hi,
    input  tier_t [CLUS_ENTRIES-1:0]            i_tier_hi,    // highest member tier
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [CLUS_ENTRIES-1:0]            i_valid,
    input  logic  [CLUS_ENTRIES-1:0]            i_fired,
    input  time_t [CLUS_ENTRIES-1:0]            i_first,
    input  time_t [CLUS_ENTRIES-1:0]            i_last,
    // DECISION
    output logic  [CLUS_ENTRIES-1:0]            o_fire,
    output logic  [CLUS_ENTRIES-1:0]            o_close,
    output logic  [CLUS_ENTRIES-1:0]            o_trunc
);

  localparam int unsigned ENTRIES = CLUS_ENTRIES;

  // ==========================================================================
  // LIMITS
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // never read at one tier
  logic  [TIERS-1:0] bounded_r;
  /* verilator lint_on UNUSEDSIGNAL */
  time_t             end_due_r    [  TIERS];  // end - W, per tier
  time_t             due_time     [ENTRIES];  // end - W of the entry's waiting tier
  logic              tier_searched[ENTRIES];  // that tier is no longer planned

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int k = 0; k < TIERS; k++) begin
        end_due_r[k] <= i_end_time[k] - (time_t'(i_w) << k);
      end
      bounded_r <= i_bounded;
    end
  end

  // ==========================================================================
  // WAITING TIER
  // ==========================================================================
  if (TIERS > 1) begin : g_wait
    tier_t wait_r[ENTRIES];  // waiting tier k_c

    // A cluster waits on its highest member tier, or on the tier above when
    // its DM range reaches within that tier's window of the tier's first trial.
    always_ff @(posedge i_clk) begin
      tier_t wait_tier;
      if (i_tier_step) begin
        for (int i = 0; i < ENTRIES; i++) begin
          wait_tier = i_tier_hi[i];
          for (int k = 0; k + 1 < TIERS; k++) begin
            if ((i_tier_hi[i] == tier_t'(k)) && bounded_r[k+1] && ($signed(
                    {2'b00, i_dm_hi[i]}
                ) >= $signed(
                    i_reach[k]
                ))) begin
              wait_tier = tier_t'(k + 1);
            end
          end
          wait_r[i] <= wait_tier;
        end
      end
    end

    always_comb begin
      for (int i = 0; i < ENTRIES; i++) begin
        due_time[i] = end_due_r[wait_r[i]];
        tier_searched[i] = !bounded_r[wait_r[i]];
      end
    end
  end else begin : g_no_wait
    always_comb begin
      for (int i = 0; i < ENTRIES; i++) begin
        due_time[i] = end_due_r[0];
        tier_searched[i] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // DECISION
  // ==========================================================================
  always_comb begin
    time_t            due;
    logic             searched;
    time_t            fire_gap;
    time_t            close_gap;
    time_t            span;
    logic  [TIME_W:0] span_samples;
    logic             span_hit;
    logic             close_time;
    for (int i = 0; i < ENTRIES; i++) begin
      due = due_time[i];
      searched = tier_searched[i];

      // (end - W) - first and (end - W) - last, non-negative when due
      fire_gap = due - i_first[i];
      close_gap = due - i_last[i];
      span = i_last[i] - i_first[i];
      span_samples = {1'b0, span} + 1'b1;
      span_hit = span_samples >= (TIME_W + 1)'(i_span_max);
      close_time = searched || !close_gap[TIME_W-1];
      o_close[i] = i_valid[i] && (close_time || span_hit);
      o_trunc[i] = i_valid[i] && !close_time && span_hit;
      o_fire[i] = i_valid[i] && !i_fired[i] && (searched || !fire_gap[TIME_W-1] || o_close[i]);
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry_check
    a_trunc_closes :
    assert property (@(posedge i_clk) o_trunc[i] |-> o_close[i]);
    a_close_valid :
    assert property (@(posedge i_clk) o_close[i] |-> i_valid[i]);
    a_fire_open :
    assert property (@(posedge i_clk) o_fire[i] |-> i_valid[i] && !i_fired[i]);
    // An unfired cluster fires no later than it closes
    a_close_fires :
    assert property (@(posedge i_clk) o_close[i] && !i_fired[i] |-> o_fire[i]);
    a_searched_closes :
    assert property (@(posedge i_clk) i_valid[i] && tier_searched[i] |-> o_close[i] && !o_trunc[i]);
  end
`endif

endmodule
