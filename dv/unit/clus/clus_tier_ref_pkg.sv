// Event-level reference model of clustering across tiers, on common time and DM axes.
package clus_tier_ref_pkg;
  import igz_pkg::*;
  import clus_ref_pkg::is_before;
  import clus_ref_pkg::not_after;
  import clus_ref_pkg::earlier_of;

  localparam int TABLE_SIZE = 16;
  localparam int QUEUE_SIZE = 16;
  localparam int SIZE_MAX = 65535;
  localparam int HITS_MAX = 65536;
  localparam int RUN_MAX = 255;
  localparam int TIER_COUNT = 4;
  localparam int POS_CLIP = 8191;

  // A hit placed on the common axes
  typedef struct {
    int     tier;
    time_t  tau;
    int     r;
    int     d;
    count_t count;
    int     width;
    int     snr;
    bit     fill;
    bit     epoch;
  } member_t;

  typedef struct {
    int unsigned serial;
    bit          fired;
    time_t       first;
    time_t       last;
    int          r_lo;
    int          r_hi;
    int          high_tier;
    int          size;
    member_t     best;
  } cluster_t;

  // Record as the stream carries it at TIERS = 4
  typedef struct {
    int     tier;
    count_t count;
    int     dm;
    int     width;
    int     snr;
    int     size;
    int     dm_lo;
    int     dm_hi;
    bit     storm;
    bit     truncated;
    bit     overflow;
    bit     fill;
    bit     epoch;
  } tier_cand_t;

  typedef struct {
    time_t      t;
    int         r;
    int         tier;
    tier_cand_t rec;
  } queued_t;

  function automatic time_t tier_tau(int k, time_t t);
    return (t << k) + time_t'((1 << k) - 1);
  endfunction

  function automatic int clip_pos(int r);
    if (r < 0) return 0;
    if (r > POS_CLIP) return POS_CLIP;
    return r;
  endfunction

  function automatic bit better(member_t a, member_t b);
    if (a.snr != b.snr) return a.snr > b.snr;
    if (a.tau != b.tau) return is_before(a.tau, b.tau);
    if (a.r != b.r) return a.r < b.r;
    return a.tier < b.tier;
  endfunction

  function automatic bit key_less(queued_t a, queued_t b);
    if (a.t != b.t) return is_before(a.t, b.t);
    if (a.r != b.r) return a.r < b.r;
    if (a.tier != b.tier) return a.tier < b.tier;
    return !a.rec.storm && b.rec.storm;
  endfunction

  class clus_tier_ref;
    // Limits and tier plan
    bit loaded;
    bit epoch;
    int w;
    int dmwin;
    int span_max;
    int storm_hits;
    int storm_batches;
    int tiers;  // n, zero before the first switch
    int dm0[TIER_COUNT];
    time_t searched[TIER_COUNT];

    // Current batch
    int batch_tier;
    time_t batch_t;
    count_t batch_count;
    bit batch_epoch;

    // Storm
    int hits;
    int run;
    int quiet;
    int length;
    bit storming;
    time_t storm_t;
    int storm_tier;
    count_t storm_count;
    bit storm_epoch;

    cluster_t clusters[$];
    int unsigned next_serial;
    queued_t queue[$];
    bit overflow;
    tier_cand_t records[$];

    // Counts
    int n_clusters;
    int n_triggers;
    int n_truncated;
    int n_queue_drop;
    int n_storms;
    int n_storm_hits;
    int n_storm_ends;
    int n_plan_done;

    function new();
      reset();
    endfunction

    function void reset();
      loaded = 0;
      epoch = 0;
      w = 0;
      dmwin = 0;
      span_max = 0;
      storm_hits = 0;
      storm_batches = 0;
      tiers = 0;
      foreach (dm0[k]) dm0[k] = 0;
      foreach (searched[k]) searched[k] = '0;
      batch_tier = 0;
      batch_t = '0;
      batch_count = '0;
      batch_epoch = 0;
      hits = 0;
      run = 0;
      quiet = 0;
      length = 0;
      storming = 0;
      clusters.delete();
      next_serial = 0;
      queue.delete();
      overflow = 0;
      records.delete();
      n_clusters = 0;
      n_triggers = 0;
      n_truncated = 0;
      n_queue_drop = 0;
      n_storms = 0;
      n_storm_hits = 0;
      n_storm_ends = 0;
      n_plan_done = 0;
    endfunction

    function bit any_unfired();
      foreach (clusters[i]) if (!clusters[i].fired) return 1;
      return 0;
    endfunction

    function bit idle();
      return (clusters.size() == 0) && (queue.size() == 0) && !storming;
    endfunction

    function int position(int k, int d);
      return ((dm0[k] + d) << k) - dm0[0];
    endfunction

    // PLAN SWITCH
    function void plan_check(int k, time_t t, bit ev_epoch, plan_t plan);
      int    old_tiers;
      time_t switch_time;
      if (loaded && (ev_epoch == epoch)) return;
      old_tiers = loaded ? tiers : 0;
      loaded = 1;
      epoch = ev_epoch;
      w = plan.clus_w;
      dmwin = plan.clus_dmwin;
      span_max = plan.span_max;
      storm_hits = plan.storm_hits;
      storm_batches = plan.storm_batches;
      tiers = plan.tiers;
      for (int j = 0; j < TIER_COUNT; j++) dm0[j] = plan.tier[j].dm0;
      switch_time = t << k;
      for (int j = old_tiers; j < tiers; j++) searched[j] = switch_time - 1;
      n_plan_done++;
    endfunction

    // RELEASE QUEUE
    function void push(queued_t item);
      int pos;
      if (queue.size() >= QUEUE_SIZE) begin
        n_queue_drop++;
        overflow = 1;
        return;
      end
      pos = queue.size();
      for (int i = 0; i < queue.size(); i++) begin
        if (key_less(item, queue[i])) begin
          pos = i;
          break;
        end
      end
      queue.insert(pos, item);
    endfunction

    function void close(int idx, bit truncated);
      cluster_t c;
      queued_t  item;
      c = clusters[idx];
      if (!c.fired) n_triggers++;
      if (truncated) n_truncated++;
      clusters.delete(idx);
      item.t = c.best.tau;
      item.r = c.best.r;
      item.tier = c.best.tier;
      item.rec = '{
          tier: c.best.tier,
          count: c.best.count,
          dm: c.best.d,
          width: c.best.width,
          snr: c.best.snr,
          size: c.size,
          dm_lo: clip_pos(c.r_lo),
          dm_hi: clip_pos(c.r_hi),
          storm: 0,
          truncated: truncated,
          overflow: 0,
          fill: c.best.fill,
          epoch: c.best.epoch
      };
      push(item);
    endfunction

    // EVENTS
    function void batch_start(int k, time_t t, count_t count0, bit ev_epoch, plan_t plan);
      plan_check(k, t, ev_epoch, plan);
      batch_tier = k;
      batch_t = t;
      batch_count = count0;
      batch_epoch = ev_epoch;
      hits = 0;
    endfunction

    function void hit(hit_t h);
      member_t m;
      if (hits < HITS_MAX) hits++;
      if (storming) begin
        n_storm_hits++;
        return;
      end
      if ((hits > storm_hits) && (run >= storm_batches - 1)) begin
        storming = 1;
        quiet = 0;
        length = 0;
        run = 0;
        storm_t = tier_tau(batch_tier, batch_t);
        storm_tier = batch_tier;
        storm_count = batch_count;
        storm_epoch = batch_epoch;
        n_storms++;
        n_storm_hits++;
        return;
      end
      m.tier = h.tier;
      m.tau = tier_tau(h.tier, h.t);
      m.r = position(h.tier, h.dm);
      m.d = h.dm;
      m.count = h.count;
      m.width = h.width;
      m.snr = h.snr;
      m.fill = h.fill;
      m.epoch = h.epoch;
      cluster_hit(m);
    endfunction

    function bit is_friend(cluster_t c, member_t m);
      time_t win;
      int    dwin;
      win  = time_t'(w) << m.tier;
      dwin = dmwin << m.tier;
      return not_after(c.first - win, m.tau) && not_after(m.tau, c.last + win) &&
          (m.r + dwin >= c.r_lo) && (m.r <= c.r_hi + dwin);
    endfunction

    function void cluster_hit(member_t m);
      int       friends      [$];
      int       fired_friends[$];
      int       merge        [$];
      int       target;
      cluster_t merged;
      foreach (clusters[i]) if (is_friend(clusters[i], m)) friends.push_back(i);
      if (friends.size() == 0) begin
        cluster_t c;
        if (clusters.size() >= TABLE_SIZE) begin
          int victim;
          victim = 0;
          for (int i = 1; i < clusters.size(); i++) begin
            if (is_before(clusters[i].first, clusters[victim].first) ||
                ((clusters[i].first == clusters[victim].first) &&
                 (clusters[i].serial < clusters[victim].serial))) begin
              victim = i;
            end
          end
          close(victim, 1);
        end
        c.serial = next_serial++;
        c.fired = 0;
        c.first = m.tau;
        c.last = m.tau;
        c.r_lo = m.r;
        c.r_hi = m.r;
        c.high_tier = m.tier;
        c.size = 1;
        c.best = m;
        clusters.push_back(c);
        n_clusters++;
        return;
      end

      foreach (friends[i]) if (clusters[friends[i]].fired) fired_friends.push_back(friends[i]);
      if (fired_friends.size() > 0) begin
        target = fired_friends[0];
        foreach (fired_friends[i]) begin
          if (clusters[fired_friends[i]].serial < clusters[target].serial) target = fired_friends[i];
        end
        foreach (friends[i]) begin
          if (!clusters[friends[i]].fired || (friends[i] == target)) merge.push_back(friends[i]);
        end
      end else begin
        merge = friends;
      end

      merged = clusters[merge[0]];
      merged.size = 0;
      merged.fired = 0;
      foreach (merge[i]) begin
        cluster_t c;
        c = clusters[merge[i]];
        if (c.serial < merged.serial) merged.serial = c.serial;
        if (is_before(c.first, merged.first)) merged.first = c.first;
        if (is_before(merged.last, c.last)) merged.last = c.last;
        if (c.r_lo < merged.r_lo) merged.r_lo = c.r_lo;
        if (c.r_hi > merged.r_hi) merged.r_hi = c.r_hi;
        if (c.high_tier > merged.high_tier) merged.high_tier = c.high_tier;
        merged.size += c.size;
        if (better(c.best, merged.best)) merged.best = c.best;
        if (c.fired) merged.fired = 1;
      end
      if (is_before(m.tau, merged.first)) merged.first = m.tau;
      if (is_before(merged.last, m.tau)) merged.last = m.tau;
      if (m.r < merged.r_lo) merged.r_lo = m.r;
      if (m.r > merged.r_hi) merged.r_hi = m.r;
      if (m.tier > merged.high_tier) merged.high_tier = m.tier;
      merged.size += 1;
      if (merged.size > SIZE_MAX) merged.size = SIZE_MAX;
      if (better(m, merged.best)) merged.best = m;

      merge.rsort();
      foreach (merge[i]) clusters.delete(merge[i]);
      clusters.push_back(merged);
    endfunction

    // Tier a cluster waits on
    function int waiting_tier(cluster_t c);
      int h;
      int lowest;
      h = c.high_tier;
      if (h + 1 < tiers) begin
        lowest = (dm0[h+1] << (h + 1)) - dm0[0];
        if (c.r_hi + (dmwin << (h + 1)) >= lowest) return h + 1;
      end
      return h;
    endfunction

    // The first or last time of the cluster plus the window is searched in its waiting tier
    function bit searched_past(cluster_t c, time_t span_end);
      int kc;
      kc = waiting_tier(c);
      if (kc >= tiers) return 1;
      return not_after(span_end + (time_t'(w) << kc), searched[kc]);
    endfunction

    function void batch_end(int k, time_t t, bit ev_epoch, plan_t plan);
      time_t  horizon;
      bit     have_horizon;
      bit     trunc     [int unsigned];
      longint span;
      plan_check(k, t, ev_epoch, plan);
      batch_t = t;
      searched[k] = ((t + time_t'(LANES)) << k) - 1;

      // Fire
      foreach (clusters[i]) begin
        if (!clusters[i].fired && searched_past(clusters[i], clusters[i].first)) begin
          clusters[i].fired = 1;
          n_triggers++;
        end
      end

      // Close, oldest first
      foreach (clusters[i]) begin
        span = longint'(time_t'(clusters[i].last - clusters[i].first)) + 1;
        if (searched_past(clusters[i], clusters[i].last)) begin
          trunc[clusters[i].serial] = 0;
        end else if (span >= span_max) begin
          trunc[clusters[i].serial] = 1;
        end
      end
      while (trunc.num() > 0) begin
        int unsigned oldest;
        int          idx;
        void'(trunc.first(oldest));
        idx = -1;
        foreach (clusters[i]) if (clusters[i].serial == oldest) idx = i;
        close(idx, trunc[oldest]);
        trunc.delete(oldest);
      end

      // Storm
      if (storming) begin
        if (length < SIZE_MAX) length++;
        if (hits <= storm_hits) begin
          if (quiet < RUN_MAX) quiet++;
        end else begin
          quiet = 0;
        end
        if (quiet >= storm_batches) begin
          queued_t item;
          item.t = storm_t;
          item.r = 0;
          item.tier = storm_tier;
          item.rec = '{
              tier: storm_tier,
              count: storm_count,
              dm: 0,
              width: 0,
              snr: 0,
              size: length,
              dm_lo: 0,
              dm_hi: 0,
              storm: 1,
              truncated: 0,
              overflow: 0,
              fill: 0,
              epoch: storm_epoch
          };
          push(item);
          storming = 0;
          run = 0;
          n_storm_ends++;
        end
      end else if (hits > storm_hits) begin
        if (run < RUN_MAX) run++;
      end else begin
        run = 0;
      end

      // Release
      have_horizon = 0;
      horizon = '0;
      for (int j = 0; j < tiers; j++) begin
        if (!have_horizon) horizon = searched[j] + 1;
        else horizon = earlier_of(horizon, searched[j] + 1);
        have_horizon = 1;
      end
      foreach (clusters[i]) horizon = earlier_of(horizon, clusters[i].first);
      if (storming) horizon = earlier_of(horizon, storm_t);
      while ((queue.size() > 0) && is_before(queue[0].t, horizon)) begin
        tier_cand_t rec;
        rec = queue[0].rec;
        rec.overflow = overflow;
        overflow = 0;
        records.push_back(rec);
        void'(queue.pop_front());
      end
    endfunction
  endclass

  // Record fields at TIERS = 4 as laid out in the interface specification
  function automatic tier_cand_t decode_tier(logic [63:0] b0, logic [63:0] b1);
    tier_cand_t c;
    c.tier = b0[62:61];
    c.count = b0[47:0];
    c.dm = b0[57:48];
    c.width = b0[60:58];
    c.snr = b1[15:0];
    c.size = b1[31:16];
    c.storm = b1[32];
    c.truncated = b1[33];
    c.overflow = b1[34];
    c.fill = b1[35];
    c.epoch = b1[36];
    c.dm_lo = {b1[39:37], b1[49:40]};
    c.dm_hi = {b1[62:60], b1[59:50]};
    return c;
  endfunction

  function automatic string show_tier(tier_cand_t c);
    return $sformatf(
        "tier=%0d count=%0h dm=%0d w=%0d snr=%0d size=%0d pos=[%0d,%0d] st=%0b tr=%0b ov=%0b fi=%0b ep=%0b",
        c.tier, c.count, c.dm, c.width, c.snr, c.size, c.dm_lo, c.dm_hi, c.storm, c.truncated,
        c.overflow, c.fill, c.epoch);
  endfunction

endpackage
