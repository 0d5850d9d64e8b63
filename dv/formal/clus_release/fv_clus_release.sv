module fv_clus_release
  import igz_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_push_valid,
    input rec_t  i_push_rec,
    input logic  i_release_en,
    input time_t i_horizon,
    input logic  i_pick,
    input rec_t  i_watch
);

  localparam int unsigned ENTRIES = RELEASE_ENTRIES;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  typedef logic [COUNT_W-1:0] num_t;

  // The unit compares times only by their difference, so one window start
  // stands for all others. It lies where the wrap falls inside the window.
  localparam time_t WINDOW = 32'hC000_0000;

  // The time of a record is carried in the low bits of its counter, so the
  // key of every record that leaves can be read from the record itself.
  function automatic time_t rec_time(rec_t rec);
    rec_time = rec.count[TIME_W-1:0];
  endfunction

  function automatic logic precedes(time_t a, time_t b);
    time_t diff;
    diff     = a - b;
    precedes = diff[TIME_W-1];
  endfunction

  function automatic logic key_less(rec_t a, rec_t b);
    if (rec_time(a) != rec_time(b)) begin
      key_less = precedes(rec_time(a), rec_time(b));
    end else if (a.dm != b.dm) begin
      key_less = a.dm < b.dm;
    end else begin
      key_less = !a.flags.storm && b.flags.storm;
    end
  endfunction

  function automatic logic key_equal(rec_t a, rec_t b);
    key_equal = (rec_time(a) == rec_time(b)) && (a.dm == b.dm) &&
        (a.flags.storm == b.flags.storm);
  endfunction

  logic drop;
  logic pop_valid;
  rec_t pop_rec;
  logic due;

  igz_clus_release u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .i_push_rec  (i_push_rec),
      .i_push_time (rec_time(i_push_rec)),
      .i_push_pos  ('0),
      .o_drop      (drop),
      .i_release_en(i_release_en),
      .i_horizon   (i_horizon),
      .o_pop_valid (pop_valid),
      .o_pop_rec   (pop_rec),
      .o_due       (due),
      .i_swap_valid(1'b0),
      .i_swap_beam ('0),
      .i_swap_bank ('0)
  );

  // Times lie in half the circle after WINDOW, where the wrap-safe compare is
  // a total order. To keep the proof short they come in three groups of 16,
  // at offsets 0, 2^30 (across the wrap) and just under 2^31.
  function automatic logic in_window(time_t t);
    time_t offset;
    offset    = t - WINDOW;
    in_window = !offset[TIME_W-1] && ((offset[TIME_W-2:4] == '0) || (&offset[TIME_W-2:4]) ||
        (offset[TIME_W-2:4] == {1'b1, {(TIME_W - 6) {1'b0}}}));
  endfunction

  // WATCHED RECORD
  logic started_r = 1'b0;
  rec_t watch_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      watch_r <= i_watch;
    end
  end

  // ENVIRONMENT
  // Pushes and releases are kept apart by the sequencer of the clusterer
  always_ff @(posedge i_clk) begin
    assume property (started_r || !i_rst_n);
    assume property (!(i_push_valid && i_release_en));
    assume property (!i_push_valid || in_window(rec_time(i_push_rec)));
    assume property (!started_r || in_window(rec_time(watch_r)));
    // At one tier the high position bits are zero and are not stored
    assume property (!i_push_valid || ((i_push_rec.dm_lo_top == '0) && (i_push_rec.dm_hi_top == '0)));
    assume property (!started_r || ((watch_r.dm_lo_top == '0) && (watch_r.dm_hi_top == '0)));
  end

  // QUEUE MODEL
  // Queued records are counted in three classes against the watched key, so
  // the class of each record that leaves is known in advance.
  logic accept;
  logic push_less;
  logic push_equal;
  logic pop_less;
  logic pop_equal;
  num_t count_r;
  num_t less_r;
  num_t equal_r;
  logic [COUNT_W:0] not_after;  // queued records with a key not after the watched one

  assign accept     = i_push_valid && (count_r != num_t'(ENTRIES));
  assign push_less  = accept && key_less(i_push_rec, watch_r);
  assign push_equal = accept && key_equal(i_push_rec, watch_r);
  assign pop_less   = pop_valid && key_less(pop_rec, watch_r);
  assign pop_equal  = pop_valid && key_equal(pop_rec, watch_r);

  assign not_after  = less_r + equal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      less_r  <= '0;
      equal_r <= '0;
    end else begin
      count_r <= count_r + num_t'(accept) - num_t'(pop_valid);
      less_r  <= less_r + num_t'(push_less) - num_t'(pop_less);
      equal_r <= equal_r + num_t'(push_equal) - num_t'(pop_equal);
    end
  end

  // TRACKED RECORD
  // One accepted copy of the watched record is followed. Records with the
  // same key that were queued before it leave first.
  logic tracked_r;
  num_t ahead_r;
  logic tracked_out;

  assign tracked_out = tracked_r && pop_valid && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
    end else if (tracked_r) begin
      if (tracked_out) begin
        tracked_r <= 1'b0;
      end else if (pop_valid) begin
        ahead_r <= ahead_r - 1'b1;
      end else if (push_less) begin
        ahead_r <= ahead_r + 1'b1;
      end
    end else if (accept && i_pick && (i_push_rec == watch_r)) begin
      tracked_r <= 1'b1;
      ahead_r   <= num_t'(not_after);
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      a_count : assert property ((count_r <= num_t'(ENTRIES)) && (not_after <= count_r));
      a_drop : assert property (drop == (i_push_valid && (count_r == num_t'(ENTRIES))));
      a_empty : assert property ((count_r != '0) || !due);
      a_due : assert property ((less_r != '0) || (equal_r == '0) ||
          (due == precedes(rec_time(watch_r), i_horizon)));
      a_less_first : assert property (!pop_valid || (less_r == '0) || pop_less);
      a_equal_next : assert property (!pop_valid || (less_r != '0) || (equal_r == '0) || pop_equal);
      a_greater_last : assert property (!pop_valid || (less_r != '0) || (equal_r != '0) ||
          key_less(watch_r, pop_rec));
      a_tracked_inside : assert property (!tracked_r || (ahead_r < not_after));
      a_tracked_out : assert property (!tracked_out || (pop_rec == watch_r));
    end
  end

  // QUEUE INVARIANTS
  // Slots are classed by position against the watched key. These facts make
  // the proof inductive.
  logic [ENTRIES-1:0] slot_valid;
  rec_t               slot_rec     [ENTRIES];
  time_t              slot_time    [ENTRIES];
  num_t               slot_count;

  assign slot_valid = u_release.valid_r;

  always_comb begin
    slot_count = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      slot_rec[i]  = u_release.slot_r[i].rec;
      slot_time[i] = u_release.slot_r[i].t;
      slot_count   = slot_count + num_t'(slot_valid[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      a_packed : assert property (((slot_valid + 1'b1) & slot_valid) == '0);
      a_slot_count : assert property (slot_count == count_r);
      a_tracked_slot : assert property (!tracked_r || (slot_valid[ahead_r] &&
          (slot_rec[ahead_r] == watch_r) && (ahead_r >= less_r)));
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_slot
    logic is_less;
    logic is_equal;

    assign is_less  = key_less(slot_rec[i], watch_r);
    assign is_equal = key_equal(slot_rec[i], watch_r);

    always_ff @(posedge i_clk) begin
      if (started_r && slot_valid[i]) begin
        a_tag : assert property (slot_time[i] == rec_time(slot_rec[i]));
        a_window : assert property (in_window(slot_time[i]));
        a_less_zone : assert property (is_less == (num_t'(i) < less_r));
        a_equal_zone : assert property (is_equal == (!is_less && (i < not_after)));
      end
    end

    if (i > 0) begin : g_sorted
      always_ff @(posedge i_clk) begin
        if (started_r && slot_valid[i]) begin
          a_sorted : assert property (!key_less(slot_rec[i], slot_rec[i-1]));
        end
      end
    end
  end

endmodule
