package snr_ref_pkg;

  import igz_pkg::*;

  localparam int HIST = 15;
  localparam longint DEV_MAX = (64'sd1 << 22) - 1;
  localparam longint THRS_MAX = (64'sd1 << 23) - 1;
  localparam longint CAL_PLAIN = 20534;  // sqrt(pi / 2), 2.14
  localparam longint CAL_CENSORED = 22561;  // 2^14 / 0.72620
  localparam longint CUT_SCALE = 13073;  // sqrt(2 / pi), 2.14
  localparam longint ROOT[WIDTHS] = '{16384, 23170, 32768, 46341, 65536};
  localparam int FRAC = 10;  // bits kept below Q.6 in the width-1 state
  localparam longint DX_MAX = DEV_MAX << FRAC;
  localparam int FAR_MAX = 32;
  localparam int RUN_LAST = 3;
  localparam int HOLD_AGE = 8;  // a group may hold from this age on

  typedef enum int {
    STALE,
    WARM,
    LIVE
  } phase_e;

  typedef enum int {
    OUT_START,
    OUT_HIT,
    OUT_END
  } out_kind_e;

  typedef struct {
    out_kind_e kind;
    logic      blanked;
    tags_t     tags;
    hit_t      hit;
  } out_item_t;

  // One stats row as written: width code w holds the width-1 mean times 2^w
  typedef struct {
    longint mean;
    longint dev;
    longint thr_sigma;
    longint recip;
    longint shift;
    longint mean_low;
    longint dev_low;
    bit     known;
  } entry_t;

  // Rows and groups of beam b sit in block b of the history and the stats.
  // With tiers, tier k's trial d sits at row row_base_k + d of the plan in
  // force when the batch's epoch began.
  class snr_model;
    int ndm_max;
    int ngroup;
    int beams;
    int tiers;
    int contexts;
    int beam_ndm;
    int beam_ngroup;
    int tier_row_base[TIERS_LIMIT];
    int tier_ndm[TIERS_LIMIT];
    longint tier_max_delay[TIERS_LIMIT];

    // Boxcar history, oldest first, with a flag for contents the model cannot know
    longint hist[][HIST];
    bit hist_known[][HIST];

    // Width-1 state per group: mean and deviation in Q.16, age, held run
    longint mean_x[];
    longint dev_x[];
    int age[];
    int run[];
    bit state_known[];

    // Stats rows per width code and group, as the scoring reads them
    entry_t entry[WIDTHS][];

    // Group being scored
    entry_t cur[WIDTHS];
    int cur_age;
    bit cur_ready;
    bit cur_restart;
    longint cur_ref0;
    longint cur_cut_mag;
    longint acc_sum;
    longint acc_abs;
    int acc_far;
    int acc_cut;
    bit acc_known;
    int pos;

    // Plan and blanking, the phase of each beam or tier
    bit started;
    bit epoch;
    bit due[];
    phase_e phase[];
    int warm_left[];
    longint restart_t[];
    bit blank[];
    bit planned[];
    longint thr;
    int warm;
    longint floor_dev;
    int rate;
    longint max_delay;
    bit sweep_blanked;

    // Results
    out_item_t out_q[$];
    int blanked_batches;
    bit unknown_live;  // a live value depended on unknown data

    // Group updates by rule, counted where the values are known
    int held_updates;
    int forced_updates;  // would hold, but three held in a row
    int moved_updates;  // at the cap, over half of the values far
    int young_updates;  // age 0 or 1, some values far
    int restart_updates;  // deviation under the floor at age 2 or more
    int censored_values;
    int all_censored;  // every value of the group censored
    int half_held;  // exactly 32 values far
    int half_moved;  // exactly 33 values far
    int capped_updates;  // updates at the age cap
    int early_far;  // values far, but the group too young to hold
    int held_below_cap;
    int max_rate_seen;

    function new(int ndm_max, int beams = 1, int tiers = 1);
      this.ndm_max = ndm_max;
      this.beams = beams;
      this.tiers = tiers;
      contexts = beams * tiers;
      ngroup = ndm_max / 16;
      beam_ndm = ndm_max / beams;
      beam_ngroup = ngroup / beams;
      due = new[contexts];
      phase = new[contexts];
      warm_left = new[contexts];
      restart_t = new[contexts];
      blank = new[contexts];
      planned = new[contexts];
      hist = new[ndm_max];
      hist_known = new[ndm_max];
      mean_x = new[ngroup];
      dev_x = new[ngroup];
      age = new[ngroup];
      run = new[ngroup];
      state_known = new[ngroup];
      for (int w = 0; w < WIDTHS; w++) entry[w] = new[ngroup];
      reset();
    endfunction

    // Reset of the units: history contents and RAM rows become unknown
    function void reset();
      for (int d = 0; d < ndm_max; d++) begin
        for (int j = 0; j < HIST; j++) hist_known[d][j] = 0;
      end
      for (int g = 0; g < ngroup; g++) begin
        age[g] = 0;
        run[g] = 0;
        state_known[g] = 0;
        for (int w = 0; w < WIDTHS; w++) entry[w][g].known = 0;
      end
      started = 0;
      epoch   = 0;
      for (int b = 0; b < contexts; b++) begin
        due[b] = 1;
        phase[b] = STALE;
        warm_left[b] = 0;
        blank[b] = 1;
        planned[b] = (b == 0) || (tiers == 1);
      end
      pos = 0;
      sweep_blanked = 1;
      out_q.delete();
    endfunction

    static function longint asr(longint value, int n);
      return value >>> n;
    endfunction

    static function longint min2(longint a, longint b);
      return (a < b) ? a : b;
    endfunction

    static function longint round_frac(longint value);
      return (value + (64'sd1 << (FRAC - 1))) >>> FRAC;
    endfunction

    // Boxcars of one beat; returns whether every sum is known
    function bit boxcars(int dm, longint samples[LANES], output longint b[LANES][WIDTHS]);
      longint x             [HIST+LANES];
      bit     xk            [HIST+LANES];
      bit     all_known = 1;
      for (int j = 0; j < HIST; j++) begin
        x[j]  = hist[dm][j];
        xk[j] = hist_known[dm][j];
      end
      for (int k = 0; k < LANES; k++) begin
        x[HIST+k]  = samples[k];
        xk[HIST+k] = 1;
      end
      for (int k = 0; k < LANES; k++) begin
        for (int w = 0; w < WIDTHS; w++) begin
          b[k][w] = 0;
          for (int i = HIST + k - (1 << w) + 1; i <= HIST + k; i++) begin
            b[k][w] += x[i];
            if (!xk[i]) all_known = 0;
          end
        end
      end
      for (int j = 0; j < HIST; j++) begin
        hist[dm][j] = x[j+LANES];
        hist_known[dm][j] = xk[j+LANES];
      end
      return all_known;
    endfunction

    // Rows of every width from the width-1 state
    function void write_rows(int g, bit known);
      longint m = round_frac(mean_x[g]);
      longint d = round_frac(dev_x[g]);
      for (int w = 0; w < WIDTHS; w++) begin
        entry_t n;
        n.mean = m * (64'sd1 << w);
        n.dev = min2(DEV_MAX, (d * ROOT[w] + (1 << 13)) >> 14);
        n.thr_sigma = min2(THRS_MAX, (thr * n.dev + 128) >> 8);
        if (n.dev == 0) begin
          n.shift = 0;
          n.recip = 65535;
        end else begin
          longint norm;
          n.shift = 0;
          for (int i = 0; i < 22; i++) if (n.dev[i]) n.shift = i;
          norm = n.dev << (21 - n.shift);
          n.recip = min2(65535, (64'sd1 << 37) / norm);
        end
        n.mean_low = (w == 0) ? (mean_x[g] & ((1 << FRAC) - 1)) : 0;
        n.dev_low = (w == 0) ? (dev_x[g] & ((1 << FRAC) - 1)) : 0;
        n.known = known;
        entry[w][g] = n;
      end
    endfunction

    function void update_group(int g);
      longint gmean_x = (cur_ref0 << FRAC) + (acc_sum << 4);
      longint cal = cur_ready ? CAL_CENSORED : CAL_PLAIN;
      longint gdev_x = min2(DX_MAX, (acc_abs * cal + (1 << (FRAC - 1))) >> FRAC);
      int cap = 1 << rate;
      bit would_hold = cur_ready && (cur_age >= HOLD_AGE) && (acc_far >= 1) && (acc_far <= FAR_MAX);
      bit held = would_hold && (run[g] != RUN_LAST);
      bit known = acc_known && ((cur_age == 0) || state_known[g]);

      if (known) begin
        if (held) held_updates++;
        if (held && cur_age < cap) held_below_cap++;
        if (cur_ready && cur_age < HOLD_AGE && acc_far >= 1 && acc_far <= FAR_MAX) early_far++;
        if (would_hold && !held) forced_updates++;
        if (cur_ready && cur_age >= HOLD_AGE && acc_far > FAR_MAX) moved_updates++;
        if (cur_age < 2 && acc_far > 0) young_updates++;
        if (cur_restart) restart_updates++;
        if (cur_ready && cur_age >= HOLD_AGE && acc_far == FAR_MAX) half_held++;
        if (cur_ready && cur_age >= HOLD_AGE && acc_far == FAR_MAX + 1) half_moved++;
        if (cur_age == cap) capped_updates++;
        if (acc_cut == DM_PER_GROUP * LANES) all_censored++;
      end

      if (held) begin
        // mean_x and dev_x stay
      end else if (cur_ready) begin
        int r = 0;
        longint half;
        while ((2 << r) <= cur_age) r++;
        if (r > rate) r = rate;
        if (r > max_rate_seen && known) max_rate_seen = r;
        half = 64'sd1 << (r - 1);
        mean_x[g] = mean_x[g] + asr(gmean_x - mean_x[g] + half, r);
        dev_x[g] = dev_x[g] + asr(gdev_x - dev_x[g] + half, r);
      end else begin
        mean_x[g] = gmean_x;
        dev_x[g]  = gdev_x;
      end
      run[g] = held ? run[g] + 1 : 0;
      age[g] = cur_restart ? 1 : (cur_age >= cap) ? cap : cur_age + 1;
      state_known[g] = known;
      write_rows(g, known);
    endfunction

    // One beat into both units; boxes are returned for the box check
    function bit beat(box_beat_t in_beat, plan_t plan, longint samples[LANES],
                      output longint b[LANES][WIDTHS]);
      bit        known;
      tags_t     tags = in_beat.tags;
      int        ctx;  // beam or tier
      int        dm = int'(in_beat.dm);
      int        row;
      int        g;
      int        group_first;
      int        group_count;
      longint    stale_len;
      bit        new_epoch = in_beat.first_dm && (!started || (tags.epoch != epoch));
      out_item_t item;
      bit        best_valid                                                          [LANES];
      int        best_width                                                          [LANES];
      longint    best_snr                                                            [LANES];

      // A plan switch restarts every beam or tier, each at its own next sweep
      if (new_epoch) begin
        thr       = plan.snr_thr;
        warm      = plan.snr_warm;
        floor_dev = longint'(plan.snr_floor) * 64;
        rate      = plan.snr_rate;
        max_delay = plan.max_delay;
        for (int k = 0; k < TIERS_LIMIT; k++) begin
          tier_row_base[k]  = int'(plan.tier[k].row_base);
          tier_ndm[k]       = int'(plan.tier[k].ndm);
          tier_max_delay[k] = plan.tier[k].max_delay;
        end
        for (int i = 0; i < contexts; i++) due[i] = 1;
        // With tiers every bit rises at the switch, and unplanned tiers read low
        if (tiers > 1) begin
          for (int i = 0; i < contexts; i++) begin
            blank[i]   = 1;
            planned[i] = (i < int'(plan.tiers));
          end
        end
      end

      if (tiers > 1) begin
        ctx         = int'(tags.tier);
        row         = tier_row_base[ctx] + dm;
        group_first = tier_row_base[ctx] / 16;
        group_count = tier_ndm[ctx] / 16;
        stale_len   = tier_max_delay[ctx] + 16;
      end else begin
        ctx         = int'(tags.beam);
        row         = ctx * beam_ndm + dm;
        group_first = ctx * beam_ngroup;
        group_count = beam_ngroup;
        stale_len   = max_delay + 16;
      end
      g = row >> 4;

      known = boxcars(row, samples, b);

      // Sweep start and blanking
      if (in_beat.first_dm) begin
        bit restart;
        bit clear = 0;
        restart  = due[ctx] || tags.restart;
        due[ctx] = 0;
        started  = 1;
        epoch    = tags.epoch;
        if (restart) begin
          restart_t[ctx] = tags.t;
          phase[ctx]     = STALE;
          clear          = 1;
        end else if (phase[ctx] == STALE &&
                     ((tags.t - restart_t[ctx]) & 32'hffff_ffff) >= stale_len) begin
          phase[ctx]     = WARM;
          warm_left[ctx] = warm;
          clear          = 1;
        end
        if (phase[ctx] == WARM && warm_left[ctx] == 0) phase[ctx] = LIVE;
        sweep_blanked = (phase[ctx] != LIVE);
        blank[ctx] = sweep_blanked;
        if (phase[ctx] == WARM) warm_left[ctx]--;
        if (clear) begin
          for (int i = group_first; i < group_first + group_count; i++) begin
            age[i] = 0;
            run[i] = 0;
          end
        end
        if (sweep_blanked) blanked_batches++;
        item = '{kind: OUT_START, blanked: sweep_blanked, tags: tags, hit: '0};
        out_q.push_back(item);
        pos = 0;
      end

      // Group start: censoring levels come from the width-1 row
      if (pos == 0) begin
        longint d;
        cur_age = age[g];
        for (int w = 0; w < WIDTHS; w++) cur[w] = entry[w][g];
        d = cur[0].dev;
        cur_ready = (cur_age >= 2) && (d >= floor_dev);
        cur_restart = (cur_age >= 2) && !cur_ready;
        cur_ref0 = (cur_age == 0) ? 0 : cur[0].mean;
        cur_cut_mag = (d * CUT_SCALE + (1 << 13)) >> 14;
        acc_sum = 0;
        acc_abs = 0;
        acc_far = 0;
        acc_cut = 0;
        acc_known = 1;
      end

      // Scoring
      for (int k = 0; k < LANES; k++) best_valid[k] = 0;
      for (int w = 0; w < WIDTHS; w++) begin
        longint ref_mean = (cur_age == 0) ? 0 : cur[w].mean;
        for (int k = 0; k < LANES; k++) begin
          longint diff = b[k][w] * 64 - ref_mean;
          longint snr;
          bit     hit;
          hit = (cur_age >= 2) && (cur[w].dev >= floor_dev) && (diff > cur[w].thr_sigma) &&
                !sweep_blanked;
          if (hit && (!known || !cur[w].known)) unknown_live = 1;
          snr = 0;
          if (diff > 0) begin
            snr = min2(65535, (diff * cur[w].recip + (64'sd1 << (7 + cur[w].shift))) >>
                       (8 + cur[w].shift));
          end
          if (hit && (!best_valid[k] || snr > best_snr[k])) begin
            best_valid[k] = 1;
            best_width[k] = w;
            best_snr[k]   = snr;
          end
        end
      end

      // Width-1 values of the group feed the update
      begin
        longint d = cur[0].dev;
        longint far_lim = min2(THRS_MAX, 3 * d);
        for (int k = 0; k < LANES; k++) begin
          longint v = b[k][0] * 64 - cur_ref0;
          longint mag = (v < 0) ? -v : v;
          bit cut = cur_ready && (mag > 2 * d);
          if (cut) begin
            acc_abs += cur_cut_mag;
            acc_cut++;
            censored_values++;
          end else begin
            acc_sum += v;
            acc_abs += mag;
          end
          if (v > far_lim) acc_far++;
        end
        if (!known) acc_known = 0;
      end

      for (int k = 0; k < LANES; k++) begin
        if (best_valid[k]) begin
          item.kind      = OUT_HIT;
          item.blanked   = 0;
          item.tags      = tags;
          item.hit.t     = tags.t + k;
          item.hit.count = tags.count[k];
          item.hit.dm    = in_beat.dm;
          item.hit.width = width_t'(best_width[k]);
          item.hit.snr   = snr_t'(best_snr[k]);
          item.hit.fill  = tags.fill[k];
          item.hit.epoch = tags.epoch;
          item.hit.beam  = tags.beam;
          item.hit.tier  = tags.tier;
          out_q.push_back(item);
        end
      end

      // Group end
      pos++;
      if (pos == 16) begin
        update_group(g);
        pos = 0;
      end

      if (in_beat.last_dm) begin
        item = '{kind: OUT_END, blanked: sweep_blanked, tags: tags, hit: '0};
        out_q.push_back(item);
      end
      return known;
    endfunction

  endclass

endpackage
