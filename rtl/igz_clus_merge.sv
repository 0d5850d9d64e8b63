// Member compare and merge reduction of a hit with the clusters it joins.
module igz_clus_merge
  import igz_pkg::*;
#(
    parameter int unsigned TIERS = 1,
    localparam int unsigned POS_W = (TIERS > 1) ? TRIAL_POS_W : DM_W,
    localparam int unsigned SUM_W = 20  // sum of 16 saturated sizes
) (
    input  logic                                        i_clk,
    input  logic                                        i_compare,      // stage A
    input  logic                                        i_reduce,       // stage B
    // HIT
    /* verilator lint_off UNUSEDSIGNAL */  // only the time and S/N are read
    input  hit_t                                        i_hit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [               POS_W-1:0]            i_hit_pos,
    input  tier_t                                       i_hit_tier,
    // ENTRIES
    input  logic  [        CLUS_ENTRIES-1:0]            i_merge,        // entries that take the hit
    input  time_t [        CLUS_ENTRIES-1:0]            i_first,
    input  time_t [        CLUS_ENTRIES-1:0]            i_last,
    input  logic  [        CLUS_ENTRIES-1:0][POS_W-1:0] i_dm_lo,
    input  logic  [        CLUS_ENTRIES-1:0][POS_W-1:0] i_dm_hi,
    input  logic  [        CLUS_ENTRIES-1:0][     15:0] i_size,
    /* verilator lint_off UNUSEDSIGNAL */  // only the best key and tier are read
    input  hit_t  [        CLUS_ENTRIES-1:0]            i_best,
    input  tier_t [        CLUS_ENTRIES-1:0]            i_tier_hi,      // not read at one tier
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [        CLUS_ENTRIES-1:0][POS_W-1:0] i_best_pos,
    // MERGED CLUSTER, HIT INCLUDED
    output time_t                                       o_first,
    output time_t                                       o_last,
    output logic  [               POS_W-1:0]            o_dm_lo,
    output logic  [               POS_W-1:0]            o_dm_hi,
    output tier_t                                       o_tier_hi,
    output logic  [               SUM_W-1:0]            o_size,
    output logic  [               POS_W-1:0]            o_best_pos,
    output logic                                        o_best_is_hit,
    output logic  [$clog2(CLUS_ENTRIES)-1:0]            o_best_idx
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  localparam int unsigned ENTRIES = CLUS_ENTRIES;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned PARTS = 4;  // tree outputs after the first two levels

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ENTRIES-1:0] vec_t;
  typedef logic [POS_W-1:0] pos_t;

  // Partial result of the merge reduction. The tier fields are on top, so
  // the one-tier stage register leaves them out.
  typedef struct packed {
    tier_t            tier_hi;
    tier_t            best_tier;
    logic             valid;
    time_t            first;
    time_t            last;
    pos_t             dm_lo;
    pos_t             dm_hi;
    logic [SUM_W-1:0] size;
    snr_t             best_snr;
    time_t            best_t;
    pos_t             best_pos;
    logic             best_is_hit;
    idx_t             best_idx;
  } part_t;

  localparam int unsigned PART_W = $bits(part_t) - ((TIERS > 1) ? 0 : 2 * TIER_W);

  // ==========================================================================
  // FUNCTIONS
  // ==========================================================================
  // Member a is better than member b
  function automatic logic better(snr_t snr_a, time_t t_a, pos_t pos_a, tier_t tier_a, snr_t snr_b,
                                  time_t t_b, pos_t pos_b, tier_t tier_b);
    if (snr_a != snr_b) begin
      better = snr_a > snr_b;
    end else if (t_a != t_b) begin
      better = time_before(t_a, t_b);
    end else if ((TIERS == 1) || (pos_a != pos_b)) begin
      better = pos_a < pos_b;
    end else begin
      better = tier_a < tier_b;
    end
  endfunction

  function automatic tier_t tier_max(tier_t a, tier_t b);
    tier_max = (b > a) ? b : a;
  endfunction

  function automatic part_t combine(part_t a, part_t b);
    part_t result;
    if (!a.valid) begin
      result = b;
    end else if (!b.valid) begin
      result = a;
    end else begin
      result.valid = 1'b1;
      result.first = time_before(b.first, a.first) ? b.first : a.first;
      result.last = time_before(a.last, b.last) ? b.last : a.last;
      result.dm_lo = (b.dm_lo < a.dm_lo) ? b.dm_lo : a.dm_lo;
      result.dm_hi = (b.dm_hi > a.dm_hi) ? b.dm_hi : a.dm_hi;
      result.tier_hi = tier_max(a.tier_hi, b.tier_hi);
      result.size = a.size + b.size;
      if (better(
              b.best_snr,
              b.best_t,
              b.best_pos,
              b.best_tier,
              a.best_snr,
              a.best_t,
              a.best_pos,
              a.best_tier
          )) begin
        result.best_snr = b.best_snr;
        result.best_t = b.best_t;
        result.best_pos = b.best_pos;
        result.best_tier = b.best_tier;
        result.best_is_hit = b.best_is_hit;
        result.best_idx = b.best_idx;
      end else begin
        result.best_snr = a.best_snr;
        result.best_t = a.best_t;
        result.best_pos = a.best_pos;
        result.best_tier = a.best_tier;
        result.best_is_hit = a.best_is_hit;
        result.best_idx = a.best_idx;
      end
    end
    combine = result;
  endfunction

  // ==========================================================================
  // STAGE A: MEMBER COMPARE
  // ==========================================================================
  vec_t first_hit_nxt;
  vec_t last_hit_nxt;
  vec_t best_hit_nxt;
  vec_t first_hit_r;
  vec_t last_hit_r;
  vec_t best_hit_r;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      first_hit_nxt[i] = time_before(i_hit.t, i_first[i]);
      last_hit_nxt[i] = time_before(i_last[i], i_hit.t);
      best_hit_nxt[i] = better(
        i_hit.snr,
        i_hit.t,
        i_hit_pos,
        i_hit_tier,
        i_best[i].snr,
        i_best[i].t,
        i_best_pos[i],
        i_best[i].tier
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_compare) begin
      first_hit_r <= first_hit_nxt;
      last_hit_r  <= last_hit_nxt;
      best_hit_r  <= best_hit_nxt;
    end
  end

  // ==========================================================================
  // STAGE B: FIRST TREE LEVELS
  // ==========================================================================
  part_t              leaf        [  ENTRIES];
  part_t              level1      [ENTRIES/2];
  part_t              level2      [    PARTS];
  logic  [PART_W-1:0] part_store_r[    PARTS];

  // Each leaf already holds the hit folded into its entry
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      leaf[i].valid = i_merge[i];
      leaf[i].first = first_hit_r[i] ? i_hit.t : i_first[i];
      leaf[i].last = last_hit_r[i] ? i_hit.t : i_last[i];
      leaf[i].dm_lo = (i_hit_pos < i_dm_lo[i]) ? i_hit_pos : i_dm_lo[i];
      leaf[i].dm_hi = (i_hit_pos > i_dm_hi[i]) ? i_hit_pos : i_dm_hi[i];
      leaf[i].tier_hi = (TIERS > 1) ? tier_max(i_hit_tier, i_tier_hi[i]) : '0;
      leaf[i].size = SUM_W'(i_size[i]);
      leaf[i].best_snr = best_hit_r[i] ? i_hit.snr : i_best[i].snr;
      leaf[i].best_t = best_hit_r[i] ? i_hit.t : i_best[i].t;
      leaf[i].best_pos = best_hit_r[i] ? i_hit_pos : i_best_pos[i];
      leaf[i].best_tier = ((TIERS > 1) && !best_hit_r[i]) ? i_best[i].tier : i_hit_tier;
      leaf[i].best_is_hit = best_hit_r[i];
      leaf[i].best_idx = idx_t'(i);
    end
    for (int i = 0; i < ENTRIES / 2; i++) begin
      level1[i] = combine(leaf[2*i], leaf[2*i+1]);
    end
    for (int i = 0; i < PARTS; i++) begin
      level2[i] = combine(level1[2*i], level1[2*i+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_reduce) begin
      for (int i = 0; i < PARTS; i++) begin
        part_store_r[i] <= level2[i][PART_W-1:0];
      end
    end
  end

  // ==========================================================================
  // STAGE C: LAST TREE LEVELS
  // ==========================================================================
  part_t part_r[PARTS];
  part_t level3[2];
  /* verilator lint_off UNUSEDSIGNAL */  // the best key only steers the tree
  part_t merged;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < PARTS; i++) begin
      part_r[i] = part_t'($bits(part_t)'(part_store_r[i]));
    end
    level3[0] = combine(part_r[0], part_r[1]);
    level3[1] = combine(part_r[2], part_r[3]);
    merged = combine(level3[0], level3[1]);
  end

  assign o_first       = merged.first;
  assign o_last        = merged.last;
  assign o_dm_lo       = merged.dm_lo;
  assign o_dm_hi       = merged.dm_hi;
  assign o_tier_hi     = merged.tier_hi;
  assign o_size        = merged.size + 1'b1;
  assign o_best_pos    = merged.best_pos;
  assign o_best_is_hit = merged.best_is_hit;
  assign o_best_idx    = merged.best_idx;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic reduce_r;  // stage C holds a merged cluster

  always_ff @(posedge i_clk) begin
    reduce_r <= i_reduce;
  end

  a_merged_known :
  assert property (@(posedge i_clk) reduce_r && merged.valid |-> !$isunknown(
      {o_first, o_last, o_dm_lo, o_dm_hi, o_tier_hi, o_size, o_best_pos, o_best_is_hit, o_best_idx}
  ));

  // Every leaf range holds the hit, so a merged range is never empty
  for (genvar p = 0; p < PARTS; p++) begin : g_part_check
    a_range_order :
    assert property (@(posedge i_clk)
        i_reduce && level2[p].valid |-> (level2[p].dm_lo <= level2[p].dm_hi));
  end

  if (TIERS == 1) begin : g_one_tier_check
    a_tier_zero :
    assert property (@(posedge i_clk) o_tier_hi == '0);
  end
`endif

endmodule
