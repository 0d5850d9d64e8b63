// Normalizer: decimation, per-channel running statistics and 4-bit requantization.
module igz_norm
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // SPECTRUM STREAM
    input  logic                            i_spec_valid,
    output logic                            o_spec_ready,
    input  spec_t                           i_spec,
    // PLAN
    input  plan_t                           i_plan,
    input  logic                            i_plan_pending,
    output logic                            o_plan_taken,
    // SAMPLE STREAM
    output logic                            o_samp_valid,
    input  logic                            i_samp_ready,
    output samp_t                           o_samp,
    // STATUS
    output logic     [BEAMS-1:0][NCHAN-1:0] o_dead,
    output logic     [BEAMS-1:0]            o_beam_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // credits are kept only with several beams
    input  logic     [BEAMS-1:0]            i_slot_free,
    /* verilator lint_on UNUSEDSIGNAL */
    output norm_ev_t                        o_ev
);

  localparam int unsigned CH_W = $clog2(NCHAN);
  localparam int unsigned STAGES = 12;  // RAM read in stage 0, write in stage 12
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned TAGS = (BEAMS > 1) ? 8 : 4;  // samples in flight, FIFOs included
  localparam int unsigned BEAM_IDX_W = (BEAMS > 1) ? $clog2(BEAMS) : 1;
  localparam int unsigned STATE_ADDR_W = $clog2(BEAMS * NCHAN);
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  // Input register, stage 0 and stages 1 to 12 can hold one channel each
  localparam int unsigned IN_FLIGHT = STAGES + 2;
  localparam int unsigned READY_LEVEL = FIFO_DEPTH - IN_FLIGHT - 2;
  localparam int unsigned VAR_W = 42;
  localparam int unsigned D4_W = 16;

  typedef logic [TAG_W-1:0] tag_idx_t;

  // Address of a channel's state, beam above channel
  /* verilator lint_off UNUSEDSIGNAL */  // one beam leaves the beam field unused
  function automatic logic [STATE_ADDR_W-1:0] state_addr(beam_t beam, logic [CH_W-1:0] ch);
    state_addr = (BEAMS > 1) ? STATE_ADDR_W'({beam[BEAM_IDX_W-1:0], ch}) : STATE_ADDR_W'(ch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Output FIFO entry, the per-sample fields stay in the tag slot
  typedef struct packed {
    q_t       q;
    dpower_t  power;
    logic     first;
    logic     last;
    tag_idx_t tag;
  } out_t;

  // ==========================================================================
  // FLOW CONTROL
  // ==========================================================================
  // The pipeline never stalls. Channels enter it only while the output FIFO
  // has room for every channel that could be in flight, so its full flag is
  // never used and no enable fans out over the pipeline. With one beam this
  // gates the input; with several it gates the serializer behind the
  // decimation sums, and the input waits on the pair FIFO there.
  logic room_r;
  logic in_room;
  logic in_accept;
  logic fifo_push;
  logic fifo_ready;
  out_t fifo_data;
  out_t fifo_head;
  logic fifo_valid;
  logic out_ready;
  samp_t out_data;
  logic [FIFO_LEVEL_W-1:0] fifo_level;

  assign o_spec_ready = (BEAMS > 1) ? in_room : room_r;
  assign in_accept = i_spec_valid && o_spec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
    end else begin
      room_r <= (fifo_level <= FIFO_LEVEL_W'(READY_LEVEL));
    end
  end

  // ==========================================================================
  // DECIMATION AND SAMPLE TAGS
  // ==========================================================================
  logic idle_drop;
  logic tag_wr_en;
  tag_idx_t tag_wr_index;
  norm_tag_t tag_wr_data;
  logic sum_valid;
  logic [CH_W-1:0] sum_ch;
  tag_idx_t sum_tag;
  dpower_t sum_power;

  igz_norm_decim #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS),
      .TIERS(TIERS),
      .TAGS (TAGS)
  ) u_decim (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_accept      (in_accept),
      .i_spec        (i_spec),
      .o_in_room     (in_room),
      .i_plan        (i_plan),
      .i_plan_pending(i_plan_pending),
      .o_plan_taken  (o_plan_taken),
      .o_idle_drop   (idle_drop),
      .o_beam_ready  (o_beam_ready),
      .i_slot_free   (i_slot_free),
      .o_tag_wr_en   (tag_wr_en),
      .o_tag_wr_index(tag_wr_index),
      .o_tag_wr_data (tag_wr_data),
      .i_issue_ok    (room_r),
      .o_sum_valid   (sum_valid),
      .o_sum_ch      (sum_ch),
      .o_sum_tag     (sum_tag),
      .o_sum         (sum_power)
  );

  // Written at every spectrum of a group, read along the pipeline and at the FIFO head
  norm_tag_t tag_r[TAGS];

  always_ff @(posedge i_clk) begin
    if (tag_wr_en) begin
      tag_r[tag_wr_index] <= tag_wr_data;
    end
  end

  // ==========================================================================
  // STAGES 1 TO 12: SIDEBAND
  // ==========================================================================
  logic [STAGES:1] st_valid_r;
  logic [CH_W-1:0] st_ch_r[1:STAGES];
  tag_idx_t st_tag_r[1:STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_valid_r <= '0;
    end else begin
      st_valid_r <= {st_valid_r[STAGES-1:1], sum_valid};
    end
  end
  always_ff @(posedge i_clk) begin
    st_ch_r[1]  <= sum_ch;
    st_tag_r[1] <= sum_tag;
    for (int unsigned k = 2; k <= STAGES; k++) begin
      st_ch_r[k]  <= st_ch_r[k-1];
      st_tag_r[k] <= st_tag_r[k-1];
    end
  end

  // ==========================================================================
  // STATISTICS AND REQUANTIZATION
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // the output reads the sample fields
  norm_tag_t out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ram_rd_en;
  logic ram_wr_en;
  logic [VAR_W-1:0] var_s2;
  logic [VAR_W-1:0] var_s3;
  logic signed [D4_W-1:0] d4_s4;
  logic d4_up_s4;
  dpower_t power_s12;
  logic dead_s12;
  logic [BEAMS*NCHAN-1:0] dead;
  q_t q_s12;
  logic clip_s12;
  logic [STATE_ADDR_W-1:0] ram_rd_addr;
  logic [STATE_ADDR_W-1:0] ram_wr_addr;

  assign ram_rd_en = sum_valid && !tag_r[sum_tag].fill && !tag_r[sum_tag].init;
  assign out_tag = tag_r[st_tag_r[STAGES]];
  assign ram_wr_en = st_valid_r[STAGES] && !out_tag.fill;
  assign ram_rd_addr = state_addr(tag_r[sum_tag].beam, sum_ch);
  assign ram_wr_addr = state_addr(out_tag.beam, st_ch_r[STAGES]);

  igz_norm_stats #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_stats (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_en         (ram_rd_en),
      .i_rd_addr       (ram_rd_addr),
      .i_power         (sum_power),
      .i_shift_s2      (tag_r[st_tag_r[2]].shift),
      .i_init_s4       (tag_r[st_tag_r[4]].init),
      .i_floor_s9      (tag_r[st_tag_r[9]].floor),
      .i_any_count_s10 (tag_r[st_tag_r[10]].any_count),
      .i_spectra_m1_s10(tag_r[st_tag_r[10]].spectra_m1),
      .o_var_s2        (var_s2),
      .o_var_s3        (var_s3),
      .o_d4_s4         (d4_s4),
      .o_d4_up_s4      (d4_up_s4),
      .i_wr_en         (ram_wr_en),
      .i_wr_addr       (ram_wr_addr),
      .o_power_s12     (power_s12),
      .o_dead_s12      (dead_s12),
      .o_dead          (dead)
  );

  igz_norm_quant u_quant (
      .i_clk     (i_clk),
      .i_var_s2  (var_s2),
      .i_var_s3  (var_s3),
      .i_d4_s4   (d4_s4),
      .i_d4_up_s4(d4_up_s4),
      .i_gain_s4 (tag_r[st_tag_r[4]].gain),
      .i_time_s4 (tag_r[st_tag_r[4]].t[3:0]),
      .i_chan_s4 (st_ch_r[4][3:0]),
      .o_q_s12   (q_s12),
      .o_clip_s12(clip_s12)
  );

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic out_live;
  logic out_clip;
  logic out_newly_dead;

  assign out_live = !out_tag.fill && !dead_s12;
  assign out_clip = out_live && out_tag.warm && clip_s12;
  assign out_newly_dead = !out_tag.fill && dead_s12 && !dead[ram_wr_addr];

  assign fifo_push = st_valid_r[STAGES];

  always_comb begin
    fifo_data.q = (out_live && out_tag.warm) ? q_s12 : '0;
    fifo_data.power = out_live ? power_s12 : '0;
    fifo_data.first = (st_ch_r[STAGES] == '0);
    fifo_data.last = (st_ch_r[STAGES] == CH_W'(NCHAN - 1));
    fifo_data.tag = st_tag_r[STAGES];
  end

  igz_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_data),
      .o_valid(fifo_valid),
      .i_ready(out_ready),
      .o_data (fifo_head),
      .o_level(fifo_level)
  );
  always_comb begin
    out_data.q = fifo_head.q;
    out_data.power = fifo_head.power;
    out_data.first = fifo_head.first;
    out_data.last = fifo_head.last;
    out_data.fill = tag_r[fifo_head.tag].fill;
    out_data.restart = tag_r[fifo_head.tag].restart;
    out_data.epoch = tag_r[fifo_head.tag].epoch;
    out_data.count = tag_r[fifo_head.tag].count;
    out_data.beam = tag_r[fifo_head.tag].beam;
    out_data.tier = '0;
    out_data.t = tag_r[fifo_head.tag].t;
  end

  // The FIFO read mux and the tag lookup end in a register before the port
  igz_skid #(
      .WIDTH($bits(samp_t))
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(out_ready),
      .i_data (out_data),
      .o_valid(o_samp_valid),
      .i_ready(i_samp_ready),
      .o_data (o_samp)
  );

  norm_ev_t ev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
    end else begin
      ev_r.spectra <= fifo_push && fifo_data.first;
      ev_r.clip <= fifo_push && out_clip;
      ev_r.dead <= fifo_push && out_newly_dead;
      ev_r.idle_drop <= idle_drop;
    end
  end

  assign o_dead = dead;
  assign o_ev   = ev_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_spec_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !in_accept);
  // Channels of a spectrum leave with one beam
  beam_t out_beam_r;
  always_ff @(posedge i_clk) begin
    if (o_samp_valid && i_samp_ready) begin
      out_beam_r <= o_samp.beam;
    end
  end
  a_out_beam_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_samp_valid && !o_samp.first |-> (o_samp.beam == out_beam_r));
  a_out_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_samp_valid |-> (32'(o_samp.beam) < BEAMS));
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);
  // The bound of d4 keeps the dithered difference, up to 8 away, within 16 bits
  a_d4_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_valid_r[4] && !tag_r[st_tag_r[4]].fill && !tag_r[st_tag_r[4]].init |->
      (d4_s4 >= -16'sd32640) && (d4_s4 <= 16'sd32640));

  // The same channel of a beam never comes back while its write is pending,
  // and a sample's tags are never overwritten while its channels are in flight
  for (genvar k = 1; k <= STAGES; k++) begin : g_hazard
    a_no_rmw_hazard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_rd_en && st_valid_r[k] |->
        (state_addr(
        tag_r[st_tag_r[k]].beam, st_ch_r[k]
    ) != ram_rd_addr));
    a_tag_not_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag_wr_en && st_valid_r[k] |-> (st_tag_r[k] != tag_wr_index));
  end

  // Slots are used in turn, so the oldest sample in flight guards them all
  a_tag_not_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)      tag_wr_en && fifo_valid |-> (fifo_head.tag != tag_wr_index));

  if (NCHAN < 2 * (STAGES + 2)) begin : g_bad_nchan
    $error("igz_norm: NCHAN too small for the state RAM pipeline");
  end
`endif

endmodule
