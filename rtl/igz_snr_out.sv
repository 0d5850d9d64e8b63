// Start event, hits and end event of each DM, one per cycle in a fixed order.
module igz_snr_out
  import igz_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_load,         // best widths of a DM are final
    input  logic                                    i_first_dm,
    input  logic                                    i_last_dm,
    input  dm_t                                     i_dm,
    input  tags_t                                   i_tags,
    input  logic                                    i_blanked,
    input  logic      [LANES-1:0]                   i_best_valid,
    input  logic      [LANES-1:0][WIDTH_CODE_W-1:0] i_best_width,
    input  logic      [LANES-1:0][       SNR_W-1:0] i_best_snr,
    output logic                                    o_hit_valid,
    output hit_t                                    o_hit,
    output logic                                    o_batch_valid,
    output batch_ev_t                               o_batch,
    output snr_ev_t                                 o_ev
);

  // ==========================================================================
  // RECORD OF ONE DM
  // ==========================================================================
  typedef struct packed {
    logic                               start_pending;
    logic                               end_pending;
    logic [LANES-1:0]                   hit_pending;
    logic [LANES-1:0][WIDTH_CODE_W-1:0] width;
    logic [LANES-1:0][SNR_W-1:0]        snr;
    dm_t                                dm;
    logic                               blanked;
    tags_t                              tags;
  } out_rec_t;

  out_rec_t                      rec_r;
  out_rec_t                      rec_nxt;
  logic                          rec_load;
  logic                          emit_start;
  logic                          emit_hit;
  logic                          emit_end;
  logic      [$clog2(LANES)-1:0] emit_lane;
  logic                          hit_valid_r;
  hit_t                          hit_r;
  logic                          batch_valid_r;
  batch_ev_t                     batch_r;
  logic                          ev_blanked_r;

  assign rec_load   = i_load;
  assign emit_start = rec_r.start_pending;
  assign emit_hit   = !rec_r.start_pending && (rec_r.hit_pending != '0);
  assign emit_end   = !rec_r.start_pending && (rec_r.hit_pending == '0) && rec_r.end_pending;

  always_comb begin
    emit_lane = '0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (rec_r.hit_pending[k]) emit_lane = ($clog2(LANES))'(k);
    end
  end

  always_comb begin
    rec_nxt = rec_r;
    if (emit_start) begin
      rec_nxt.start_pending = 1'b0;
    end else if (emit_hit) begin
      rec_nxt.hit_pending[emit_lane] = 1'b0;
    end else if (emit_end) begin
      rec_nxt.end_pending = 1'b0;
    end
    if (rec_load) begin
      rec_nxt.start_pending = i_first_dm;
      rec_nxt.end_pending   = i_last_dm;
      rec_nxt.hit_pending   = i_best_valid;
      rec_nxt.width         = i_best_width;
      rec_nxt.snr           = i_best_snr;
      rec_nxt.dm            = i_dm;
      rec_nxt.blanked       = i_blanked;
      rec_nxt.tags          = i_tags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_r.start_pending <= 1'b0;
      rec_r.end_pending   <= 1'b0;
      rec_r.hit_pending   <= '0;
    end else begin
      rec_r.start_pending <= rec_nxt.start_pending;
      rec_r.end_pending   <= rec_nxt.end_pending;
      rec_r.hit_pending   <= rec_nxt.hit_pending;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r.width   <= rec_nxt.width;
    rec_r.snr     <= rec_nxt.snr;
    rec_r.dm      <= rec_nxt.dm;
    rec_r.blanked <= rec_nxt.blanked;
    rec_r.tags    <= rec_nxt.tags;
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_valid_r   <= 1'b0;
      batch_valid_r <= 1'b0;
      ev_blanked_r  <= 1'b0;
    end else begin
      hit_valid_r   <= emit_hit;
      batch_valid_r <= emit_start || emit_end;
      ev_blanked_r  <= emit_start && rec_r.blanked;
    end
  end

  always_ff @(posedge i_clk) begin
    hit_r.t         <= rec_r.tags.t + TIME_W'(emit_lane);
    hit_r.count     <= rec_r.tags.count[emit_lane];
    hit_r.dm        <= rec_r.dm;
    hit_r.width     <= rec_r.width[emit_lane];
    hit_r.snr       <= rec_r.snr[emit_lane];
    hit_r.fill      <= rec_r.tags.fill[emit_lane];
    hit_r.epoch     <= rec_r.tags.epoch;
    hit_r.beam      <= rec_r.tags.beam;
    hit_r.tier      <= rec_r.tags.tier;
    batch_r.last    <= !emit_start;
    batch_r.blanked <= rec_r.blanked;
    batch_r.tags    <= rec_r.tags;
  end

  assign o_hit_valid   = hit_valid_r;
  assign o_hit         = hit_r;
  assign o_batch_valid = batch_valid_r;
  assign o_batch       = batch_r;
  assign o_ev.hit      = hit_valid_r;
  assign o_ev.blanked  = ev_blanked_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_record_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_load |-> (!rec_r.start_pending && !rec_r.end_pending && (rec_r.hit_pending == '0)))
  else $error("igz_snr_out: output record overrun");

  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_hit_valid && o_batch_valid));

  // A DM has at most six outputs, so each record drains before the next arrives
  a_drained_in_six :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_load |=> ##[0:6] (!rec_r.start_pending && !rec_r.end_pending &&
                            (rec_r.hit_pending == '0)));
`endif

endmodule
