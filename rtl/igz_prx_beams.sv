// Reorder windows of the beams and the round-robin arbiter in front of norm.
module igz_prx_beams
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned BEAMS = 4,
    parameter int unsigned WINDOW = 8,  // numbers held from E on, a power of two
    parameter int unsigned SLOTS = 16,  // payload slots of each beam
    parameter int unsigned GAP_LIMIT = GAP_FILL_LIMIT,
    parameter int unsigned SEQ_W = COUNT_W,  // narrower only in the proof
    localparam int unsigned PAYLOAD_WORDS = NCHAN / 8,
    localparam int unsigned PAYLOAD_WORD_W = $clog2(PAYLOAD_WORDS),
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // PARSER
    input  beam_t                               i_beam,          // beam of the claim and the writes
    output logic                                o_free_valid,
    output logic    [               SLOT_W-1:0] o_free_slot,
    input  logic                                i_claim,
    input  logic                                i_wr_valid,
    input  logic    [       PAYLOAD_WORD_W-1:0] i_wr_word,
    input  logic    [                     63:0] i_wr_data,
    input  logic                                i_done,
    input  logic                                i_done_ok,
    input  logic                                i_done_claimed,
    input  count_t                              i_done_seq,
    input  beam_t                               i_done_beam,
    // SETTINGS
    input  fe_cfg_t                             i_fe_cfg,
    input  plan_t                               i_plan,
    input  logic                                i_plan_active,
    input  logic    [                BEAMS-1:0] i_trig_pending,
    input  logic    [                BEAMS-1:0] i_beam_ready,
    // SPECTRUM STREAM
    output logic                                o_spec_valid,
    input  logic                                i_spec_ready,
    output spec_t                               o_spec,
    // EVENTS
    output fe_ev_t  [                BEAMS-1:0] o_fe_ev,
    output logic                                o_pkt_full
);

  typedef logic [SLOT_W-1:0] slot_t;

  logic   [BEAMS-1:0] free_valid;
  slot_t              free_slot     [BEAMS];
  logic   [BEAMS-1:0] can_start;
  logic   [BEAMS-1:0] started;
  logic   [BEAMS-1:0] spec_valid;
  spec_t              spec          [BEAMS];
  logic   [BEAMS-1:0] spec_ready;
  fe_ev_t [BEAMS-1:0] win_ev;
  logic   [BEAMS-1:0] full;
  logic   [BEAMS-1:0] grant_r;  // the beam starts its spectrum this cycle
  prx_cfg_t           win_cfg;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  // One set of registers serves every window, as all beams share the settings
  igz_prx_settings #(
      .GAP_LIMIT(GAP_LIMIT)
  ) u_settings (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_fe_cfg(i_fe_cfg),
      .o_cfg   (win_cfg)
  );

  // ==========================================================================
  // WINDOWS
  // ==========================================================================
  // The parser claims and writes for one beam at a time, and a decision goes
  // to the beam that the frame named. A frame without a claim changes nothing
  // in any window, so its beam id needs no range check here.
  assign o_free_valid = free_valid[i_beam];
  assign o_free_slot  = free_slot[i_beam];

  for (genvar b = 0; b < BEAMS; b++) begin : g_beam
    logic for_beam;
    logic done_for_beam;

    assign for_beam = (i_beam == beam_t'(b));
    assign done_for_beam = (i_done_beam == beam_t'(b));

    igz_prx_win #(
        .NCHAN    (NCHAN),
        .WINDOW   (WINDOW),
        .SLOTS    (SLOTS),
        .GAP_LIMIT(GAP_LIMIT),
        .SEQ_W    (SEQ_W),
        .PAIRED   (1'b1)
    ) u_win (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .o_free_valid  (free_valid[b]),
        .o_free_slot   (free_slot[b]),
        .i_claim       (i_claim && for_beam),
        .i_wr_valid    (i_wr_valid && for_beam),
        .i_wr_word     (i_wr_word),
        .i_wr_data     (i_wr_data),
        .i_done        (i_done && done_for_beam),
        .i_done_ok     (i_done_ok),
        .i_done_claimed(i_done_claimed),
        .i_done_seq    (i_done_seq),
        .i_cfg         (win_cfg),
        .i_plan        (i_plan),
        .i_plan_active (i_plan_active),
        .i_trig_pending(i_trig_pending[b]),
        .i_start_ok    (grant_r[b]),
        .o_can_start   (can_start[b]),
        .o_start       (started[b]),
        .o_spec_valid  (spec_valid[b]),
        .i_spec_ready  (spec_ready[b]),
        .o_spec        (spec[b]),
        .o_fe_ev       (win_ev[b]),
        .o_pkt_full    (full[b])
    );

    always_comb begin
      o_fe_ev[b] = win_ev[b];
      o_fe_ev[b].slot_drop = full[b];
    end
  end

  assign o_pkt_full = |full;

  // ==========================================================================
  // OUTPUT ARBITER
  // ==========================================================================
  // A beam owns the output from its grant to the last transfer of its
  // spectrum. The grant is registered and the beam starts in the next cycle,
  // while its credit still stands, because norm drops a credit only after it
  // has taken a first channel of that beam.
  logic [BEAMS-1:0] request;
  logic pick_valid;
  beam_t pick;
  logic active_r;
  beam_t owner_r;  // beam granted last, which owns the output while active_r
  logic out_last;
  logic grant_lost;

  assign request = can_start & i_beam_ready;

  // Round robin from the beam after the last grant
  always_comb begin
    logic [2**BEAM_W-1:0] request_any;
    int unsigned sum;
    beam_t idx;
    request_any = (2 ** BEAM_W)'(request);
    pick_valid = 1'b0;
    pick = '0;
    for (int unsigned k = BEAMS; k > 0; k--) begin
      sum = 32'(owner_r) + k;
      idx = (sum >= BEAMS) ? beam_t'(sum - BEAMS) : beam_t'(sum);
      if (request_any[idx]) begin
        pick_valid = 1'b1;
        pick = idx;
      end
    end
  end

  assign out_last = o_spec_valid && i_spec_ready && o_spec.last;

  // A grant is always taken, as the ready spectrum stays ready until it
  // starts. Were one not taken, the output is freed again rather than held
  // by an owner with nothing to send.
  assign grant_lost = (grant_r != '0) && ((grant_r & started) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      owner_r <= beam_t'(BEAMS - 1);
      grant_r <= '0;
    end else begin
      grant_r <= '0;
      if (!active_r && pick_valid) begin
        active_r <= 1'b1;
        owner_r <= pick;
        grant_r <= BEAMS'(1) << pick;
      end else if (out_last || grant_lost) begin
        active_r <= 1'b0;
      end
    end
  end

  for (genvar b = 0; b < BEAMS; b++) begin : g_ready
    assign spec_ready[b] = i_spec_ready && active_r && (owner_r == beam_t'(b));
  end

  always_comb begin
    o_spec_valid = active_r && spec_valid[owner_r];
    o_spec = spec[owner_r];
    o_spec.beam = owner_r;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [BEAMS-1:0] busy;  // a spectrum under way or its last pair waiting
  logic others_idle;

  for (genvar b = 0; b < BEAMS; b++) begin : g_busy
    assign busy[b] = g_beam[b].u_win.u_release.busy_out_r ||
        g_beam[b].u_win.u_release.out_valid_r;
  end

  logic [BEAMS-1:0] deciding_st1;  // a decision under way in each beam
  logic [BEAMS-1:0] deciding_st2;

  for (genvar b = 0; b < BEAMS; b++) begin : g_deciding
    assign deciding_st1[b] = g_beam[b].u_win.u_seq.st1_valid_r;
    assign deciding_st2[b] = g_beam[b].u_win.u_seq.st2_valid_r;
  end

  always_comb begin
    others_idle = 1'b1;
    for (int unsigned b = 0; b < BEAMS; b++) begin
      if (busy[b] && (!active_r || (owner_r != beam_t'(b)))) others_idle = 1'b0;
    end
  end

  // A spectrum leaves whole, with no other beam between its pairs
  logic  mid_r;
  beam_t mid_beam_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_r <= 1'b0;
    end else if (o_spec_valid && i_spec_ready) begin
      mid_r <= !o_spec.last;
      mid_beam_r <= o_spec.beam;
    end
  end

  // One-expression forms, also taken by the formal proof
  a_grant_one_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((grant_r & (grant_r - 1'b1)) == '0));
  a_grant_owner_fv :
  assert property (@(posedge i_clk) !i_rst_n || (grant_r == '0) ||
      (active_r && (grant_r == BEAMS'(1) << owner_r)));
  a_start_granted_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((started & ~grant_r) == '0));
  a_owner_alone_fv :
  assert property (@(posedge i_clk) !i_rst_n || others_idle);
  a_owner_busy_fv :
  assert property (@(posedge i_clk) !i_rst_n || !active_r || (grant_r != '0) || busy[owner_r]);
  a_one_decision_fv :
  assert property (@(posedge i_clk) !i_rst_n || (((deciding_st1 & (deciding_st1 - 1'b1)) == '0) &&
      ((deciding_st2 & (deciding_st2 - 1'b1)) == '0)));
  a_one_full_fv :
  assert property (@(posedge i_clk) !i_rst_n || ((full & (full - 1'b1)) == '0));
  a_owner_range_fv :
  assert property (@(posedge i_clk) !i_rst_n || (32'(owner_r) < BEAMS));
  a_spec_beam_fv :
  assert property (@(posedge i_clk) !i_rst_n || !o_spec_valid || (32'(o_spec.beam) < BEAMS));

`ifndef FORMAL
  // The proof starts from fill counts that have wrapped, which the hold
  // timeout rules out, so this one is checked in simulation only
  a_grant_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started == grant_r);

  // A request of a beam that is not sending stays until its grant, and at
  // most BEAMS - 1 other grants come first
  logic [BEAMS-1:0][BEAM_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int unsigned b = 0; b < BEAMS; b++) begin
        if (grant_r[b] || !request[b]) begin
          passed_r[b] <= '0;
        end else if (grant_r != '0) begin
          passed_r[b] <= passed_r[b] + 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < BEAMS; b++) begin : g_fair
    a_request_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        request[b] && !(active_r && (owner_r == beam_t'(b))) &&
        !(!active_r && pick_valid && (pick == beam_t'(b))) |=> request[b]);
    a_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passed_r[b]) < BEAMS);
  end

  // Norm keeps a credit until it takes a first channel of the beam
  a_start_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid && o_spec.first |-> i_beam_ready[o_spec.beam]);
  a_spectrum_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid |-> (o_spec.first != mid_r) && (!mid_r || (o_spec.beam == mid_beam_r)));
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_valid && !i_spec_ready |=> o_spec_valid && $stable(o_spec));
  a_known_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({o_spec_valid, grant_r, active_r, o_fe_ev, o_pkt_full}));
`endif

  if ((BEAMS < 2) || (BEAMS > BEAMS_LIMIT)) begin : g_bad_beams
    $error("igz_prx_beams: BEAMS must be 2 to %0d", BEAMS_LIMIT);
  end
`endif

endmodule
