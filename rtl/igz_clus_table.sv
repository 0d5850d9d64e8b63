// Sixteen-entry cluster table with parallel friend compare, merge and close.
module igz_clus_table
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // LIMITS
    input  logic  [      7:0] i_w,
    input  logic  [ DM_W-1:0] i_dmwin,
    input  logic  [     15:0] i_span_max,
    // COMMANDS
    output logic              o_ready,
    input  logic              i_hit_valid,
    input  hit_t              i_hit,
    input  logic              i_end_valid,
    input  time_t             i_end_time,     // last sample time of the batch
    output logic              o_idle,
    // BEAM CONTEXT
    input  logic              i_swap_valid,
    input  beam_t             i_swap_beam,
    input  beam_t             i_swap_bank,    // bank that parks the incoming beam
    // CLOSED RECORDS
    output logic              o_close_valid,
    output rec_t              o_close_rec,
    output time_t             o_close_time,
    // STATUS
    output logic              o_open,
    output logic  [      4:0] o_fire_num,
    output logic  [BEAMS-1:0] o_unfired,
    output logic              o_min_valid,
    output time_t             o_min_first,
    output logic              o_settled
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  localparam int unsigned ENTRIES = CLUS_ENTRIES;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned SUM_W = 20;  // sum of 16 saturated sizes
  localparam int unsigned SIZE_W = 16;
  localparam int unsigned PARTS = 4;  // tree outputs after the first two levels

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ENTRIES-1:0] vec_t;
  typedef logic [ENTRIES-1:0][ENTRIES-1:0] age_t;  // [i][j]: entry i opened before entry j
  typedef logic [SIZE_W-1:0] size_t;

  // Partial result of the merge reduction
  typedef struct packed {
    logic             valid;
    time_t            first;
    time_t            last;
    dm_t              dm_lo;
    dm_t              dm_hi;
    logic [SUM_W-1:0] size;
    snr_t             best_snr;
    time_t            best_t;
    dm_t              best_dm;
    logic             best_is_hit;
    idx_t             best_idx;
  } part_t;

  // Partial result of the earliest-first search
  typedef struct packed {
    logic  valid;
    time_t first;
    idx_t  idx;
  } min_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HIT_CMP,
    ST_HIT_RED,
    ST_HIT_WR,
    ST_END_CMP,
    ST_END_CLOSE
  } state_e;

  // ==========================================================================
  // FUNCTIONS
  // ==========================================================================
  // Member a is better than member b
  function automatic logic better(snr_t snr_a, time_t t_a, dm_t dm_a, snr_t snr_b, time_t t_b,
                                  dm_t dm_b);
    if (snr_a != snr_b) begin
      better = snr_a > snr_b;
    end else if (t_a != t_b) begin
      better = time_before(t_a, t_b);
    end else begin
      better = dm_a < dm_b;
    end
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
      result.last  = time_before(a.last, b.last) ? b.last : a.last;
      result.dm_lo = (b.dm_lo < a.dm_lo) ? b.dm_lo : a.dm_lo;
      result.dm_hi = (b.dm_hi > a.dm_hi) ? b.dm_hi : a.dm_hi;
      result.size  = a.size + b.size;
      if (better(b.best_snr, b.best_t, b.best_dm, a.best_snr, a.best_t, a.best_dm)) begin
        result.best_snr = b.best_snr;
        result.best_t = b.best_t;
        result.best_dm = b.best_dm;
        result.best_is_hit = b.best_is_hit;
        result.best_idx = b.best_idx;
      end else begin
        result.best_snr = a.best_snr;
        result.best_t = a.best_t;
        result.best_dm = a.best_dm;
        result.best_is_hit = a.best_is_hit;
        result.best_idx = a.best_idx;
      end
    end
    combine = result;
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  state_e             state_r;
  vec_t               valid_r;
  vec_t               fired_r;
  age_t               older_r;
  time_t              first_r                        [ENTRIES];
  time_t              last_r                         [ENTRIES];
  dm_t                dm_lo_r                        [ENTRIES];
  dm_t                dm_hi_r                        [ENTRIES];
  size_t              size_r                         [ENTRIES];
  hit_t               best_r                         [ENTRIES];

  hit_t               hit_r;
  time_t              hit_late_r;  // t + W
  time_t              hit_early_r;  // t - W
  logic   [   DM_W:0] dm_high_r;  // d + DMWIN
  logic   [ DM_W+1:0] dm_low_r;  // d - DMWIN, signed
  time_t              end_due_r;  // end - W

  // Stage A results
  vec_t               friend_r;
  vec_t               first_hit_r;
  vec_t               last_hit_r;
  vec_t               best_hit_r;

  // Stage B results
  part_t              part_r                         [  PARTS];
  vec_t               merge_r;
  vec_t               survivor_r;
  logic               merge_fired_r;

  // Batch end
  vec_t               close_due_r;
  vec_t               trunc_r;

  // Outputs
  logic               close_valid_r;
  rec_t               close_rec_r;
  time_t              close_time_r;
  logic               open_r;
  vec_t               fire_vec_r;
  logic               victim_fire_r;
  logic   [BEAMS-1:0] unfired_r;

  // Earliest-first search
  min_t               min_part_r                     [  PARTS];
  min_t               min_r;
  logic   [      1:0] settle_r;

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
  vec_t first_hit_nxt;
  vec_t last_hit_nxt;
  vec_t best_hit_nxt;

  // The window is folded into the hit when it is accepted, so each entry needs
  // only two-input compares here.
  always_comb begin
    logic dm_low_ok;
    for (int i = 0; i < ENTRIES; i++) begin
      dm_low_ok = dm_low_r[DM_W+1] || (dm_low_r[DM_W:0] <= {1'b0, dm_hi_r[i]});
      friend_nxt[i] = valid_r[i] && !time_before(hit_late_r, first_r[i]) &&
          !time_before(last_r[i], hit_early_r) && (dm_high_r >= {1'b0, dm_lo_r[i]}) && dm_low_ok;
      first_hit_nxt[i] = time_before(hit_r.t, first_r[i]);
      last_hit_nxt[i] = time_before(last_r[i], hit_r.t);
      best_hit_nxt[i] =
          better(hit_r.snr, hit_r.t, hit_r.dm, best_r[i].snr, best_r[i].t, best_r[i].dm);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_HIT_CMP) begin
      friend_r <= friend_nxt;
      first_hit_r <= first_hit_nxt;
      last_hit_r <= last_hit_nxt;
      best_hit_r <= best_hit_nxt;
    end
  end

  // ==========================================================================
  // STAGE B: MERGE SET AND FIRST TREE LEVELS
  // ==========================================================================
  vec_t  fired_friend;
  vec_t  target;
  vec_t  merge;
  vec_t  survivor;
  part_t leaf         [  ENTRIES];
  part_t level1       [ENTRIES/2];
  part_t level2       [    PARTS];

  assign fired_friend = friend_r & fired_r;
  assign target = oldest(fired_friend, older_r);
  assign merge = (friend_r & ~fired_r) | target;
  assign survivor = oldest(merge, older_r);

  // Each leaf already holds the hit folded into its entry
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      leaf[i].valid = merge[i];
      leaf[i].first = first_hit_r[i] ? hit_r.t : first_r[i];
      leaf[i].last = last_hit_r[i] ? hit_r.t : last_r[i];
      leaf[i].dm_lo = (hit_r.dm < dm_lo_r[i]) ? hit_r.dm : dm_lo_r[i];
      leaf[i].dm_hi = (hit_r.dm > dm_hi_r[i]) ? hit_r.dm : dm_hi_r[i];
      leaf[i].size = SUM_W'(size_r[i]);
      leaf[i].best_snr = best_hit_r[i] ? hit_r.snr : best_r[i].snr;
      leaf[i].best_t = best_hit_r[i] ? hit_r.t : best_r[i].t;
      leaf[i].best_dm = best_hit_r[i] ? hit_r.dm : best_r[i].dm;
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
    if (state_r == ST_HIT_RED) begin
      part_r <= level2;
      merge_r <= merge;
      survivor_r <= survivor;
      merge_fired_r <= |(merge & fired_r);
    end
  end

  // ==========================================================================
  // STAGE C: LAST TREE LEVELS AND NEW ENTRY
  // ==========================================================================
  part_t             level3      [2];
  /* verilator lint_off UNUSEDSIGNAL */  // the best key only steers the tree
  part_t             merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [SUM_W-1:0] merged_size;
  hit_t              merged_best;
  logic              new_cluster;
  logic              table_full;
  vec_t              free_slot;
  vec_t              victim;
  vec_t              slot;
  idx_t              victim_idx;

  always_comb begin
    level3[0] = combine(part_r[0], part_r[1]);
    level3[1] = combine(part_r[2], part_r[3]);
    merged = combine(level3[0], level3[1]);
    merged_size = merged.size + 1'b1;
    merged_best = merged.best_is_hit ? hit_r : best_r[merged.best_idx];
  end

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

  assign victim_idx = min_r.idx;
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

  always_comb begin
    time_t            fire_gap;
    time_t            close_gap;
    time_t            span;
    logic  [TIME_W:0] span_samples;
    logic             span_hit;
    for (int i = 0; i < ENTRIES; i++) begin
      // (end - W) - first and (end - W) - last, non-negative when due
      fire_gap = end_due_r - first_r[i];
      close_gap = end_due_r - last_r[i];
      span = last_r[i] - first_r[i];
      span_samples = {1'b0, span} + 1'b1;
      span_hit = span_samples >= (TIME_W + 1)'(i_span_max);
      close_nxt[i] = valid_r[i] && (!close_gap[TIME_W-1] || span_hit);
      trunc_nxt[i] = valid_r[i] && close_gap[TIME_W-1] && span_hit;
      fire_nxt[i] = valid_r[i] && !fired_r[i] && (!fire_gap[TIME_W-1] || close_nxt[i]);
    end
  end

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
    logic [ENTRIES-1:0][DM_W-1:0]   dm_lo;
    logic [ENTRIES-1:0][DM_W-1:0]   dm_hi;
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

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      save_data.first[i] = first_r[i];
      save_data.last[i]  = last_r[i];
      save_data.dm_lo[i] = dm_lo_r[i];
      save_data.dm_hi[i] = dm_hi_r[i];
      save_data.size[i]  = size_r[i];
      save_data.best[i]  = best_r[i];
    end
  end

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
  logic accept;

  // Ready is gated by a register, not by the reset pin, so it stays low in
  // reset and in the first cycle after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign o_ready = live_r && ((state_r == ST_IDLE) || (state_r == ST_HIT_WR));
  assign o_idle  = (state_r == ST_IDLE);
  assign accept  = o_ready && (i_hit_valid || i_end_valid);

  always_ff @(posedge i_clk) begin
    if (accept) begin
      hit_r <= i_hit;
      hit_late_r <= i_hit.t + time_t'(i_w);
      hit_early_r <= i_hit.t - time_t'(i_w);
      dm_high_r <= {1'b0, i_hit.dm} + {1'b0, i_dmwin};
      dm_low_r <= {2'b00, i_hit.dm} - {2'b00, i_dmwin};
      end_due_r <= i_end_time - time_t'(i_w);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_HIT_CMP: state_r <= ST_HIT_RED;
        ST_HIT_RED: state_r <= ST_HIT_WR;
        ST_END_CMP: state_r <= ST_END_CLOSE;
        ST_END_CLOSE: begin
          if ((close_due_r & ~pick) == '0) begin
            state_r <= ST_IDLE;
          end
        end
        default: begin
          if (accept && i_hit_valid) begin
            state_r <= ST_HIT_CMP;
          end else if (accept && i_end_valid) begin
            state_r <= ST_END_CMP;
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

  // Entry contents
  always_ff @(posedge i_clk) begin
    if (write_hit) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (new_cluster && slot[i]) begin
          first_r[i] <= hit_r.t;
          last_r[i]  <= hit_r.t;
          dm_lo_r[i] <= hit_r.dm;
          dm_hi_r[i] <= hit_r.dm;
          size_r[i]  <= size_t'(1);
          best_r[i]  <= hit_r;
        end else if (!new_cluster && survivor_r[i]) begin
          first_r[i] <= merged.first;
          last_r[i] <= merged.last;
          dm_lo_r[i] <= merged.dm_lo;
          dm_hi_r[i] <= merged.dm_hi;
          size_r[i] <= (merged_size > SUM_W'({SIZE_W{1'b1}})) ? {SIZE_W{1'b1}} :
              merged_size[SIZE_W-1:0];
          best_r[i] <= merged_best;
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
      end
    end
  end

  // ==========================================================================
  // CLOSED RECORDS AND FIRING
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // the time goes out beside the record
  function automatic rec_t entry_rec(hit_t best, size_t size, dm_t dm_lo, dm_t dm_hi,
                                     logic truncated);
    rec_t rec;
    rec.beam = '0;
    rec.count = best.count;
    rec.dm = best.dm;
    rec.width = best.width;
    rec.snr = best.snr;
    rec.size = size;
    rec.dm_lo = dm_lo;
    rec.dm_hi = dm_hi;
    rec.flags = '{
        epoch: best.epoch,
        fill: best.fill,
        overflow: 1'b0,
        truncated: truncated,
        storm: 1'b0
    };
    entry_rec = rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
      close_rec_r <= entry_rec(
          best_r[victim_idx], size_r[victim_idx], dm_lo_r[victim_idx], dm_hi_r[victim_idx], 1'b1
      );
      close_time_r <= best_r[victim_idx].t;
    end else begin
      close_rec_r <= entry_rec(
          best_r[pick_idx],
          size_r[pick_idx],
          dm_lo_r[pick_idx],
          dm_hi_r[pick_idx],
          trunc_r[pick_idx]
      );
      close_time_r <= best_r[pick_idx].t;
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
  assign o_open = open_r;
  assign o_fire_num = 5'($countones(fire_vec_r)) + 5'(victim_fire_r);
  assign o_unfired = unfired_r;

  // ==========================================================================
  // EARLIEST FIRST TIME
  // ==========================================================================
  // Ties go to the older entry, which is also the early-close choice.
  function automatic min_t earliest(min_t a, min_t b, age_t older);
    if (!a.valid) begin
      earliest = b;
    end else if (!b.valid) begin
      earliest = a;
    end else if (a.first == b.first) begin
      earliest = older[a.idx][b.idx] ? a : b;
    end else begin
      earliest = time_before(b.first, a.first) ? b : a;
    end
  endfunction

  min_t min_leaf[ENTRIES];
  min_t min_level1[ENTRIES/2];
  min_t min_level2[PARTS];
  min_t min_level3[2];

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      min_leaf[i] = '{valid: valid_r[i], first: first_r[i], idx: idx_t'(i)};
    end
    for (int i = 0; i < ENTRIES / 2; i++) begin
      min_level1[i] = earliest(min_leaf[2*i], min_leaf[2*i+1], older_r);
    end
    for (int i = 0; i < PARTS; i++) begin
      min_level2[i] = earliest(min_level1[2*i], min_level1[2*i+1], older_r);
    end
    min_level3[0] = earliest(min_part_r[0], min_part_r[1], older_r);
    min_level3[1] = earliest(min_part_r[2], min_part_r[3], older_r);
  end

  // Two register stages, so the result lags the table by two cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < PARTS; i++) begin
        min_part_r[i].valid <= 1'b0;
      end
      min_r.valid <= 1'b0;
    end else begin
      min_part_r <= min_level2;
      min_r <= earliest(min_level3[0], min_level3[1], older_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (write_hit || write_close || (state_r == ST_END_CMP) || swap) begin
      settle_r <= '0;
    end else if (settle_r != 2'd2) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  assign o_min_valid = min_r.valid;
  assign o_min_first = min_r.first;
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
      early_close |-> (o_settled && min_r.valid && valid_r[victim_idx]));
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
