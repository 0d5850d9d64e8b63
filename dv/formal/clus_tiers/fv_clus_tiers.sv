module fv_clus_tiers
  import igz_pkg::*;
(
    input logic           i_clk,
    input logic           i_hit_now,  // send a hit in this cycle of the sweep
    input logic   [  1:0] i_lane,
    input dm_t            i_dm,
    input snr_t           i_snr,
    input width_t         i_width,
    input time_t          i_start,    // first tier-0 batch, decimated samples
    input logic   [  7:0] i_w,
    input dm_t            i_dmwin,
    input logic   [ 15:0] i_span_max,
    input logic   [  2:0] i_tiers     // tiers of the plan
);

  localparam int unsigned TIERS = 4;
  localparam int unsigned NDM = 16;  // trials per tier
  localparam int unsigned HITS_MAX = 2;  // hits per sweep
  localparam int unsigned ALIGN = LANES << (TIERS - 1);

  typedef enum logic {
    PH_START,
    PH_HITS
  } phase_e;

  // ENVIRONMENT
  // Sweeps come in the order their batches complete, ascending in tier, and
  // an item is sent only while the event buffer has room. The first tier-0
  // batch completes a batch of every tier of the plan.
  logic       started_r = 1'b0;
  logic       rst_n;
  plan_t      plan;
  time_t      now_r;  // tier-0 batch time
  tier_t      tier_r;
  phase_e     phase_r;
  logic [1:0] hits_r;
  time_t      batch_t;
  logic       room;
  logic       hit_valid;
  hit_t       hit;
  logic       batch_valid;
  batch_ev_t  batch;
  logic       next_tier;

  // The limits and the start are free, and held from the first cycle on
  logic  [ 7:0] w_r;
  dm_t          dmwin_r;
  logic  [15:0] span_max_r;
  time_t        start_r;
  logic  [ 2:0] tiers_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      w_r <= i_w;
      dmwin_r <= i_dmwin;
      span_max_r <= i_span_max;
      start_r <= i_start;
      tiers_r <= i_tiers;
    end
  end

  assign rst_n = started_r;

  always_comb begin
    plan = '0;
    plan.clus_w = w_r;
    plan.clus_dmwin = dmwin_r;
    plan.span_max = span_max_r;
    plan.storm_hits = 16'hFFFF;
    plan.storm_batches = 8'd1;
    plan.tiers = TIERS_W'(tiers_r);
    plan.ndm = NDM_W'(NDM);
    plan.tier[0].ndm = NDM_W'(NDM);
    if (tiers_r > 3'd1) begin
      plan.tier[1].ndm = NDM_W'(NDM);
      plan.tier[1].dm0 = DM0_W'(8);
    end
    if (tiers_r > 3'd2) begin
      plan.tier[2].ndm = NDM_W'(NDM);
      plan.tier[2].dm0 = DM0_W'(12);
    end
    if (tiers_r > 3'd3) begin
      plan.tier[3].ndm = NDM_W'(NDM);
      plan.tier[3].dm0 = DM0_W'(14);
    end
  end

  always_ff @(posedge i_clk) begin
    assume property ((w_r <= 8'd3) && (dmwin_r <= dm_t'(3)) && (span_max_r != '0));
    assume property ((tiers_r >= 3'd2) && (tiers_r <= 3'(TIERS)));
    assume property ((start_r % ALIGN) == ALIGN - LANES);
    assume property (i_dm < dm_t'(NDM));
  end

  assign batch_t = ((now_r + time_t'(LANES)) >> tier_r) - time_t'(LANES);
  assign room = rst_n && u_dut.in_ready;
  assign next_tier = (32'(tier_r) + 1 < 32'(tiers_r)) &&
      (((now_r + time_t'(LANES)) % (time_t'(LANES) << (tier_r + 1'b1))) == '0);

  always_comb begin
    batch = '0;
    batch.tags.tier = tier_r;
    batch.tags.t = batch_t;
    for (int l = 0; l < LANES; l++) begin
      batch.tags.count[l] = count_t'(batch_t + time_t'(l));
    end
    batch.last = (phase_r == PH_HITS);
    hit = '0;
    hit.tier = tier_r;
    hit.t = batch_t + time_t'(i_lane);
    hit.count = count_t'(hit.t);
    hit.dm = i_dm;
    hit.width = i_width;
    hit.snr = i_snr;
  end

  assign hit_valid = room && (phase_r == PH_HITS) && i_hit_now && (hits_r < 2'(HITS_MAX));
  assign batch_valid = room && ((phase_r == PH_START) || ((phase_r == PH_HITS) && !i_hit_now));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      now_r <= i_start;
      tier_r <= '0;
      phase_r <= PH_START;
      hits_r <= '0;
    end else begin
      case (phase_r)
        PH_START: begin
          if (batch_valid) begin
            phase_r <= PH_HITS;
            hits_r <= '0;
          end
        end
        PH_HITS: begin
          if (hit_valid) begin
            hits_r <= hits_r + 1'b1;
          end else if (batch_valid) begin
            phase_r <= PH_START;
            if (next_tier) begin
              tier_r <= tier_r + 1'b1;
            end else begin
              tier_r <= '0;
              now_r <= now_r + time_t'(LANES);
            end
          end
        end
        default: phase_r <= PH_START;
      endcase
    end
  end

  igz_clus #(
      .TIERS(TIERS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_hit_valid   (hit_valid),
      .i_hit         (hit),
      .i_batch_valid (batch_valid),
      .i_batch       (batch),
      .i_plan        (plan),
      .o_cand_tvalid (),
      .i_cand_tready (1'b1),
      .o_cand_tdata  (),
      .o_cand_tlast  (),
      .o_trig        (),
      .o_trig_pending(),
      .o_plan_done   (),
      .o_storm       (),
      .o_ev          ()
  );

  // PROPERTY
  // Every record that leaves the release queue is not earlier than the one
  // before it, whatever the tiers of the two
  logic  pop;
  time_t pop_time;
  logic  seen_r;
  time_t last_r;

  assign pop = u_dut.pop_valid;
  assign pop_time = u_dut.u_release.slot_r[0].t;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      seen_r <= 1'b0;
    end else if (pop) begin
      seen_r <= 1'b1;
      last_r <= pop_time;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n && pop && seen_r) begin
      a_time_forward : assert property (!time_before(pop_time, last_r));
    end
  end

  // REACH
  // Records of two tiers leave one after the other within the depth
  tier_t pop_tier;
  tier_t last_tier_r;

  assign pop_tier = u_dut.u_release.slot_r[0].rec.beam;

  always_ff @(posedge i_clk) begin
    if (pop) begin
      last_tier_r <= pop_tier;
    end
    if (rst_n) begin
      c_tiers_out : cover property (pop && seen_r && (pop_tier != last_tier_r));
    end
  end

endmodule
