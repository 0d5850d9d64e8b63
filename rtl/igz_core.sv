// Search core shared by both variants: normalization through clustering, and the registers.
module igz_core
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = FULL_NCHAN,
    parameter int unsigned NDM_MAX = FULL_NDM,
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1,
    localparam int unsigned NENG = NCHAN / CHAN_PER_BANK,
    localparam int unsigned CONTEXTS = BEAMS * TIERS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // HOST
    input  logic                 i_axil_awvalid,
    output logic                 o_axil_awready,
    input  logic    [ADDR_W-1:0] i_axil_awaddr,
    input  logic    [       2:0] i_axil_awprot,
    input  logic                 i_axil_wvalid,
    output logic                 o_axil_wready,
    input  logic    [      31:0] i_axil_wdata,
    input  logic    [       3:0] i_axil_wstrb,
    output logic                 o_axil_bvalid,
    input  logic                 i_axil_bready,
    output logic    [       1:0] o_axil_bresp,
    input  logic                 i_axil_arvalid,
    output logic                 o_axil_arready,
    input  logic    [ADDR_W-1:0] i_axil_araddr,
    input  logic    [       2:0] i_axil_arprot,
    output logic                 o_axil_rvalid,
    input  logic                 i_axil_rready,
    output logic    [      31:0] o_axil_rdata,
    output logic    [       1:0] o_axil_rresp,
    output logic                 o_irq,
    // FRONT END
    input  logic                 i_spec_valid,
    output logic                 o_spec_ready,
    input  spec_t                i_spec,
    output logic     [BEAMS-1:0] o_beam_ready,
    input  fe_ev_t   [BEAMS-1:0] i_fe_ev,
    input  pkt_ev_t              i_pkt_ev,
    output fe_cfg_t              o_fe_cfg,
    output plan_t                o_plan,
    output logic                 o_plan_active,
    output logic     [BEAMS-1:0] o_trig_pending,
    // CANDIDATES
    output logic                 o_cand_tvalid,
    input  logic                 i_cand_tready,
    output logic    [      63:0] o_cand_tdata,
    output logic                 o_cand_tlast,
    output logic     [BEAMS-1:0] o_trig
);

  // ==========================================================================
  // REGISTERS AND PLAN
  // ==========================================================================
  plan_t                plan;
  logic     [NCHAN-1:0] mask;
  logic                 plan_pending;
  logic                 plan_taken;
  logic                 plan_done;
  logic                 coef_rd_en;
  chan_t                coef_rd_addr;
  coef_t                coef_rd_data;
  logic     [BEAMS-1:0][NCHAN-1:0] dead;
  logic     [BEAMS-1:0][NCHAN-1:0] sk_flags;
  logic     [BEAMS-1:0] storm;
  logic     [CONTEXTS-1:0] blank;
  logic     [BEAMS-1:0] slot_free;
  norm_ev_t             norm_ev;
  rfi_ev_t              rfi_ev;
  dd_ev_t               dd_ev;
  snr_ev_t              snr_ev;
  clus_ev_t [BEAMS-1:0] clus_ev;

  igz_regs #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq),
      .o_plan        (plan),
      .o_mask        (mask),
      .o_fe_cfg      (o_fe_cfg),
      .o_plan_pending(plan_pending),
      .o_plan_active (o_plan_active),
      .i_plan_taken  (plan_taken),
      .i_plan_done   (plan_done),
      .i_coef_rd_en  (coef_rd_en),
      .i_coef_rd_addr(coef_rd_addr),
      .o_coef_rd_data(coef_rd_data),
      .i_fe_ev       (i_fe_ev),
      .i_pkt_ev      (i_pkt_ev),
      .i_norm_ev     (norm_ev),
      .i_rfi_ev      (rfi_ev),
      .i_dd_ev       (dd_ev),
      .i_snr_ev      (snr_ev),
      .i_clus_ev     (clus_ev),
      .i_dead        (dead),
      .i_sk_flags    (sk_flags),
      .i_storm       (storm),
      .i_blank       (blank & {CONTEXTS{o_plan_active}})
  );

  // The front end's watchdog limit follows the plan in force, not the shadow
  // that the host may be rewriting, so it takes a copy made at each switch.
  plan_t active_plan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_plan_r <= '0;
    end else if (plan_done) begin
      active_plan_r <= plan;
    end
  end

  assign o_plan = active_plan_r;

  // ==========================================================================
  // NORMALIZATION AND EXCISION
  // ==========================================================================
  logic  norm_valid;
  logic  norm_ready;
  samp_t norm_samp;
  logic  rfi_valid;
  logic  rfi_ready;
  samp_t rfi_samp;

  igz_norm #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_norm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_spec_valid  (i_spec_valid),
      .o_spec_ready  (o_spec_ready),
      .i_spec        (i_spec),
      .i_plan        (plan),
      .i_plan_pending(plan_pending),
      .o_plan_taken  (plan_taken),
      .o_samp_valid  (norm_valid),
      .i_samp_ready  (norm_ready),
      .o_samp        (norm_samp),
      .o_dead        (dead),
      .o_beam_ready  (o_beam_ready),
      .i_slot_free   (slot_free),
      .o_ev          (norm_ev)
  );

  igz_rfi #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_rfi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_samp_valid(norm_valid),
      .o_samp_ready(norm_ready),
      .i_samp      (norm_samp),
      .i_plan      (plan),
      .i_mask      (mask),
      .i_dead      (dead),
      .o_samp_valid(rfi_valid),
      .i_samp_ready(rfi_ready),
      .o_samp      (rfi_samp),
      .o_sk_flags  (sk_flags),
      .o_ev        (rfi_ev)
  );

  // TIME-SCRUNCHING
  logic  scr_valid;
  logic  scr_ready;
  samp_t scr_samp;

  if (TIERS > 1) begin : g_scr
    igz_scr #(
        .NCHAN(NCHAN),
        .TIERS(TIERS)
    ) u_scr (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_samp_valid(rfi_valid),
        .o_samp_ready(rfi_ready),
        .i_samp      (rfi_samp),
        .i_plan      (plan),
        .o_samp_valid(scr_valid),
        .i_samp_ready(scr_ready),
        .o_samp      (scr_samp)
    );
  end else begin : g_no_scr
    assign scr_valid = rfi_valid;
    assign rfi_ready = scr_ready;
    assign scr_samp  = rfi_samp;
  end

  // ==========================================================================
  // DEDISPERSION
  // ==========================================================================
  logic                             staged;
  tags_t                            stage_tags;
  logic                             sweep_start;
  logic                             write_done;
  logic                             rd_valid;
  logic     [NENG-1:0][DELAY_W-1:0] rd_delay;
  side_t                            rd_side;
  logic                             win_valid;
  logic     [NENG-1:0][       15:0] win;
  side_t                            win_side;
  tags_t                            sweep_tags;
  logic                             snr_ready;
  logic                             dd_busy;
  logic                             dd_sweep;
  logic                             dd_stall;
  logic                             dd_valid;
  dd_beat_t                         dd;

  igz_dbuf #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_dbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_samp_valid (scr_valid),
      .o_samp_ready (scr_ready),
      .i_samp       (scr_samp),
      .o_staged     (staged),
      .o_stage_tags (stage_tags),
      .i_sweep_start(sweep_start),
      .o_write_done (write_done),
      .i_rd_valid   (rd_valid),
      .i_rd_delay   (rd_delay),
      .i_rd_side    (rd_side),
      .o_win_valid  (win_valid),
      .o_win        (win),
      .o_win_side   (win_side),
      .i_plan       (plan),
      .o_stall      (dd_stall),
      .o_slot_free  (slot_free)
  );

  igz_dly #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_dly (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_staged      (staged),
      .i_stage_tags  (stage_tags),
      .o_sweep_start (sweep_start),
      .i_write_done  (write_done),
      .o_rd_valid    (rd_valid),
      .o_rd_delay    (rd_delay),
      .o_rd_side     (rd_side),
      .o_sweep_tags  (sweep_tags),
      .i_snr_ready   (snr_ready),
      .i_plan        (plan),
      .o_coef_rd_en  (coef_rd_en),
      .o_coef_rd_addr(coef_rd_addr),
      .i_coef_rd_data(coef_rd_data),
      .o_busy        (dd_busy),
      .o_sweep       (dd_sweep)
  );

  igz_sum #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_sum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_valid (win_valid),
      .i_win       (win),
      .i_win_side  (win_side),
      .i_sweep_tags(sweep_tags),
      .o_dd_valid  (dd_valid),
      .o_dd        (dd)
  );

  assign dd_ev.sweep = dd_sweep;
  assign dd_ev.busy  = dd_busy;
  assign dd_ev.stall = dd_stall;

  // ==========================================================================
  // DETECTION
  // ==========================================================================
  logic      box_valid;
  box_beat_t box;
  logic      hit_valid;
  hit_t      hit;
  logic      batch_valid;
  batch_ev_t batch;

  igz_box #(
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_box (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dd_valid (dd_valid),
      .i_dd       (dd),
      .i_plan     (plan),
      .o_box_valid(box_valid),
      .o_box      (box)
  );

  igz_snr #(
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_snr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_box_valid  (box_valid),
      .i_box        (box),
      .i_plan       (plan),
      .o_ready      (snr_ready),
      .o_hit_valid  (hit_valid),
      .o_hit        (hit),
      .o_batch_valid(batch_valid),
      .o_batch      (batch),
      .o_blank      (blank),
      .o_ev         (snr_ev)
  );

  igz_clus #(
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_clus (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hit_valid   (hit_valid),
      .i_hit         (hit),
      .i_batch_valid (batch_valid),
      .i_batch       (batch),
      .i_plan        (plan),
      .o_cand_tvalid (o_cand_tvalid),
      .i_cand_tready (i_cand_tready),
      .o_cand_tdata  (o_cand_tdata),
      .o_cand_tlast  (o_cand_tlast),
      .o_trig        (o_trig),
      .o_trig_pending(o_trig_pending),
      .o_plan_done   (plan_done),
      .o_storm       (storm),
      .o_ev          (clus_ev)
  );

  // BUILD CHECK
  if (!((TIERS == 1) || ((TIERS == TIERS_LIMIT) && (BEAMS == 1)))) begin : g_bad_tiers
    $error("igz_core: TIERS must be 1, or 4 with BEAMS = 1 (TIERS = %0d, BEAMS = %0d)", TIERS,
           BEAMS);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_build :
  assert final ((NCHAN % CHAN_PER_BANK == 0) && (NCHAN <= NCHAN_LIMIT) && (NDM_MAX <= NDM_LIMIT)
      && (NDM_MAX % DM_PER_GROUP == 0) && ((BEAMS == 1) || (BEAMS == BEAMS_LIMIT))
      && ((NDM_MAX / BEAMS) % DM_PER_GROUP == 0));
`endif

endmodule
