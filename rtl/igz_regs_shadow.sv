// Shadow plan, tier plan, channel mask and front-end settings with their register views.
module igz_regs_shadow
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned TIERS = 1
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // REGISTER WRITE
    input  logic                                       i_wr_en,
    input  addr_t                                      i_wr_addr,
    input  logic    [           31:0]                  i_wr_data,
    input  logic    [           31:0]                  i_wr_bits,     // strobes widened to bits
    // VALIDATION RESULT
    input  logic                                       i_delay_en,
    input  delay_t                                     i_delay,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [TIERS_LIMIT-1:0][DELAY_SAT_W-1:0] i_tier_delay,  // used at TIERS > 1
    input  logic    [TIERS_LIMIT-1:0][      NDM_W-1:0] i_row_base,
    input  word_t   [TIERS_LIMIT-1:0]                  i_word_base,
    /* verilator lint_on UNUSEDSIGNAL */
    // REGISTER READ
    input  addr_t                                      i_rd_addr,
    output logic    [           31:0]                  o_rd_word,
    // SETTINGS
    output plan_t                                      o_plan,
    output logic    [      NCHAN-1:0]                  o_mask,
    output fe_cfg_t                                    o_fe_cfg
);

  localparam int unsigned WORD_BITS = 32;

  localparam tier_plan_t TIER_ZERO = '0;
  localparam tier_plan_t TIER0_RESET = '{
      ndm: '0,
      dm0: '0,
      region: TIER_REGION_W'(DEPTH),
      max_delay: '0,
      row_base: '0,
      word_base: '0
  };

  localparam plan_t PLAN_RESET = '{
      ndm: '0,
      dm0: '0,
      decim: 4'd1,
      norm_shift: 4'd6,
      norm_gain: 16'h3000,
      dead_floor: 16'h0000,
      dead_spectra: 16'h0100,
      sk_log2m: 4'd8,
      sk_en: 1'b0,
      sk_lo: 16'h0000,
      sk_hi: 16'hFFFF,
      zerodm_en: 1'b0,
      impulse_en: 1'b0,
      impulse_thresh: 8'h00,
      snr_thr: 16'h0800,
      snr_warm: 8'd4,
      snr_floor: 16'd1,
      snr_rate: 4'd6,
      clus_w: 8'd8,
      clus_dmwin: DM_W'(4),
      span_max: 16'd256,
      storm_hits: 16'd64,
      storm_batches: 8'd4,
      max_delay: '0,
      tiers: TIERS_W'(1),
      tier: {{(TIERS_LIMIT - 1) {TIER_ZERO}}, TIER0_RESET}
  };

  localparam fe_cfg_t FE_RESET = '{
      gap_fill_max: 4'd8,
      resync_run: 4'd1,
      period: '0,
      timeout: '0,
      dst_ip: '0,
      dst_port: '0
  };

  // ==========================================================================
  // REGISTER VIEWS
  // ==========================================================================
  // The validated largest delay is not a register field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] plan_word(plan_t plan, addr_t addr);
    plan_word = '0;
    unique case (addr)
      REG_PLAN_NDM: plan_word = 32'(plan.ndm);
      REG_PLAN_DM0: plan_word = 32'(plan.dm0);
      REG_PLAN_DECIM: plan_word = 32'(plan.decim);
      REG_PLAN_NORM: plan_word = {plan.norm_gain, 12'h000, plan.norm_shift};
      REG_PLAN_DEAD: plan_word = {plan.dead_spectra, plan.dead_floor};
      REG_PLAN_SK: plan_word = {23'h0, plan.sk_en, 4'h0, plan.sk_log2m};
      REG_PLAN_SK_BOUNDS: plan_word = {plan.sk_hi, plan.sk_lo};
      REG_PLAN_RFI: begin
        plan_word = {16'h0, plan.impulse_thresh, 6'h00, plan.impulse_en, plan.zerodm_en};
      end
      REG_PLAN_SNR: plan_word = {4'h0, plan.snr_rate, plan.snr_warm, plan.snr_thr};
      REG_PLAN_SNR_FLOOR: plan_word = {16'h0, plan.snr_floor};
      REG_PLAN_CLUS: plan_word = {6'h00, plan.clus_dmwin, 8'h00, plan.clus_w};
      REG_PLAN_SPAN: plan_word = {16'h0, plan.span_max};
      REG_PLAN_STORM: plan_word = {8'h00, plan.storm_batches, plan.storm_hits};
      default: ;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic plan_t plan_update(plan_t plan, addr_t addr, logic [31:0] value);
    plan_update = plan;
    unique case (addr)
      REG_PLAN_NDM:       plan_update.ndm = value[NDM_W-1:0];
      REG_PLAN_DM0:       plan_update.dm0 = value[DM0_W-1:0];
      REG_PLAN_DECIM:     plan_update.decim = value[3:0];
      REG_PLAN_NORM: begin
        plan_update.norm_shift = value[3:0];
        plan_update.norm_gain  = value[31:16];
      end
      REG_PLAN_DEAD: begin
        plan_update.dead_floor   = value[15:0];
        plan_update.dead_spectra = value[31:16];
      end
      REG_PLAN_SK: begin
        plan_update.sk_log2m = value[3:0];
        plan_update.sk_en    = value[8];
      end
      REG_PLAN_SK_BOUNDS: begin
        plan_update.sk_lo = value[15:0];
        plan_update.sk_hi = value[31:16];
      end
      REG_PLAN_RFI: begin
        plan_update.zerodm_en      = value[0];
        plan_update.impulse_en     = value[1];
        plan_update.impulse_thresh = value[15:8];
      end
      REG_PLAN_SNR: begin
        plan_update.snr_thr  = value[15:0];
        plan_update.snr_warm = value[23:16];
        plan_update.snr_rate = value[27:24];
      end
      REG_PLAN_SNR_FLOOR: plan_update.snr_floor = value[15:0];
      REG_PLAN_CLUS: begin
        plan_update.clus_w     = value[7:0];
        plan_update.clus_dmwin = value[16+:DM_W];
      end
      REG_PLAN_SPAN:      plan_update.span_max = value[15:0];
      REG_PLAN_STORM: begin
        plan_update.storm_hits    = value[15:0];
        plan_update.storm_batches = value[23:16];
      end
      default:            ;
    endcase
  endfunction

  function automatic logic in_tier_block(addr_t addr);
    return (TIERS > 1) && (addr >= REG_TIER_BASE) &&
        (addr < REG_TIER_BASE + addr_t'(TIER_STRIDE * TIERS));
  endfunction

  // Tier block: word 0 of tier 0 is PLAN_TIERS, and its DM0 word is reserved.
  // The largest delays are read in the register block.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] tier_word(plan_t plan, tier_offset_t offset);
    tier_t tier;
    tier = offset.tier;
    tier_word = '0;
    unique case (offset.word)
      TIER_WORD_W'(TIER_NDM): tier_word = (tier == '0) ? 32'(plan.tiers) : 32'(plan.tier[tier].ndm);
      TIER_WORD_W'(TIER_DM0): tier_word = (tier == '0) ? 32'h0 : 32'(plan.tier[tier].dm0);
      TIER_WORD_W'(TIER_REGION): tier_word = 32'(plan.tier[tier].region);
      default: ;
    endcase
  endfunction

  function automatic plan_t tier_update(plan_t plan, tier_offset_t offset, logic [31:0] value);
    tier_t tier;
    tier = offset.tier;
    tier_update = plan;
    unique case (offset.word)
      TIER_WORD_W'(TIER_NDM): begin
        if (tier == '0) begin
          tier_update.tiers = value[TIERS_W-1:0];
        end else begin
          tier_update.tier[tier].ndm = value[NDM_W-1:0];
        end
      end
      TIER_WORD_W'(TIER_DM0): begin
        if (tier != '0) begin
          tier_update.tier[tier].dm0 = value[DM0_W-1:0];
        end
      end
      TIER_WORD_W'(TIER_REGION): tier_update.tier[tier].region = value[TIER_REGION_W-1:0];
      default: ;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] fe_word(fe_cfg_t fe, addr_t addr);
    fe_word = '0;
    unique case (addr)
      REG_FE_GAP: fe_word = {20'h0, fe.resync_run, 4'h0, fe.gap_fill_max};
      REG_FE_PERIOD: fe_word = {8'h00, fe.period};
      REG_FE_TIMEOUT: fe_word = {8'h00, fe.timeout};
      REG_FE_DST_IP: fe_word = fe.dst_ip;
      REG_FE_DST_PORT: fe_word = {16'h0, fe.dst_port};
      default: ;
    endcase
  endfunction

  function automatic fe_cfg_t fe_update(fe_cfg_t fe, addr_t addr, logic [31:0] value);
    fe_update = fe;
    unique case (addr)
      REG_FE_GAP: begin
        fe_update.gap_fill_max = value[3:0];
        fe_update.resync_run   = value[11:8];
      end
      REG_FE_PERIOD: fe_update.period = value[23:0];
      REG_FE_TIMEOUT: fe_update.timeout = value[23:0];
      REG_FE_DST_IP: fe_update.dst_ip = value;
      REG_FE_DST_PORT: fe_update.dst_port = value[15:0];
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  plan_t                     plan_r;
  plan_t                     plan_nxt;
  logic    [      NCHAN-1:0] mask_r;
  logic    [      NCHAN-1:0] mask_nxt;
  fe_cfg_t                   fe_r;
  fe_cfg_t                   fe_nxt;
  logic    [NCHAN_LIMIT-1:0] mask_pad;
  logic                      wr_plan;
  logic                      wr_mask;
  logic                      wr_fe;
  logic                      wr_tier;
  logic                      rd_tier;
  logic    [           31:0] tier_value;

  assign wr_plan = i_wr_en && (i_wr_addr >= REG_PLAN_NDM) && (i_wr_addr <= REG_PLAN_STORM);
  assign wr_mask = i_wr_en && (i_wr_addr >= REG_MASK_BASE) && (i_wr_addr < REG_FE_GAP);
  assign wr_fe = i_wr_en && (i_wr_addr >= REG_FE_GAP) && (i_wr_addr <= REG_FE_DST_PORT);

  assign wr_tier = i_wr_en && in_tier_block(i_wr_addr);
  assign rd_tier = in_tier_block(i_rd_addr);
  assign tier_value = (tier_word(
      plan_r, i_wr_addr[TIER_OFFSET_W-1:0]
  ) & ~i_wr_bits) | (i_wr_data & i_wr_bits);

  always_comb begin
    plan_nxt = plan_r;
    mask_nxt = mask_r;
    fe_nxt   = fe_r;

    if (wr_plan) begin
      plan_nxt = plan_update(plan_r, i_wr_addr,
                             (plan_word(plan_r, i_wr_addr) & ~i_wr_bits) | (i_wr_data & i_wr_bits));
    end
    if (wr_tier) begin
      plan_nxt = tier_update(plan_r, i_wr_addr[TIER_OFFSET_W-1:0], tier_value);
    end
    if (i_delay_en) begin
      plan_nxt.max_delay = i_delay;
      if (TIERS > 1) begin
        for (int unsigned k = 1; k < TIERS_LIMIT; k++) begin
          plan_nxt.tier[k].max_delay = i_tier_delay[k][DELAY_W-1:0];
          plan_nxt.tier[k].row_base  = i_row_base[k];
          plan_nxt.tier[k].word_base = i_word_base[k];
        end
      end
    end

    if (wr_mask) begin
      for (int unsigned chan = 0; chan < NCHAN; chan++) begin
        if ((32'(i_wr_addr[4:2]) == chan / WORD_BITS) && i_wr_bits[chan%WORD_BITS]) begin
          mask_nxt[chan] = i_wr_data[chan%WORD_BITS];
        end
      end
    end

    if (wr_fe) begin
      fe_nxt = fe_update(fe_r, i_wr_addr,
                         (fe_word(fe_r, i_wr_addr) & ~i_wr_bits) | (i_wr_data & i_wr_bits));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r <= PLAN_RESET;
      mask_r <= '0;
      fe_r   <= FE_RESET;
    end else begin
      plan_r <= plan_nxt;
      mask_r <= mask_nxt;
      fe_r   <= fe_nxt;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  // Tier 0 repeats the one-tier fields, and tiers beyond PLAN_TIERS read as
  // zero to the units. At TIERS = 1 the tier fields are constants.
  always_comb begin
    o_plan = plan_r;
    o_plan.tier[0].ndm = plan_r.ndm;
    o_plan.tier[0].dm0 = plan_r.dm0;
    o_plan.tier[0].max_delay = plan_r.max_delay;
    o_plan.tier[0].row_base = '0;
    o_plan.tier[0].word_base = '0;
    if (TIERS > 1) begin
      for (int unsigned k = 0; k < TIERS_LIMIT; k++) begin
        if ((k >= TIERS) || (k >= 32'(plan_r.tiers))) begin
          o_plan.tier[k] = '0;
        end
      end
    end else begin
      o_plan.tiers = TIERS_W'(1);
      o_plan.tier[0].region = TIER_REGION_W'(DEPTH);
      for (int unsigned k = 1; k < TIERS_LIMIT; k++) begin
        o_plan.tier[k] = '0;
      end
    end
  end

  assign o_mask = mask_r;

  // Out-of-range settings act as the nearest legal value
  always_comb begin
    o_fe_cfg = fe_r;
    if (fe_r.gap_fill_max > 4'(GAP_FILL_LIMIT)) begin
      o_fe_cfg.gap_fill_max = 4'(GAP_FILL_LIMIT);
    end
    if (fe_r.resync_run == '0) begin
      o_fe_cfg.resync_run = 4'd1;
    end
  end

  assign mask_pad = NCHAN_LIMIT'(mask_r);

  always_comb begin
    if ((i_rd_addr >= REG_PLAN_NDM) && (i_rd_addr <= REG_PLAN_STORM)) begin
      o_rd_word = plan_word(plan_r, i_rd_addr);
    end else if ((i_rd_addr >= REG_MASK_BASE) && (i_rd_addr < REG_FE_GAP)) begin
      o_rd_word = mask_pad[i_rd_addr[4:2]*WORD_BITS+:WORD_BITS];
    end else if (rd_tier) begin
      o_rd_word = tier_word(plan_r, i_rd_addr[TIER_OFFSET_W-1:0]);
    end else begin
      o_rd_word = fe_word(fe_r, i_rd_addr);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_one_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({wr_plan, wr_mask, wr_fe, wr_tier}));
  a_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fe_cfg.gap_fill_max <= 4'(GAP_FILL_LIMIT)) && (o_fe_cfg.resync_run != '0));
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> !$isunknown({i_wr_addr, i_wr_bits}));
  // verilog_format: on
`endif

endmodule
