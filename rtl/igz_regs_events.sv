// Statistics counters of every unit and beam, and the beam of the latest per-beam interrupt events.
module igz_regs_events
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // EVENTS
    /* verilator lint_off UNUSEDSIGNAL */
    input  fe_ev_t   [BEAMS-1:0] i_fe_ev,             // slot_drop only at BEAMS > 1
    input  pkt_ev_t              i_pkt_ev,            // beam_id only at BEAMS > 1
    /* verilator lint_on UNUSEDSIGNAL */
    input  norm_ev_t             i_norm_ev,
    input  rfi_ev_t              i_rfi_ev,
    input  dd_ev_t               i_dd_ev,
    input  snr_ev_t              i_snr_ev,
    input  clus_ev_t [BEAMS-1:0] i_clus_ev,
    input  logic                 i_reg_refused,
    input  logic                 i_plan_applied,
    input  logic                 i_plan_refused,
    // COUNTER CLEAR AND READ
    input  logic                 i_clear,
    input  logic                 i_cnt_rd_en,
    input  logic                 i_beam_cnt_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  addr_t                i_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [CNT_W-1:0] o_cnt_rd_data,
    output logic     [CNT_W-1:0] o_beam_cnt_rd_data,
    // PER-BEAM INTERRUPT SOURCES
    output logic     [ NIRQ-1:0] o_irq_set,           // sources of any beam
    output logic     [      9:0] o_irq_beam
);

  localparam int unsigned CNT_INDEX_W = $clog2(NCNT);
  localparam int unsigned INC_W = $clog2(BEAMS + 1);  // events of every beam in one cycle
  localparam int unsigned NBEAM_CNT = BEAMS * NBCNT;
  localparam int unsigned BEAM_CNT_INDEX_W = $clog2(NBEAM_CNT);

  // Counters this block holds, by index
  localparam logic [NCNT-1:0] CNT_USED = (NCNT'(1) << CNT_FE_SPECTRA) |
      (NCNT'(1) << CNT_FE_SHORT) | (NCNT'(1) << CNT_FE_LONG) | (NCNT'(1) << CNT_FE_LATE) |
      (NCNT'(1) << CNT_FE_GAP_FILL) | (NCNT'(1) << CNT_FE_TIMEOUT_FILL) |
      (NCNT'(1) << CNT_FE_RESYNC) | (NCNT'(1) << CNT_FE_STRAY) |
      (NCNT'(1) << CNT_PKT_FRAMES) | (NCNT'(1) << CNT_PKT_MAC_ERR) |
      (NCNT'(1) << CNT_PKT_ETHERTYPE) | (NCNT'(1) << CNT_PKT_IP_HDR) |
      (NCNT'(1) << CNT_PKT_FRAGMENT) | (NCNT'(1) << CNT_PKT_IP_CSUM) |
      (NCNT'(1) << CNT_PKT_PROTO) | (NCNT'(1) << CNT_PKT_DST) | (NCNT'(1) << CNT_PKT_LENGTH) |
      (NCNT'(1) << CNT_PKT_PAYLOAD) | (NCNT'(1) << CNT_PKT_FULL) |
      (NCNT'(1) << CNT_NORM_SPECTRA) | (NCNT'(1) << CNT_NORM_CLIP) |
      (NCNT'(1) << CNT_NORM_DEAD) | (NCNT'(1) << CNT_NORM_IDLE_DROP) |
      (NCNT'(1) << CNT_RFI_SK_FLAG) | (NCNT'(1) << CNT_RFI_IMPULSE) |
      (NCNT'(1) << CNT_DD_SWEEPS) | (NCNT'(1) << CNT_DD_BUSY) | (NCNT'(1) << CNT_DD_STALL) |
      (NCNT'(1) << CNT_CYCLES) | (NCNT'(1) << CNT_SNR_HITS) | (NCNT'(1) << CNT_SNR_BLANKED) |
      (NCNT'(1) << CNT_CL_CLUSTERS) | (NCNT'(1) << CNT_CL_TRIGGERS) |
      (NCNT'(1) << CNT_CL_RECORDS) | (NCNT'(1) << CNT_CL_TRUNCATED) |
      (NCNT'(1) << CNT_CL_QUEUE_DROP) | (NCNT'(1) << CNT_CL_FIFO_DROP) |
      (NCNT'(1) << CNT_CL_STORMS) | (NCNT'(1) << CNT_CL_STORM_HITS) |
      (NCNT'(1) << CNT_REG_REFUSED) | (NCNT'(1) << CNT_PLAN_APPLIED) |
      (NCNT'(1) << CNT_PLAN_REFUSED) |
      ((BEAMS > 1) ? ((NCNT'(1) << CNT_PKT_BEAM) | (NCNT'(1) << CNT_FE_SLOT_DROP)) : '0);

  // Counters of one beam, by index
  localparam logic [NBCNT-1:0] BCNT_USED = (NBCNT'(1) << BCNT_FE_SPECTRA) |
      (NBCNT'(1) << BCNT_FE_SHORT) | (NBCNT'(1) << BCNT_FE_LONG) | (NBCNT'(1) << BCNT_FE_LATE) |
      (NBCNT'(1) << BCNT_FE_GAP_FILL) | (NBCNT'(1) << BCNT_FE_TIMEOUT_FILL) |
      (NBCNT'(1) << BCNT_FE_RESYNC) | (NBCNT'(1) << BCNT_FE_STRAY) |
      (NBCNT'(1) << BCNT_FE_SLOT_DROP) | (NBCNT'(1) << BCNT_CL_CLUSTERS) |
      (NBCNT'(1) << BCNT_CL_TRIGGERS) | (NBCNT'(1) << BCNT_CL_RECORDS) |
      (NBCNT'(1) << BCNT_CL_TRUNCATED) | (NBCNT'(1) << BCNT_CL_QUEUE_DROP) |
      (NBCNT'(1) << BCNT_CL_FIFO_DROP) | (NBCNT'(1) << BCNT_CL_STORMS) |
      (NBCNT'(1) << BCNT_CL_STORM_HITS);

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  logic [NCNT-1:0][INC_W-1:0] cnt_inc;

  // Front-end and clustering counters add the events of every beam
  always_comb begin
    cnt_inc = '0;

    for (int b = 0; b < BEAMS; b++) begin
      cnt_inc[CNT_FE_SPECTRA] = cnt_inc[CNT_FE_SPECTRA] + INC_W'(i_fe_ev[b].spectra);
      cnt_inc[CNT_FE_SHORT] = cnt_inc[CNT_FE_SHORT] + INC_W'(i_fe_ev[b].short_spec);
      cnt_inc[CNT_FE_LONG] = cnt_inc[CNT_FE_LONG] + INC_W'(i_fe_ev[b].long_spec);
      cnt_inc[CNT_FE_LATE] = cnt_inc[CNT_FE_LATE] + INC_W'(i_fe_ev[b].late);
      cnt_inc[CNT_FE_GAP_FILL] = cnt_inc[CNT_FE_GAP_FILL] + INC_W'(i_fe_ev[b].gap_fill);
      cnt_inc[CNT_FE_TIMEOUT_FILL] = cnt_inc[CNT_FE_TIMEOUT_FILL] + INC_W'(i_fe_ev[b].timeout_fill);
      cnt_inc[CNT_FE_RESYNC] = cnt_inc[CNT_FE_RESYNC] + INC_W'(i_fe_ev[b].resync);
      cnt_inc[CNT_FE_STRAY] = cnt_inc[CNT_FE_STRAY] + INC_W'(i_fe_ev[b].stray);

      cnt_inc[CNT_CL_CLUSTERS] = cnt_inc[CNT_CL_CLUSTERS] + INC_W'(i_clus_ev[b].cluster);
      cnt_inc[CNT_CL_TRIGGERS] = cnt_inc[CNT_CL_TRIGGERS] + INC_W'(i_clus_ev[b].trigger);
      cnt_inc[CNT_CL_RECORDS] = cnt_inc[CNT_CL_RECORDS] + INC_W'(i_clus_ev[b].record);
      cnt_inc[CNT_CL_TRUNCATED] = cnt_inc[CNT_CL_TRUNCATED] + INC_W'(i_clus_ev[b].truncated);
      cnt_inc[CNT_CL_QUEUE_DROP] = cnt_inc[CNT_CL_QUEUE_DROP] + INC_W'(i_clus_ev[b].queue_drop);
      cnt_inc[CNT_CL_FIFO_DROP] = cnt_inc[CNT_CL_FIFO_DROP] + INC_W'(i_clus_ev[b].fifo_drop);
      cnt_inc[CNT_CL_STORMS] = cnt_inc[CNT_CL_STORMS] + INC_W'(i_clus_ev[b].storm);
      cnt_inc[CNT_CL_STORM_HITS] = cnt_inc[CNT_CL_STORM_HITS] + INC_W'(i_clus_ev[b].storm_hit);

      if (BEAMS > 1) begin
        cnt_inc[CNT_FE_SLOT_DROP] = cnt_inc[CNT_FE_SLOT_DROP] + INC_W'(i_fe_ev[b].slot_drop);
      end
    end

    cnt_inc[CNT_PKT_FRAMES] = INC_W'(i_pkt_ev.frames);
    cnt_inc[CNT_PKT_MAC_ERR] = INC_W'(i_pkt_ev.mac_err);
    cnt_inc[CNT_PKT_ETHERTYPE] = INC_W'(i_pkt_ev.ethertype);
    cnt_inc[CNT_PKT_IP_HDR] = INC_W'(i_pkt_ev.ip_hdr);
    cnt_inc[CNT_PKT_FRAGMENT] = INC_W'(i_pkt_ev.fragment);
    cnt_inc[CNT_PKT_IP_CSUM] = INC_W'(i_pkt_ev.ip_csum);
    cnt_inc[CNT_PKT_PROTO] = INC_W'(i_pkt_ev.proto);
    cnt_inc[CNT_PKT_DST] = INC_W'(i_pkt_ev.dst);
    cnt_inc[CNT_PKT_LENGTH] = INC_W'(i_pkt_ev.length);
    cnt_inc[CNT_PKT_PAYLOAD] = INC_W'(i_pkt_ev.payload);
    cnt_inc[CNT_PKT_FULL] = INC_W'(i_pkt_ev.full);
    if (BEAMS > 1) begin
      cnt_inc[CNT_PKT_BEAM] = INC_W'(i_pkt_ev.beam_id);
    end

    cnt_inc[CNT_NORM_SPECTRA] = INC_W'(i_norm_ev.spectra);
    cnt_inc[CNT_NORM_CLIP] = INC_W'(i_norm_ev.clip);
    cnt_inc[CNT_NORM_DEAD] = INC_W'(i_norm_ev.dead);
    cnt_inc[CNT_NORM_IDLE_DROP] = INC_W'(i_norm_ev.idle_drop);
    cnt_inc[CNT_RFI_SK_FLAG] = INC_W'(i_rfi_ev.sk_flag);
    cnt_inc[CNT_RFI_IMPULSE] = INC_W'(i_rfi_ev.impulse);

    cnt_inc[CNT_DD_SWEEPS] = INC_W'(i_dd_ev.sweep);
    cnt_inc[CNT_DD_BUSY] = INC_W'(i_dd_ev.busy);
    cnt_inc[CNT_DD_STALL] = INC_W'(i_dd_ev.stall);
    cnt_inc[CNT_CYCLES] = INC_W'(1);
    cnt_inc[CNT_SNR_HITS] = INC_W'(i_snr_ev.hit);
    cnt_inc[CNT_SNR_BLANKED] = INC_W'(i_snr_ev.blanked);

    cnt_inc[CNT_REG_REFUSED] = INC_W'(i_reg_refused);
    cnt_inc[CNT_PLAN_APPLIED] = INC_W'(i_plan_applied);
    cnt_inc[CNT_PLAN_REFUSED] = INC_W'(i_plan_refused);
  end

  igz_regs_cnt #(
      .NCNT (NCNT),
      .CNT_W(CNT_W),
      .USED (CNT_USED),
      .INC_W(INC_W)
  ) u_cnt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_inc     (cnt_inc),
      .i_clear   (i_clear),
      .i_rd_en   (i_cnt_rd_en),
      .i_rd_index(i_rd_addr[CNT_INDEX_W+1:2]),
      .o_rd_data (o_cnt_rd_data)
  );

  // Counters of each beam, beam b at index NBCNT b + i
  if (BEAMS > 1) begin : g_beam_cnt
    logic [NBEAM_CNT-1:0] beam_cnt_inc;

    always_comb begin
      beam_cnt_inc = '0;
      for (int b = 0; b < BEAMS; b++) begin
        beam_cnt_inc[NBCNT*b+BCNT_FE_SPECTRA]      = i_fe_ev[b].spectra;
        beam_cnt_inc[NBCNT*b+BCNT_FE_SHORT]        = i_fe_ev[b].short_spec;
        beam_cnt_inc[NBCNT*b+BCNT_FE_LONG]         = i_fe_ev[b].long_spec;
        beam_cnt_inc[NBCNT*b+BCNT_FE_LATE]         = i_fe_ev[b].late;
        beam_cnt_inc[NBCNT*b+BCNT_FE_GAP_FILL]     = i_fe_ev[b].gap_fill;
        beam_cnt_inc[NBCNT*b+BCNT_FE_TIMEOUT_FILL] = i_fe_ev[b].timeout_fill;
        beam_cnt_inc[NBCNT*b+BCNT_FE_RESYNC]       = i_fe_ev[b].resync;
        beam_cnt_inc[NBCNT*b+BCNT_FE_STRAY]        = i_fe_ev[b].stray;
        beam_cnt_inc[NBCNT*b+BCNT_FE_SLOT_DROP]    = i_fe_ev[b].slot_drop;
        beam_cnt_inc[NBCNT*b+BCNT_CL_CLUSTERS]     = i_clus_ev[b].cluster;
        beam_cnt_inc[NBCNT*b+BCNT_CL_TRIGGERS]     = i_clus_ev[b].trigger;
        beam_cnt_inc[NBCNT*b+BCNT_CL_RECORDS]      = i_clus_ev[b].record;
        beam_cnt_inc[NBCNT*b+BCNT_CL_TRUNCATED]    = i_clus_ev[b].truncated;
        beam_cnt_inc[NBCNT*b+BCNT_CL_QUEUE_DROP]   = i_clus_ev[b].queue_drop;
        beam_cnt_inc[NBCNT*b+BCNT_CL_FIFO_DROP]    = i_clus_ev[b].fifo_drop;
        beam_cnt_inc[NBCNT*b+BCNT_CL_STORMS]       = i_clus_ev[b].storm;
        beam_cnt_inc[NBCNT*b+BCNT_CL_STORM_HITS]   = i_clus_ev[b].storm_hit;
      end
    end

    igz_regs_cnt #(
        .NCNT (NBEAM_CNT),
        .CNT_W(CNT_W),
        .USED ({BEAMS{BCNT_USED}})
    ) u_beam_cnt (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_inc     (beam_cnt_inc),
        .i_clear   (i_clear),
        .i_rd_en   (i_beam_cnt_rd_en),
        .i_rd_index(i_rd_addr[BEAM_CNT_INDEX_W+1:2]),
        .o_rd_data (o_beam_cnt_rd_data)
    );
  end else begin : g_no_beam_cnt
    logic unused_beam_cnt;
    assign unused_beam_cnt    = i_beam_cnt_rd_en;
    assign o_beam_cnt_rd_data = '0;
  end


  // ==========================================================================
  // PER-BEAM INTERRUPT SOURCES
  // ==========================================================================
  logic [BEAMS-1:0] beam_storm_start;
  logic [BEAMS-1:0] beam_storm_end;
  logic [BEAMS-1:0] beam_cand_overflow;
  logic [BEAMS-1:0] beam_resync;
  logic [BEAMS-1:0] beam_cand_avail;

  for (genvar b = 0; b < BEAMS; b++) begin : g_beam_irq
    assign beam_storm_start[b]   = i_clus_ev[b].storm_start;
    assign beam_storm_end[b]     = i_clus_ev[b].storm_end;
    assign beam_cand_overflow[b] = i_clus_ev[b].queue_drop || i_clus_ev[b].fifo_drop;
    assign beam_resync[b]        = i_fe_ev[b].resync;
    assign beam_cand_avail[b]    = i_clus_ev[b].cand_avail;
  end

  always_comb begin
    o_irq_set = '0;
    o_irq_set[IRQ_STORM_START] = |beam_storm_start;
    o_irq_set[IRQ_STORM_END] = |beam_storm_end;
    o_irq_set[IRQ_CAND_OVERFLOW] = |beam_cand_overflow;
    o_irq_set[IRQ_RESYNC] = |beam_resync;
    o_irq_set[IRQ_CAND_AVAIL] = |beam_cand_avail;
  end

  if (BEAMS > 1) begin : g_irq_beam
    logic [9:0] irq_beam_r;

    // Lowest beam with an event, for two beams in one cycle
    function automatic logic [BEAM_W-1:0] lowest_beam(logic [BEAMS-1:0] bits);
      lowest_beam = '0;
      for (int b = BEAMS - 1; b >= 0; b--) begin
        if (bits[b]) begin
          lowest_beam = BEAM_W'(b);
        end
      end
    endfunction

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        irq_beam_r <= '0;
      end else begin
        if (|beam_storm_start) begin
          irq_beam_r[IRQ_BEAM_STORM_START+:BEAM_W] <= lowest_beam(beam_storm_start);
        end
        if (|beam_storm_end) begin
          irq_beam_r[IRQ_BEAM_STORM_END+:BEAM_W] <= lowest_beam(beam_storm_end);
        end
        if (|beam_cand_overflow) begin
          irq_beam_r[IRQ_BEAM_CAND_OVERFLOW+:BEAM_W] <= lowest_beam(beam_cand_overflow);
        end
        if (|beam_resync) begin
          irq_beam_r[IRQ_BEAM_RESYNC+:BEAM_W] <= lowest_beam(beam_resync);
        end
        if (|beam_cand_avail) begin
          irq_beam_r[IRQ_BEAM_CAND_AVAIL+:BEAM_W] <= lowest_beam(beam_cand_avail);
        end
      end
    end

    assign o_irq_beam = irq_beam_r;
  end else begin : g_one_beam
    assign o_irq_beam = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_beams :
    assert ((BEAMS == 1) || (BEAMS == BEAMS_LIMIT))
    else $fatal(1, "igz_regs_events: unsupported BEAMS=%0d", BEAMS);
  end

  a_read_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cnt_rd_en && i_beam_cnt_rd_en))
  else $error("igz_regs_events: global and per-beam counter read in one cycle");
`endif

endmodule
