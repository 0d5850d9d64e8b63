package snr_ref_pkg;

  import igz_pkg::*;

  localparam int HIST = 15;
  localparam longint DEV_MAX = (64'sd1 << 22) - 1;
  localparam longint THRS_MAX = (64'sd1 << 23) - 1;
  localparam longint CAL = 20534;

  localparam int AGE_MAX = 64;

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

  typedef struct {
    longint mean;
    longint dev;
    longint thr_sigma;
    longint recip;
    longint shift;
    bit     known;
  } entry_t;

  class snr_model;
    int ndm_max;
    int ngroup;

    // Boxcar history, oldest first, with a flag for contents the model cannot know
    longint hist[][HIST];
    bit hist_known[][HIST];

    // Statistics
    entry_t entry[WIDTHS][];
    int age[];  // updates since the statistics restart
    entry_t cur[WIDTHS];
    int cur_age;
    longint acc_sum[WIDTHS];
    longint acc_abs[WIDTHS];
    int acc_over[WIDTHS];  // values with diff over thr_sigma
    bit acc_known[WIDTHS];
    int pos;

    // Plan and blanking
    bit started;
    bit epoch;
    phase_e phase;
    int warm_left;
    longint restart_t;
    longint thr;
    int warm;
    longint floor_dev;
    longint max_delay;
    bit sweep_blanked;

    // Results
    out_item_t out_q[$];
    int blanked_batches;
    bit unknown_live;  // a live value depended on unknown data

    // Group updates by rule, counted where the count over the threshold is known
    int held_updates;
    int moved_updates;  // age 2 or more, over half of the values over
    int young_updates;  // age 0 or 1, some values over
    int half_held;  // exactly 32 values over
    int half_moved;  // exactly 33 values over

    function new(int ndm_max);
      this.ndm_max = ndm_max;
      ngroup = ndm_max / 16;
      hist = new[ndm_max];
      hist_known = new[ndm_max];
      age = new[ngroup];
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
        for (int w = 0; w < WIDTHS; w++) entry[w][g].known = 0;
      end
      started = 0;
      epoch = 0;
      phase = STALE;
      warm_left = 0;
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

    function void update_entry(int w, int g);
      entry_t e = cur[w];
      entry_t n;
      longint ref_mean = (cur_age == 0) ? 0 : e.mean;
      longint gmean = ref_mean + asr(acc_sum[w] + 32, 6);
      longint gmad = (acc_abs[w] + 32) >> 6;
      longint gdev = min2(DEV_MAX, (gmad * CAL + (1 << 13)) >> 14);
      bit over_known = acc_known[w] && e.known;
      bit held = (cur_age >= 2) && (acc_over[w] >= 1) && (acc_over[w] <= 32);

      if (over_known) begin
        if (held) held_updates++;
        else if (cur_age >= 2 && acc_over[w] > 32) moved_updates++;
        else if (cur_age < 2 && acc_over[w] > 0) young_updates++;
        if (cur_age >= 2 && acc_over[w] == 32) half_held++;
        if (cur_age >= 2 && acc_over[w] == 33) half_moved++;
      end

      // A group holding a pulse writes its entry back as it was
      if (held) begin
        entry[w][g] = e;
        entry[w][g].known = over_known;
        return;
      end

      if (cur_age >= 2) begin
        int rate = 0;
        while ((2 << rate) <= cur_age) rate++;
        if (rate > 6) rate = 6;
        n.mean = e.mean + asr(gmean - e.mean + (64'sd1 << (rate - 1)), rate);
        n.dev  = e.dev + asr(gdev - e.dev + (64'sd1 << (rate - 1)), rate);
      end else begin
        n.mean = gmean;
        n.dev  = gdev;
      end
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
      n.known = acc_known[w] && ((cur_age == 0) || e.known);
      entry[w][g] = n;
    endfunction

    // One beat into both units; boxes are returned for the box check
    function bit beat(box_beat_t in_beat, plan_t plan, longint samples[LANES],
                      output longint b[LANES][WIDTHS]);
      bit        known;
      int        dm = int'(in_beat.dm);
      int        g = dm >> 4;
      tags_t     tags = in_beat.tags;
      out_item_t item;
      bit        best_valid            [LANES];
      int        best_width            [LANES];
      longint    best_snr              [LANES];

      known = boxcars(dm, samples, b);

      // Sweep start and blanking
      if (in_beat.first_dm) begin
        bit new_epoch = !started || (tags.epoch != epoch);
        bit restart = new_epoch || tags.restart;
        bit clear = 0;
        if (new_epoch) begin
          thr       = plan.snr_thr;
          warm      = plan.snr_warm;
          floor_dev = longint'(plan.snr_floor) * 64;
          max_delay = plan.max_delay;
        end
        started = 1;
        epoch   = tags.epoch;
        if (restart) begin
          restart_t = tags.t;
          phase     = STALE;
          clear     = 1;
        end else if (phase == STALE && ((tags.t - restart_t) & 32'hffff_ffff) >= max_delay + 16) begin
          phase     = WARM;
          warm_left = warm;
          clear     = 1;
        end
        if (phase == WARM && warm_left == 0) phase = LIVE;
        sweep_blanked = (phase != LIVE);
        if (phase == WARM) warm_left--;
        if (clear) begin
          for (int i = 0; i < ngroup; i++) age[i] = 0;
        end
        if (sweep_blanked) blanked_batches++;
        item = '{kind: OUT_START, blanked: sweep_blanked, tags: tags, hit: '0};
        out_q.push_back(item);
        pos = 0;
      end

      // Group start
      if (pos == 0) begin
        cur_age = age[g];
        for (int w = 0; w < WIDTHS; w++) begin
          cur[w] = entry[w][g];
          acc_sum[w] = 0;
          acc_abs[w] = 0;
          acc_over[w] = 0;
          acc_known[w] = 1;
        end
      end

      // Scoring
      for (int k = 0; k < LANES; k++) best_valid[k] = 0;
      for (int w = 0; w < WIDTHS; w++) begin
        longint ref_mean = (cur_age == 0) ? 0 : cur[w].mean;
        for (int k = 0; k < LANES; k++) begin
          longint diff = b[k][w] * 64 - ref_mean;
          longint c;
          longint lim;
          longint snr;
          bit     hit;
          hit = (cur_age >= 2) && (cur[w].dev >= floor_dev) && (diff > cur[w].thr_sigma) &&
                !sweep_blanked;
          if (hit && (!known || !cur[w].known)) unknown_live = 1;
          if (diff > cur[w].thr_sigma) acc_over[w]++;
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
          lim = min2(THRS_MAX, 3 * cur[w].dev);
          c   = (cur_age >= 2) ? ((diff > lim) ? lim : (diff < -lim) ? -lim : diff) : diff;
          acc_sum[w] += c;
          acc_abs[w] += (c < 0) ? -c : c;
          if (!known) acc_known[w] = 0;
        end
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
          out_q.push_back(item);
        end
      end

      // Group end
      pos++;
      if (pos == 16) begin
        for (int w = 0; w < WIDTHS; w++) update_entry(w, g);
        age[g] = (cur_age >= AGE_MAX) ? AGE_MAX : cur_age + 1;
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
