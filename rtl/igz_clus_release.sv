// Release queue of closed records, kept sorted by best time and DM.
module igz_clus_release
  import igz_pkg::*;
#(
    parameter  int unsigned BEAMS = 1,
    parameter  int unsigned TIERS = 1,
    localparam int unsigned POS_W = (TIERS > 1) ? TRIAL_POS_W : DM_W
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // PUSH
    input  logic              i_push_valid,
    input  rec_t              i_push_rec,
    input  time_t             i_push_time,
    /* verilator lint_off UNUSEDSIGNAL */  // one tier: the DM in the record is the key
    input  logic  [POS_W-1:0] i_push_pos,    // best position, offset by 2^20 at TIERS > 1
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_drop,
    // RELEASE
    input  logic              i_release_en,
    input  time_t             i_horizon,
    output logic              o_pop_valid,
    output rec_t              o_pop_rec,
    output logic              o_due,
    // BEAM CONTEXT
    input  logic              i_swap_valid,
    input  beam_t             i_swap_beam,
    input  beam_t             i_swap_bank    // bank that parks the incoming beam
);

  localparam int unsigned ENTRIES = RELEASE_ENTRIES;

  // The position and the record's high position bits are the top fields, and
  // a one-tier queue stores neither, because its key takes the DM.
  typedef struct packed {
    logic [POS_W-1:0] pos;
    rec_t             rec;
    time_t            t;
  } slot_t;

  localparam int unsigned STORE_W = $bits(slot_t) - ((TIERS > 1) ? 0 : POS_W + 2 * REC_TOP_W);

  typedef logic [STORE_W-1:0] store_t;

  typedef logic [ENTRIES-1:0] vec_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [POS_W-1:0] key_pos(slot_t a);
    key_pos = (TIERS > 1) ? a.pos : POS_W'(a.rec.dm);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Key order: time, then DM or position, then tier, then cluster records
  // ahead of storm records. The tier sits in the beam field at TIERS > 1.
  function automatic logic key_less(slot_t a, slot_t b);
    if (a.t != b.t) begin
      key_less = time_before(a.t, b.t);
    end else if (key_pos(a) != key_pos(b)) begin
      key_less = key_pos(a) < key_pos(b);
    end else if ((TIERS > 1) && (a.rec.beam != b.rec.beam)) begin
      key_less = a.rec.beam < b.rec.beam;
    end else begin
      key_less = !a.rec.flags.storm && b.rec.flags.storm;
    end
  endfunction

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  vec_t valid_r;
  store_t store_r[ENTRIES];
  slot_t slot_r[ENTRIES];  // view of the stored slots
  store_t incoming_store;
  slot_t incoming;
  vec_t goes_before;
  logic push;
  logic pop;

  assign incoming = '{pos: i_push_pos, rec: i_push_rec, t: i_push_time};
  assign incoming_store = incoming[STORE_W-1:0];

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      slot_r[i] = slot_t'($bits(slot_t)'(store_r[i]));
    end
  end
  assign push = i_push_valid && !valid_r[ENTRIES-1];
  assign o_drop = i_push_valid && valid_r[ENTRIES-1];

  assign o_due = valid_r[0] && time_before(slot_r[0].t, i_horizon);
  assign pop = i_release_en && o_due;
  assign o_pop_valid = pop;
  assign o_pop_rec = slot_r[0].rec;

  // An empty slot counts as later than anything, so the mask is a thermometer
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      goes_before[i] = !valid_r[i] || key_less(incoming, slot_r[i]);
    end
  end

  // ==========================================================================
  // BEAM CONTEXTS
  // ==========================================================================
  // As for the cluster table, the live queue is the swept beam's and the others
  // are parked in BEAMS - 1 flop banks, exchanged in one cycle while no record
  // moves.
  typedef store_t [ENTRIES-1:0] slots_t;

  logic   swap;
  beam_t  beam_now;
  slots_t save_slots;
  vec_t   load_valid;
  slots_t load_slots;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      save_slots[i] = store_r[i];
    end
  end

  igz_clus_park #(
      .BEAMS (BEAMS),
      .CTL_W ($bits(vec_t)),
      .DATA_W($bits(slots_t))
  ) u_park (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_swap_valid(i_swap_valid),
      .i_swap_beam (i_swap_beam),
      .i_swap_bank (i_swap_bank),
      .i_save_ctl  (valid_r),
      .i_save_data (save_slots),
      .o_swap      (swap),
      .o_beam      (beam_now),
      .o_load_ctl  (load_valid),
      .o_load_data (load_slots)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (swap) begin
      valid_r <= load_valid;
    end else if (push) begin
      valid_r <= {valid_r[ENTRIES-2:0], 1'b1};
    end else if (pop) begin
      valid_r <= {1'b0, valid_r[ENTRIES-1:1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (swap) begin
      for (int i = 0; i < ENTRIES; i++) begin
        store_r[i] <= load_slots[i];
      end
    end else if (push) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (goes_before[i]) begin
          if (i == 0) begin
            store_r[i] <= incoming_store;
          end else if (!goes_before[i-1]) begin
            store_r[i] <= incoming_store;
          end else begin
            store_r[i] <= store_r[i-1];
          end
        end
      end
    end else if (pop) begin
      for (int i = 0; i < ENTRIES - 1; i++) begin
        store_r[i] <= store_r[i+1];
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Last record released, per beam
  slot_t             last_out_r       [BEAMS];
  logic  [BEAMS-1:0] last_out_valid_r;
  slot_t             last_out;
  logic              last_out_valid;

  always_comb begin
    last_out = last_out_r[0];
    last_out_valid = last_out_valid_r[0];
    for (int b = 1; b < BEAMS; b++) begin
      if (beam_now == beam_t'(b)) begin
        last_out = last_out_r[b];
        last_out_valid = last_out_valid_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_out_valid_r <= '0;
    end else if (pop) begin
      for (int b = 0; b < BEAMS; b++) begin
        if (beam_now == beam_t'(b)) begin
          last_out_valid_r[b] <= 1'b1;
          last_out_r[b] <= slot_r[0];
        end
      end
    end
  end

  // Pushes and releases are kept apart by the sequencer
  a_push_pop_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push_valid && i_release_en));
  a_valid_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r + 1'b1) & valid_r) == '0);
  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> !key_less(
      slot_r[1], slot_r[0]
  ));
  a_never_backward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop && last_out_valid) |-> key_less(
      last_out, slot_r[0]
  ));
  // Records of every tier leave in time order
  if (TIERS > 1) begin : g_tier_check
    a_time_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pop && last_out_valid) |-> !time_before(
        slot_r[0].t, last_out.t
    ));
  end

  if (BEAMS > 1) begin : g_swap_check
    a_swap_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_swap_valid |-> (!i_push_valid && !i_release_en));
  end else begin : g_swap_check
    a_no_swap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_swap_valid);
  end
`endif

endmodule
