// Sixteen-entry cluster table with parallel friend compare, merge and close.
module igz_clus_table
  import igz_pkg::*;
#(
    parameter  int unsigned BEAMS = 1,
    parameter  int unsigned TIERS = 1,
    localparam int unsigned POS_W = (TIERS > 1) ? TRIAL_POS_W : DM_W
) (
    input logic i_clk,
    input logic i_rst_n,
    // LIMITS
    input logic [7:0] i_w,
    input logic [DM_W-1:0] i_dmwin,
    input logic [15:0] i_span_max,
    input logic [TIERS-1:0] i_bounded,  // tier is planned
    input logic [TIERS-1:0][POS_W+1:0] i_reach,  // signed, lowest r_hi that waits on the tier above
    // COMMANDS
    output logic o_ready,
    input logic i_hit_valid,
    input hit_t i_hit,  // time in decimated samples
    input logic [POS_W-1:0] i_hit_pos,  // DM, or position offset by 2^20
    input logic i_end_valid,
    input time_t [TIERS-1:0] i_end_time,  // searched time of each tier
    output logic o_idle,
    // BEAM CONTEXT
    input logic i_swap_valid,
    input beam_t i_swap_beam,
    input beam_t i_swap_bank,  // bank that parks the incoming beam
    // CLOSED RECORDS
    output logic o_close_valid,
    output rec_t o_close_rec,
    output time_t o_close_time,
    output logic [POS_W-1:0] o_close_pos,
    // STATUS
    output logic o_open,
    output logic [4:0] o_fire_num,
    output logic [BEAMS-1:0] o_unfired,
    output logic o_min_valid,
    output time_t o_min_first,
    output logic o_settled
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  localparam int unsigned ENTRIES = CLUS_ENTRIES;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned SUM_W = 20;  // sum of 16 saturated sizes
  localparam int unsigned SIZE_W = 16;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ENTRIES-1:0] vec_t;
  typedef logic [ENTRIES-1:0][ENTRIES-1:0] age_t;  // [i][j]: entry i opened before entry j
  typedef logic [SIZE_W-1:0] size_t;
  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HIT_CMP,
    ST_HIT_RED,
    ST_HIT_WR,
    ST_END_TIER,
    ST_END_CMP,
    ST_END_CLOSE
  } state_e;

  // ==========================================================================
  // STATE
  // ==========================================================================
  state_e               state_r;
  logic                 accept;
  vec_t                 valid_r;
  vec_t                 fired_r;
  age_t                 older_r;
  time_t                first_r                        [ENTRIES];
  time_t                last_r                         [ENTRIES];
  pos_t                 dm_lo_r                        [ENTRIES];
  pos_t                 dm_hi_r                        [ENTRIES];
  size_t                size_r                         [ENTRIES];
  hit_t                 best_r                         [ENTRIES];

  // Tier fields, written at TIERS > 1 only
  tier_t                tier_hi_r                      [ENTRIES];  // highest member tier
  pos_t                 best_pos_r                     [ENTRIES];
  pos_t                 best_pos                       [ENTRIES];

  hit_t                 hit_r;
  tier_t                hit_tier;
  pos_t                 hit_pos_r;
  pos_t                 hit_pos;
  time_t                hit_late_r;  // t + W
  time_t                hit_early_r;  // t - W
  logic   [    POS_W:0] dm_high_r;  // d + DMWIN
  logic   [  POS_W+1:0] dm_low_r;  // d - DMWIN, signed

  // Stage A and B results
  vec_t                 friend_r;
  vec_t                 merge_r;
  vec_t                 survivor_r;
  logic                 merge_fired_r;

  // Batch end
  vec_t                 close_due_r;
  vec_t                 trunc_r;

  // Outputs
  logic                 close_valid_r;
  rec_t                 close_rec_r;
  time_t                close_time_r;
  pos_t                 close_pos_r;
  logic                 open_r;
  vec_t                 fire_vec_r;
  logic                 victim_fire_r;
  logic   [  BEAMS-1:0] unfired_r;

  // Earliest-first search
  logic                 min_valid;
  time_t                min_first;
  idx_t                 min_idx;
  logic   [        1:0] settle_r;

  // Packed copies of the entries for the sub-units
  time_t  [ENTRIES-1:0] first_all;
  time_t  [ENTRIES-1:0] last_all;
  pos_t   [ENTRIES-1:0] dm_lo_all;
  pos_t   [ENTRIES-1:0] dm_hi_all;
  size_t  [ENTRIES-1:0] size_all;
  hit_t   [ENTRIES-1:0] best_all;
  pos_t   [ENTRIES-1:0] best_pos_all;
  tier_t  [ENTRIES-1:0] tier_hi_all;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      best_pos[i] = (TIERS > 1) ? best_pos_r[i] : pos_t'(best_r[i].dm);
      first_all[i] = first_r[i];
      last_all[i] = last_r[i];
      dm_lo_all[i] = dm_lo_r[i];
      dm_hi_all[i] = dm_hi_r[i];
      size_all[i] = size_r[i];
      best_all[i] = best_r[i];
      best_pos_all[i] = best_pos[i];
      tier_hi_all[i] = (TIERS > 1) ? tier_hi_r[i] : '0;
    end
  end

  // ==========================================================================
  // AGE HELPERS
  // ==========================================================================
  // One-hot of the oldest member of a set
  function automatic vec_t oldest(vec_t set, age_t older);
    vec_t result;
    for (int i = 0; i < ENTRIES; i++) begin
      result[i] = set[i];
      for (int j = 0; j < ENTRIES; j++) begin
        if (j != i && set[j] && !older[i][j]) begin
          result[i] = 1'b0;
        end
      end
    end
    oldest = result;
  endfunction

  function automatic idx_t encode(vec_t onehot);
    idx_t result;
    result = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (onehot[i]) begin
        result = result | idx_t'(i);
      end
    end
    encode = result;
  endfunction

  // ==========================================================================
  // STAGE A: FRIEND COMPARE
  // ==========================================================================
  vec_t friend_nxt;

  // The window is folded into the hit when it is accepted, so each entry needs
  // only two-input compares here.
  always_comb begin
    logic dm_low_ok;
    for (int i = 0; i < ENTRIES; i++) begin
      dm_low_ok = dm_low_r[POS_W+1] || (dm_low_r[POS_W:0] <= {1'b0, dm_hi_r[i]});
      friend_nxt[i] = valid_r[i] && !time_before(hit_late_r, first_r[i]) &&
          !time_before(last_r[i], hit_early_r) && (dm_high_r >= {1'b0, dm_lo_r[i]}) && dm_low_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_HIT_CMP) begin
      friend_r <= friend_nxt;
    end
  end

  // ==========================================================================
  // STAGE B: MERGE SET
  // ==========================================================================
  vec_t fired_friend;
  vec_t target;
  vec_t merge;
  vec_t survivor;

  assign fired_friend = friend_r & fired_r;
  assign target = oldest(fired_friend, older_r);
  assign merge = (friend_r & ~fired_r) | target;
  assign survivor = oldest(merge, older_r);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_HIT_RED) begin
      merge_r <= merge;
      survivor_r <= survivor;
      merge_fired_r <= |(merge & fired_r);
    end
  end

  // ==========================================================================
  // STAGE C: MERGED CLUSTER AND NEW ENTRY
  // ==========================================================================
  time_t             merged_first;
  time_t             merged_last;
  pos_t              merged_dm_lo;
  pos_t              merged_dm_hi;
  /* verilator lint_off UNUSEDSIGNAL */  // one tier: not stored
  tier_t             merged_tier_hi;
  pos_t              merged_best_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [SUM_W-1:0] merged_size;
  logic              merged_best_is_hit;
  idx_t              merged_best_idx;
  hit_t              merged_best;
  logic              new_cluster;
  logic              table_full;
  vec_t              free_slot;
  vec_t              victim;
  vec_t              slot;
  idx_t              victim_idx;

  igz_clus_merge #(
      .TIERS(TIERS)
  ) u_merge (
      .i_clk        (i_clk),
      .i_compare    (state_r == ST_HIT_CMP),
      .i_reduce     (state_r == ST_HIT_RED),
      .i_hit        (hit_r),
      .i_hit_pos    (hit_pos),
      .i_hit_tier   (hit_tier),
      .i_merge      (merge),
      .i_first      (first_all),
      .i_last       (last_all),
      .i_dm_lo      (dm_lo_all),
      .i_dm_hi      (dm_hi_all),
      .i_size       (size_all),
      .i_best       (best_all),
      .i_tier_hi    (tier_hi_all),
      .i_best_pos   (best_pos_all),
      .o_first      (merged_first),
      .o_last       (merged_last),
      .o_dm_lo      (merged_dm_lo),
      .o_dm_hi      (merged_dm_hi),
      .o_tier_hi    (merged_tier_hi),
      .o_size       (merged_size),
      .o_best_pos   (merged_best_pos),
      .o_best_is_hit(merged_best_is_hit),
      .o_best_idx   (merged_best_idx)
  );

  assign merged_best = merged_best_is_hit ? hit_r : best_r[merged_best_idx];

  assign new_cluster = (merge_r == '0);
  assign table_full  = &valid_r;

  // Lowest free entry
  always_comb begin
    free_slot = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        free_slot = '0;
        free_slot[i] = 1'b1;
      end
    end
  end

  assign victim_idx = min_idx;
  always_comb begin
    victim = '0;
    victim[victim_idx] = table_full;
  end
  assign slot = table_full ? victim : free_slot;

  // ==========================================================================
  // BATCH END
  // ==========================================================================
  vec_t fire_nxt;
  vec_t close_nxt;
  vec_t trunc_nxt;
  vec_t pick;
  idx_t pick_idx;

  igz_clus_close #(
      .TIERS(TIERS)
  ) u_close (
      .i_clk      (i_clk),
      .i_load     (accept),
      .i_w        (i_w),
      .i_span_max (i_span_max),
      .i_end_time (i_end_time),
      .i_bounded  (i_bounded),
      .i_reach    (i_reach),
      .i_tier_step(state_r == ST_END_TIER),
      .i_dm_hi    (dm_hi_all),
      .i_tier_hi  (tier_hi_all),
      .i_valid    (valid_r),
      .i_fired    (fired_r),
      .i_first    (first_all),
      .i_last     (last_all),
      .o_fire     (fire_nxt),
      .o_close    (close_nxt),
      .o_trunc    (trunc_nxt)
  );

  assign pick = oldest(close_due_r, older_r);
  assign pick_idx = encode(pick);

  // ==========================================================================
  // BEAM CONTEXTS
  // ==========================================================================
  // At BEAMS > 1 the live table belongs to the beam being swept, and the other
  // beams are parked in BEAMS - 1 flop banks, exchanged while the table is
  // idle. Banks that only load and hold cost about 3,700 flops each and no
  // logic, where a table per beam would repeat the compare, merge and
  // earliest-first trees that make up most of the unit's cells. The live table
  // also keeps the single-beam paths at 96 MHz, with one more mux on its load
  // input.
  typedef struct packed {
    vec_t valid;
    vec_t fired;
    age_t older;
  } ctx_ctl_t;

  typedef struct packed {
    logic [ENTRIES-1:0][TIME_W-1:0] first;
    logic [ENTRIES-1:0][TIME_W-1:0] last;
    logic [ENTRIES-1:0][POS_W-1:0]  dm_lo;
    logic [ENTRIES-1:0][POS_W-1:0]  dm_hi;
    logic [ENTRIES-1:0][SIZE_W-1:0] size;
    hit_t [ENTRIES-1:0]             best;
  } ctx_data_t;

  logic      swap;
  beam_t     beam_now;
  ctx_ctl_t  save_ctl;
  ctx_data_t save_data;
  ctx_ctl_t  load_ctl;
  ctx_data_t load_data;

  assign save_ctl = '{valid: valid_r, fired: fired_r, older: older_r};

  assign save_data = '{
          first: first_all,
          last: last_all,
          dm_lo: dm_lo_all,
          dm_hi: dm_hi_all,
          size: size_all,
          best: best_all
      };

  igz_clus_park #(
      .BEAMS (BEAMS),
      .CTL_W ($bits(ctx_ctl_t)),
      .DATA_W($bits(ctx_data_t))
  ) u_park (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_swap_valid(i_swap_valid),
      .i_swap_beam (i_swap_beam),
      .i_swap_bank (i_swap_bank),
      .i_save_ctl  (save_ctl),
      .i_save_data (save_data),
      .o_swap      (swap),
      .o_beam      (beam_now),
      .o_load_ctl  (load_ctl),
      .o_load_data (load_data)
  );

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  logic live_r;

  // Ready is gated by a register, not by the reset pin, so it stays low in
  // reset and in the first cycle after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign o_ready  = live_r && ((state_r == ST_IDLE) || (state_r == ST_HIT_WR));
  assign o_idle   = (state_r == ST_IDLE);
  assign accept   = o_ready && (i_hit_valid || i_end_valid);
  assign hit_tier = (TIERS > 1) ? hit_r.tier : '0;
  assign hit_pos  = (TIERS > 1) ? hit_pos_r : pos_t'(hit_r.dm);

  // The hit's windows scale with its tier
  always_ff @(posedge i_clk) begin
    time_t hit_w;
    pos_t  hit_dmwin;
    if (accept) begin
      hit_w = time_t'(i_w);
      hit_dmwin = pos_t'(i_dmwin);
      if (TIERS > 1) begin
        hit_w = hit_w << i_hit.tier;
        hit_dmwin = hit_dmwin << i_hit.tier;
      end
      hit_r <= i_hit;
      hit_pos_r <= i_hit_pos;
      hit_late_r <= i_hit.t + hit_w;
      hit_early_r <= i_hit.t - hit_w;
      dm_high_r <= {1'b0, i_hit_pos} + {1'b0, hit_dmwin};
      dm_low_r <= {2'b00, i_hit_pos} - {2'b00, hit_dmwin};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_HIT_CMP:  state_r <= ST_HIT_RED;
        ST_HIT_RED:  state_r <= ST_HIT_WR;
        ST_END_TIER: state_r <= ST_END_CMP;
        ST_END_CMP:  state_r <= ST_END_CLOSE;
        ST_END_CLOSE: begin
          if ((close_due_r & ~pick) == '0) begin
            state_r <= ST_IDLE;
          end
        end
        default: begin
          if (accept && i_hit_valid) begin
            state_r <= ST_HIT_CMP;
          end else if (accept && i_end_valid) begin
            state_r <= (TIERS > 1) ? ST_END_TIER : ST_END_CMP;
          end else begin
            state_r <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // TABLE UPDATE
  // ==========================================================================
  logic write_hit;
  logic write_close;
  logic early_close;

  assign write_hit   = (state_r == ST_HIT_WR);
  assign write_close = (state_r == ST_END_CLOSE) && (close_due_r != '0);
  assign early_close = write_hit && new_cluster && table_full;

  // Control bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      fired_r <= '0;
      close_due_r <= '0;
      trunc_r <= '0;
      older_r <= '0;
    end else begin
      if (write_hit) begin
        if (new_cluster) begin
          valid_r <= valid_r | slot;
          fired_r <= fired_r & ~slot;
          for (int i = 0; i < ENTRIES; i++) begin
            if (slot[i]) begin
              older_r[i] <= '0;
            end else begin
              older_r[i] <= older_r[i] | slot;
            end
          end
        end else begin
          valid_r <= (valid_r & ~merge_r) | survivor_r;
          fired_r <= (fired_r & ~merge_r) | (survivor_r & {ENTRIES{merge_fired_r}});
        end
      end

      if (state_r == ST_END_CMP) begin
        fired_r <= fired_r | fire_nxt;
        close_due_r <= close_nxt;
        trunc_r <= trunc_nxt;
      end

      if (write_close) begin
        valid_r <= valid_r & ~pick;
        close_due_r <= close_due_r & ~pick;
      end

      if (swap) begin
        valid_r <= load_ctl.valid;
        fired_r <= load_ctl.fired;
        older_r <= load_ctl.older;
      end
    end
  end

  // Entry contents. The tier of the best member is written as zero at one
  // tier, because synthesis keeps a field that only feeds itself.
  always_ff @(posedge i_clk) begin
    if (write_hit) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (new_cluster && slot[i]) begin
          first_r[i] <= hit_r.t;
          last_r[i] <= hit_r.t;
          dm_lo_r[i] <= hit_pos;
          dm_hi_r[i] <= hit_pos;
          size_r[i] <= size_t'(1);
          best_r[i] <= hit_r;
          best_r[i].tier <= hit_tier;
          if (TIERS > 1) begin
            tier_hi_r[i]  <= hit_tier;
            best_pos_r[i] <= hit_pos;
          end
        end else if (!new_cluster && survivor_r[i]) begin
          first_r[i] <= merged_first;
          last_r[i] <= merged_last;
          dm_lo_r[i] <= merged_dm_lo;
          dm_hi_r[i] <= merged_dm_hi;
          size_r[i] <= (merged_size > SUM_W'({SIZE_W{1'b1}})) ? {SIZE_W{1'b1}} :
              merged_size[SIZE_W-1:0];
          best_r[i] <= merged_best;
          if (TIERS == 1) begin
            best_r[i].tier <= '0;
          end
          if (TIERS > 1) begin
            tier_hi_r[i]  <= merged_tier_hi;
            best_pos_r[i] <= merged_best_pos;
          end
        end
      end
    end else if (swap) begin
      for (int i = 0; i < ENTRIES; i++) begin
        first_r[i] <= load_data.first[i];
        last_r[i]  <= load_data.last[i];
        dm_lo_r[i] <= load_data.dm_lo[i];
        dm_hi_r[i] <= load_data.dm_hi[i];
        size_r[i]  <= load_data.size[i];
        best_r[i]  <= load_data.best[i];
        if (TIERS == 1) begin
          best_r[i].tier <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // CLOSED RECORDS AND FIRING
  // ==========================================================================
  rec_t victim_rec;
  rec_t pick_rec;

  igz_clus_record #(
      .TIERS(TIERS)
  ) u_victim_rec (
      .i_best     (best_r[victim_idx]),
      .i_size     (size_r[victim_idx]),
      .i_dm_lo    (dm_lo_r[victim_idx]),
      .i_dm_hi    (dm_hi_r[victim_idx]),
      .i_truncated(1'b1),
      .o_rec      (victim_rec)
  );

  igz_clus_record #(
      .TIERS(TIERS)
  ) u_pick_rec (
      .i_best     (best_r[pick_idx]),
      .i_size     (size_r[pick_idx]),
      .i_dm_lo    (dm_lo_r[pick_idx]),
      .i_dm_hi    (dm_hi_r[pick_idx]),
      .i_truncated(trunc_r[pick_idx]),
      .o_rec      (pick_rec)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid_r <= 1'b0;
      open_r <= 1'b0;
      fire_vec_r <= '0;
      victim_fire_r <= 1'b0;
    end else begin
      close_valid_r <= early_close || write_close;
      open_r <= write_hit && new_cluster;
      fire_vec_r <= (state_r == ST_END_CMP) ? fire_nxt : '0;
      victim_fire_r <= early_close && !fired_r[victim_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (early_close) begin
      close_rec_r  <= victim_rec;
      close_time_r <= best_r[victim_idx].t;
      close_pos_r  <= best_pos[victim_idx];
    end else begin
      close_rec_r  <= pick_rec;
      close_time_r <= best_r[pick_idx].t;
      close_pos_r  <= best_pos[pick_idx];
    end
  end

  // The flag of a parked beam keeps the value it had when it was swapped out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unfired_r <= '0;
    end else begin
      for (int b = 0; b < BEAMS; b++) begin
        if (beam_now == beam_t'(b)) begin
          unfired_r[b] <= |(valid_r & ~fired_r);
        end
      end
    end
  end

  assign o_close_valid = close_valid_r;
  assign o_close_rec = close_rec_r;
  assign o_close_time = close_time_r;
  assign o_close_pos = close_pos_r;
  assign o_open = open_r;
  assign o_fire_num = 5'($countones(fire_vec_r)) + 5'(victim_fire_r);
  assign o_unfired = unfired_r;

  // ==========================================================================
  // EARLIEST FIRST TIME
  // ==========================================================================
  igz_clus_earliest u_earliest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r),
      .i_first(first_all),
      .i_older(older_r),
      .o_valid(min_valid),
      .o_first(min_first),
      .o_idx  (min_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (write_hit || write_close || (state_r == ST_END_CMP) || swap) begin
      settle_r <= '0;
    end else if (settle_r != 2'd2) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  assign o_min_valid = min_valid;
  assign o_min_first = min_first;
  assign o_settled   = (settle_r == 2'd2);

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Each entry fires once, and only while it is open
  a_fire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_END_CMP) |-> ((fire_nxt & (fired_r | ~valid_r)) == '0));
  a_close_fired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_close |-> ((pick & ~fired_r) == '0));
  a_close_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_close |-> ((pick & ~valid_r) == '0));
  // The early-close choice must see the table as it is now
  a_victim_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_close |-> (o_settled && min_valid && valid_r[victim_idx]));
  a_survivor_in_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_hit && !new_cluster) |-> ($onehot(
      survivor_r
  ) && ((survivor_r & ~merge_r) == '0)));
  // Two fired clusters never merge
  a_one_fired_in_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_hit |-> $onehot0(
      merge_r & fired_r
  ));
  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_hit |-> ((merge_r & ~valid_r) == '0));
  a_command_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_hit_valid || i_end_valid) |-> o_ready);
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_hit_valid && i_end_valid));
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !accept);
  // A swap moves a quiet table, with no command and no result in flight
  if (BEAMS > 1) begin : g_swap_check
    a_swap_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_swap_valid |-> ((state_r == ST_IDLE) && o_settled && !i_hit_valid && !i_end_valid &&
        !close_valid_r && !open_r && (fire_vec_r == '0) && !victim_fire_r));
  end else begin : g_swap_check
    a_no_swap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_swap_valid);
  end
`endif

endmodule
