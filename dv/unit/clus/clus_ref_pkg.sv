// Event-level reference model of clustering, storm detection and ordered release.
package clus_ref_pkg;
  import igz_pkg::*;

  localparam int TABLE_SIZE = 16;
  localparam int QUEUE_SIZE = 16;
  localparam int SIZE_MAX = 65535;
  localparam int HITS_MAX = 65536;
  localparam int RUN_MAX = 255;

  typedef struct {
    int unsigned serial;  // open order, a merge keeps the smallest
    bit          fired;
    time_t       first;
    time_t       last;
    int          dm_lo;
    int          dm_hi;
    int          size;
    hit_t        best;
  } cluster_t;

  typedef struct {
    time_t t;
    rec_t  rec;
  } queued_t;

  function automatic bit is_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  function automatic bit not_after(time_t a, time_t b);
    return !is_before(b, a);
  endfunction

  function automatic time_t earlier_of(time_t a, time_t b);
    return not_after(a, b) ? a : b;
  endfunction

  function automatic bit better(hit_t a, hit_t b);
    if (a.snr != b.snr) return a.snr > b.snr;
    if (a.t != b.t) return is_before(a.t, b.t);
    return a.dm < b.dm;
  endfunction

  function automatic bit key_less(queued_t a, queued_t b);
    if (a.t != b.t) return is_before(a.t, b.t);
    if (a.rec.dm != b.rec.dm) return a.rec.dm < b.rec.dm;
    return !a.rec.flags.storm && b.rec.flags.storm;
  endfunction

  class clus_ref;
    beam_t beam;  // stamped on every record

    // Limits
    bit loaded;
    bit epoch;
    int w;
    int dmwin;
    int span_max;
    int storm_hits;
    int storm_batches;

    // Current batch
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
    count_t storm_count;
    bit storm_epoch;

    cluster_t clusters[$];
    int unsigned next_serial;
    queued_t queue[$];
    bit overflow;
    rec_t records[$];  // records in the order they enter the candidate FIFO

    // Counts
    int n_clusters;
    int n_triggers;
    int n_truncated;
    int n_queue_drop;
    int n_storms;
    int n_storm_hits;
    int n_storm_ends;
    int n_plan_done;

    function new(int beam_index = 0);
      beam = beam_t'(beam_index);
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

    // PLAN
    function void plan_check(bit ev_epoch, plan_t plan);
      if (!loaded || (ev_epoch != epoch)) begin
        loaded = 1;
        epoch = ev_epoch;
        w = plan.clus_w;
        dmwin = plan.clus_dmwin;
        span_max = plan.span_max;
        storm_hits = plan.storm_hits;
        storm_batches = plan.storm_batches;
        n_plan_done++;
      end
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

    function queued_t cluster_record(cluster_t c, bit truncated);
      queued_t item;
      item.t = c.best.t;
      item.rec = '0;
      item.rec.beam = beam;
      item.rec.count = c.best.count;
      item.rec.dm = c.best.dm;
      item.rec.width = c.best.width;
      item.rec.snr = c.best.snr;
      item.rec.size = 16'(c.size);
      item.rec.dm_lo = dm_t'(c.dm_lo);
      item.rec.dm_hi = dm_t'(c.dm_hi);
      item.rec.flags.epoch = c.best.epoch;
      item.rec.flags.fill = c.best.fill;
      item.rec.flags.truncated = truncated;
      return item;
    endfunction

    function void close(int idx, bit truncated);
      cluster_t c;
      c = clusters[idx];
      if (!c.fired) n_triggers++;
      if (truncated) n_truncated++;
      clusters.delete(idx);
      push(cluster_record(c, truncated));
    endfunction

    // EVENTS
    function void batch_start(time_t t, count_t count0, bit ev_epoch, plan_t plan);
      plan_check(ev_epoch, plan);
      batch_t = t;
      batch_count = count0;
      batch_epoch = ev_epoch;
      hits = 0;
    endfunction

    function void hit(hit_t h);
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
        storm_t = batch_t;
        storm_count = batch_count;
        storm_epoch = batch_epoch;
        n_storms++;
        n_storm_hits++;
        return;
      end
      cluster_hit(h);
    endfunction

    function bit is_friend(cluster_t c, hit_t h);
      return not_after(c.first - time_t'(w), h.t) && not_after(h.t, c.last + time_t'(w)) &&
          (int'(h.dm) + dmwin >= c.dm_lo) && (int'(h.dm) <= c.dm_hi + dmwin);
    endfunction

    function void cluster_hit(hit_t h);
      int       friends      [$];
      int       fired_friends[$];
      int       merge        [$];
      int       target;
      cluster_t merged;
      foreach (clusters[i]) if (is_friend(clusters[i], h)) friends.push_back(i);
      if (friends.size() == 0) begin
        cluster_t c;
        if (clusters.size() >= TABLE_SIZE) begin
          int victim;
          victim = 0;
          for (int i = 1; i < clusters.size(); i++) begin
            if (is_before(
                    clusters[i].first, clusters[victim].first
                ) || ((clusters[i].first == clusters[victim].first) &&
                      (clusters[i].serial < clusters[victim].serial))) begin
              victim = i;
            end
          end
          close(victim, 1);
        end
        c.serial = next_serial++;
        c.fired  = 0;
        c.first  = h.t;
        c.last   = h.t;
        c.dm_lo  = h.dm;
        c.dm_hi  = h.dm;
        c.size   = 1;
        c.best   = h;
        clusters.push_back(c);
        n_clusters++;
        return;
      end

      foreach (friends[k]) if (clusters[friends[k]].fired) fired_friends.push_back(friends[k]);
      if (fired_friends.size() > 0) begin
        target = fired_friends[0];
        foreach (fired_friends[k]) begin
          if (clusters[fired_friends[k]].serial < clusters[target].serial) begin
            target = fired_friends[k];
          end
        end
        foreach (friends[k]) begin
          if (!clusters[friends[k]].fired || (friends[k] == target)) merge.push_back(friends[k]);
        end
      end else begin
        merge = friends;
      end

      merged = clusters[merge[0]];
      merged.size = 0;
      merged.fired = 0;
      foreach (merge[k]) begin
        cluster_t c;
        c = clusters[merge[k]];
        if (c.serial < merged.serial) merged.serial = c.serial;
        if (is_before(c.first, merged.first)) merged.first = c.first;
        if (is_before(merged.last, c.last)) merged.last = c.last;
        if (c.dm_lo < merged.dm_lo) merged.dm_lo = c.dm_lo;
        if (c.dm_hi > merged.dm_hi) merged.dm_hi = c.dm_hi;
        merged.size += c.size;
        if (better(c.best, merged.best)) merged.best = c.best;
        if (c.fired) merged.fired = 1;
      end
      if (is_before(h.t, merged.first)) merged.first = h.t;
      if (is_before(merged.last, h.t)) merged.last = h.t;
      if (int'(h.dm) < merged.dm_lo) merged.dm_lo = h.dm;
      if (int'(h.dm) > merged.dm_hi) merged.dm_hi = h.dm;
      merged.size += 1;
      if (merged.size > SIZE_MAX) merged.size = SIZE_MAX;
      if (better(h, merged.best)) merged.best = h;

      // Remove the merged entries, highest index first
      merge.rsort();
      foreach (merge[k]) clusters.delete(merge[k]);
      clusters.push_back(merged);
    endfunction

    function void batch_end(time_t t, bit ev_epoch, plan_t plan);
      time_t  last_time;
      time_t  horizon;
      int     order     [$];
      bit     trunc     [int unsigned];
      longint span;
      plan_check(ev_epoch, plan);
      batch_t   = t;
      last_time = t + time_t'(LANES - 1);

      // Fire
      foreach (clusters[i]) begin
        if (!clusters[i].fired && not_after(clusters[i].first + time_t'(w), last_time)) begin
          clusters[i].fired = 1;
          n_triggers++;
        end
      end

      // Close, oldest first
      foreach (clusters[i]) begin
        span = longint'(time_t'(clusters[i].last - clusters[i].first)) + 1;
        if (not_after(clusters[i].last + time_t'(w), last_time)) begin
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
          item.rec = '0;
          item.rec.beam = beam;
          item.rec.count = storm_count;
          item.rec.size = 16'(length);
          item.rec.flags.storm = 1;
          item.rec.flags.epoch = storm_epoch;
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
      horizon = t + time_t'(LANES);
      foreach (clusters[i]) horizon = earlier_of(horizon, clusters[i].first);
      if (storming) horizon = earlier_of(horizon, storm_t);
      while ((queue.size() > 0) && is_before(
          queue[0].t, horizon
      )) begin
        rec_t rec;
        rec = queue[0].rec;
        rec.flags.overflow = overflow;
        overflow = 0;
        records.push_back(rec);
        void'(queue.pop_front());
      end
    endfunction
  endclass

  // RECORDS AS RECEIVED
  typedef struct {
    int     beam;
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
  } cand_t;

  // Record fields as laid out in the interface specification
  function automatic cand_t decode(logic [63:0] b0, logic [63:0] b1);
    cand_t c;
    c.beam = b0[62:61];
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
    c.dm_lo = b1[49:40];
    c.dm_hi = b1[59:50];
    return c;
  endfunction

  function automatic cand_t from_model(rec_t r);
    cand_t c;
    c.beam = r.beam;
    c.count = r.count;
    c.dm = r.dm;
    c.width = r.width;
    c.snr = r.snr;
    c.size = r.size;
    c.dm_lo = r.dm_lo;
    c.dm_hi = r.dm_hi;
    c.storm = r.flags.storm;
    c.truncated = r.flags.truncated;
    c.overflow = r.flags.overflow;
    c.fill = r.flags.fill;
    c.epoch = r.flags.epoch;
    return c;
  endfunction

  function automatic string show(cand_t c);
    return $sformatf(
        "beam=%0d count=%0h dm=%0d w=%0d snr=%0d size=%0d dm=[%0d,%0d] st=%0b tr=%0b ov=%0b fi=%0b ep=%0b",
        c.beam,
        c.count,
        c.dm,
        c.width,
        c.snr,
        c.size,
        c.dm_lo,
        c.dm_hi,
        c.storm,
        c.truncated,
        c.overflow,
        c.fill,
        c.epoch
    );
  endfunction

  function automatic bit same_but_overflow(cand_t a, cand_t b);
    return (a.beam == b.beam) && (a.count == b.count) && (a.dm == b.dm) && (a.width == b.width) &&
        (a.snr == b.snr) && (a.size == b.size) && (a.dm_lo == b.dm_lo) &&
        (a.dm_hi == b.dm_hi) && (a.storm == b.storm) && (a.truncated == b.truncated) &&
        (a.fill == b.fill) && (a.epoch == b.epoch);
  endfunction

endpackage
