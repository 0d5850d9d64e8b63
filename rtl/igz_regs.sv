// Register block: shadow plan, COEF RAM, front-end settings, counters and interrupt.
module igz_regs
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = 256,
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned NDM_MAX = 1024,
    parameter int unsigned TIERS   = 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // AXI4-LITE
    input  logic                                  i_axil_awvalid,
    output logic                                  o_axil_awready,
    input  addr_t                                 i_axil_awaddr,
    input  logic     [            2:0]            i_axil_awprot,
    input  logic                                  i_axil_wvalid,
    output logic                                  o_axil_wready,
    input  logic     [           31:0]            i_axil_wdata,
    input  logic     [            3:0]            i_axil_wstrb,
    output logic                                  o_axil_bvalid,
    input  logic                                  i_axil_bready,
    output logic     [            1:0]            o_axil_bresp,
    input  logic                                  i_axil_arvalid,
    output logic                                  o_axil_arready,
    input  addr_t                                 i_axil_araddr,
    input  logic     [            2:0]            i_axil_arprot,
    output logic                                  o_axil_rvalid,
    input  logic                                  i_axil_rready,
    output logic     [           31:0]            o_axil_rdata,
    output logic     [            1:0]            o_axil_rresp,
    output logic                                  o_irq,
    // PLAN
    output plan_t                                 o_plan,
    output logic     [      NCHAN-1:0]            o_mask,
    output fe_cfg_t                               o_fe_cfg,
    output logic                                  o_plan_pending,
    output logic                                  o_plan_active,
    input  logic                                  i_plan_taken,
    input  logic                                  i_plan_done,
    // COEF READ PORT
    input  logic                                  i_coef_rd_en,
    input  chan_t                                 i_coef_rd_addr,
    output coef_t                                 o_coef_rd_data,
    // EVENTS AND STATUS
    /* verilator lint_off UNUSEDSIGNAL */
    input  fe_ev_t   [      BEAMS-1:0]            i_fe_ev,         // slot_drop only at BEAMS > 1
    input  pkt_ev_t                               i_pkt_ev,
    input  norm_ev_t                              i_norm_ev,
    input  rfi_ev_t                               i_rfi_ev,
    input  dd_ev_t                                i_dd_ev,
    input  snr_ev_t                               i_snr_ev,
    input  clus_ev_t [      BEAMS-1:0]            i_clus_ev,
    input  logic     [      BEAMS-1:0][NCHAN-1:0] i_dead,
    input  logic     [      BEAMS-1:0][NCHAN-1:0] i_sk_flags,
    input  logic     [      BEAMS-1:0]            i_storm,
    input  logic     [BEAMS*TIERS-1:0]            i_blank
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RAM_ADDR_W = (NCHAN > 1) ? $clog2(NCHAN) : 1;
  localparam int unsigned BEAM_SEL_W = (BEAMS > 1) ? $clog2(BEAMS) : 1;
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned DELAY_FULL_W = COEF_W + DM0_W + 1 - COEF_FRAC;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;


  typedef enum logic [3:0] {
    REGION_NONE,
    REGION_CSR,
    REGION_PLAN,
    REGION_MASK,
    REGION_FE,
    REGION_DEAD,
    REGION_SKFLAG,
    REGION_CNT,
    REGION_BEAM_CNT,
    REGION_COEF,
    REGION_TIER
  } region_e;

  typedef enum logic [1:0] {
    READ_LOCAL,
    READ_CNT,
    READ_BEAM_CNT,
    READ_COEF
  } read_kind_e;

  // ==========================================================================
  // ADDRESS DECODE
  // ==========================================================================
  function automatic region_e decode(addr_t addr);
    if (addr <= REG_MAX_DELAY) begin
      decode = REGION_CSR;
    end else if ((BEAMS > 1) && ((addr == REG_IRQ_BEAM) || (addr == REG_BEAM_SEL))) begin
      decode = REGION_CSR;
    end else if ((addr >= REG_PLAN_NDM) && (addr <= REG_PLAN_STORM)) begin
      decode = REGION_PLAN;
    end else if ((addr >= REG_MASK_BASE) && (addr < REG_FE_GAP)) begin
      decode = REGION_MASK;
    end else if ((addr >= REG_FE_GAP) && (addr <= REG_FE_DST_PORT)) begin
      decode = REGION_FE;
    end else if ((addr >= REG_DEAD_BASE) && (addr < REG_SKFLAG_BASE)) begin
      decode = REGION_DEAD;
    end else if ((addr >= REG_SKFLAG_BASE) && (addr < REG_CNT_BASE)) begin
      decode = REGION_SKFLAG;
    end else if ((addr >= REG_CNT_BASE) && (addr < REG_CNT_BASE + addr_t'(4 * NCNT))) begin
      decode = REGION_CNT;
    end else if ((BEAMS > 1) && (addr >= REG_BEAM_CNT_BASE) &&
                 (addr < REG_BEAM_CNT_BASE + addr_t'(BEAM_CNT_STRIDE * BEAMS))) begin
      decode = REGION_BEAM_CNT;
    end else if ((addr >= REG_COEF_BASE) && (addr < REG_COEF_BASE + addr_t'(4 * NCHAN_LIMIT))) begin
      decode = REGION_COEF;
    end else if ((TIERS > 1) && (addr >= REG_TIER_BASE) &&
                 (addr < REG_TIER_BASE + addr_t'(TIER_STRIDE * TIERS))) begin
      decode = REGION_TIER;
    end else begin
      decode = REGION_NONE;
    end
  endfunction

  // Read-only words of the tier block: the largest delays and tier 0's DM0 word
  function automatic logic tier_read_only(tier_offset_t offset);
    tier_read_only = (offset.word == TIER_WORD_W'(TIER_MAX_DELAY)) ||
        ((offset.tier == '0) && (offset.word == TIER_WORD_W'(TIER_DM0)));
  endfunction

  // COEF word of a channel this build has
  function automatic logic coef_in_build(chan_t chan);
    coef_in_build = (32'(chan) < NCHAN);
  endfunction

  // ==========================================================================
  // AXI4-LITE FRONT END
  // ==========================================================================
  logic         wr_req;
  addr_t        wr_addr_raw;
  logic  [31:0] wr_data;
  logic  [ 3:0] wr_strb;
  logic         wr_ack;
  logic  [ 1:0] wr_resp;
  logic         rd_start;
  addr_t        rd_addr_raw;
  addr_t        rd_addr;
  logic         rd_done;
  logic  [31:0] rd_data;
  logic  [ 1:0] rd_resp;

  igz_regs_axil u_axil (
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
      .o_wr_req      (wr_req),
      .o_wr_addr     (wr_addr_raw),
      .o_wr_data     (wr_data),
      .o_wr_strb     (wr_strb),
      .i_wr_ack      (wr_ack),
      .i_wr_resp     (wr_resp),
      .o_rd_start    (rd_start),
      .o_rd_addr     (rd_addr_raw),
      .i_rd_done     (rd_done),
      .i_rd_data     (rd_data),
      .i_rd_resp     (rd_resp)
  );

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic    [       NIRQ-1:0] irq_status_r;
  logic    [       NIRQ-1:0] irq_status_nxt;
  logic    [       NIRQ-1:0] irq_enable_r;
  logic    [       NIRQ-1:0] irq_enable_nxt;
  logic    [       NIRQ-1:0] irq_set;
  logic    [       NIRQ-1:0] irq_clear;
  logic                      irq_r;
  logic                      busy_r;
  logic                      status_pending_r;
  logic                      plan_pending_r;
  logic                      plan_err_r;
  cause_e                    cause_r;
  logic                      active_r;
  logic                      epoch_r;
  logic    [DELAY_SAT_W-1:0] max_delay_r;

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  addr_t                     wr_addr;
  region_e                   wr_region;
  logic    [           31:0] wr_bits;  // byte strobes widened to bits
  logic                      wr_ctrl;
  logic                      wr_apply;
  logic                      wr_cnt_clear;
  logic                      wr_tier_rw;
  logic                      wr_refused;
  logic                      wr_coef;
  logic                      wr_effect;
  logic                      coef_wr_grant;

  // The two low address bits are ignored, as for every word-wide register
  logic                      unused_addr_low;
  assign unused_addr_low = ^{wr_addr_raw[1:0], rd_addr_raw[1:0]};

  assign wr_addr = {wr_addr_raw[ADDR_W-1:2], 2'b00};
  assign rd_addr = {rd_addr_raw[ADDR_W-1:2], 2'b00};
  assign wr_region = decode(wr_addr);
  assign wr_bits = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign wr_ctrl = (wr_addr == REG_CTRL);
  assign wr_apply = wr_ctrl && wr_strb[0] && wr_data[CTRL_APPLY];
  assign wr_cnt_clear = wr_ctrl && wr_strb[0] && wr_data[CTRL_CNT_CLEAR];

  // Every address of the plan ranges is refused while busy, COEF and MASK
  // words above NCHAN included, to keep the rule the same in every build.
  assign wr_tier_rw = (wr_region == REGION_TIER) && !tier_read_only(wr_addr[TIER_OFFSET_W-1:0]);
  assign wr_refused = busy_r && ((wr_region == REGION_PLAN) || (wr_region == REGION_MASK) ||
                                 (wr_region == REGION_COEF) || wr_tier_rw || wr_apply);
  assign wr_coef = (wr_region == REGION_COEF) && coef_in_build(wr_addr[9:2]) && !wr_refused;

  assign wr_ack = wr_req && (!wr_coef || coef_wr_grant);
  assign wr_effect = wr_ack && !wr_refused && (wr_region != REGION_NONE);

  always_comb begin
    if (wr_region == REGION_NONE) begin
      wr_resp = RESP_DECERR;
    end else if (wr_refused) begin
      wr_resp = RESP_SLVERR;
    end else begin
      wr_resp = RESP_OKAY;
    end
  end

  // ==========================================================================
  // PLAN VALIDATION
  // ==========================================================================
  logic                                       apply_take;
  logic                                       scan_req;
  logic   [  RAM_ADDR_W-1:0]                  scan_addr;
  logic                                       scan_grant;
  coef_t                                      ram_q_r;
  logic                                       valid_busy;
  logic                                       valid_done;
  cause_e                                     valid_cause;
  logic   [DELAY_FULL_W-1:0]                  valid_delay;
  logic   [ TIERS_LIMIT-1:0][DELAY_SAT_W-1:0] valid_tier_delay;
  logic   [ TIERS_LIMIT-1:0][      NDM_W-1:0] valid_row_base;
  word_t  [ TIERS_LIMIT-1:0]                  valid_word_base;
  logic                                       plan_refused;
  logic                                       plan_accepted;
  logic                                       plan_switched;

  assign apply_take = wr_effect && wr_apply;

  igz_regs_plan #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_plan (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (apply_take),
      .i_plan      (o_plan),
      .o_scan_req  (scan_req),
      .o_scan_addr (scan_addr),
      .i_scan_grant(scan_grant),
      .i_ram_q     (ram_q_r),
      .o_busy      (valid_busy),
      .o_done      (valid_done),
      .o_cause     (valid_cause),
      .o_delay     (valid_delay),
      .o_tier_delay(valid_tier_delay),
      .o_row_base  (valid_row_base),
      .o_word_base (valid_word_base)
  );

  assign plan_refused  = valid_done && (valid_cause != CAUSE_NONE);
  assign plan_accepted = valid_done && (valid_cause == CAUSE_NONE);
  assign plan_switched = i_plan_done && status_pending_r;

  // ==========================================================================
  // SHADOW PLAN, MASK AND FRONT-END SETTINGS
  // ==========================================================================
  logic [31:0] shadow_rd_word;

  igz_regs_shadow #(
      .NCHAN(NCHAN),
      .TIERS(TIERS)
  ) u_shadow (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_en     (wr_effect),
      .i_wr_addr   (wr_addr),
      .i_wr_data   (wr_data),
      .i_wr_bits   (wr_bits),
      .i_delay_en  (plan_accepted),
      .i_delay     (valid_delay[DELAY_W-1:0]),
      .i_tier_delay(valid_tier_delay),
      .i_row_base  (valid_row_base),
      .i_word_base (valid_word_base),
      .i_rd_addr   (rd_addr),
      .o_rd_word   (shadow_rd_word),
      .o_plan      (o_plan),
      .o_mask      (o_mask),
      .o_fe_cfg    (o_fe_cfg)
  );

  // ==========================================================================
  // PLAN STATUS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r           <= 1'b0;
      status_pending_r <= 1'b0;
      plan_pending_r   <= 1'b0;
      plan_err_r       <= 1'b0;
      cause_r          <= CAUSE_NONE;
      active_r         <= 1'b0;
      epoch_r          <= 1'b0;
      max_delay_r      <= '0;
    end else begin
      if (apply_take) begin
        busy_r     <= 1'b1;
        plan_err_r <= 1'b0;
        cause_r    <= CAUSE_NONE;
      end

      if (valid_done) begin
        max_delay_r <= (valid_delay > DELAY_FULL_W'(DELAY_SAT_MAX)) ? DELAY_SAT_MAX :
            valid_delay[DELAY_SAT_W-1:0];
      end
      if (plan_refused) begin
        busy_r     <= 1'b0;
        plan_err_r <= 1'b1;
        cause_r    <= valid_cause;
      end
      if (plan_accepted) begin
        status_pending_r <= 1'b1;
        plan_pending_r   <= 1'b1;
      end

      if (i_plan_taken) begin
        plan_pending_r <= 1'b0;
      end

      if (plan_switched) begin
        busy_r           <= 1'b0;
        status_pending_r <= 1'b0;
        plan_pending_r   <= 1'b0;
        active_r         <= 1'b1;
        epoch_r          <= !epoch_r;
      end
    end
  end

  assign o_plan_pending = plan_pending_r;
  assign o_plan_active  = active_r;

  // Largest delay of each tier, tier 0's being MAX_DELAY
  logic [TIERS_LIMIT-1:0][DELAY_SAT_W-1:0] tier_delay;

  if (TIERS > 1) begin : g_tier_delay
    logic [TIERS_LIMIT-1:1][DELAY_SAT_W-1:0] tier_delay_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tier_delay_r <= '0;
      end else if (valid_done) begin
        tier_delay_r <= valid_tier_delay[TIERS_LIMIT-1:1];
      end
    end

    assign tier_delay = {tier_delay_r, max_delay_r};
  end else begin : g_one_tier
    assign tier_delay = '0;
  end

  // ==========================================================================
  // COEF RAM
  // ==========================================================================
  // One port, granted in this order: the dedispersion plan load, validation,
  // an AXI read, an AXI write.
  logic                   coef_rd_req;
  logic                   coef_rd_grant;
  logic                   coef_rd_wait_r;
  logic                   ram_en;
  logic                   ram_we;
  logic  [RAM_ADDR_W-1:0] ram_addr;
  coef_t                  ram_wmask;
  coef_t                  ram_rdata;
  logic                   ram_read_q_r;
  logic                   rd_coef;

  assign scan_grant = scan_req && !i_coef_rd_en;
  assign coef_rd_grant = coef_rd_req && !i_coef_rd_en && !scan_req;
  assign coef_wr_grant = wr_req && wr_coef && !i_coef_rd_en && !scan_req && !coef_rd_req;

  always_comb begin
    ram_en = 1'b1;
    ram_we = 1'b0;
    if (i_coef_rd_en) begin
      ram_addr = RAM_ADDR_W'(i_coef_rd_addr);
    end else if (scan_req) begin
      ram_addr = scan_addr;
    end else if (coef_rd_req) begin
      ram_addr = RAM_ADDR_W'(rd_addr[9:2]);
    end else begin
      ram_addr = RAM_ADDR_W'(wr_addr[9:2]);
      ram_en   = coef_wr_grant;
      ram_we   = coef_wr_grant;
    end
  end

  assign ram_wmask = {{8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  igz_ram_1p #(
      .DEPTH(NCHAN),
      .WIDTH(COEF_W)
  ) u_coef_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(wr_data[COEF_W-1:0]),
      .i_wmask(ram_wmask),
      .o_rdata(ram_rdata)
  );

  // The macro output goes straight into this register, shared by every reader
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_read_q_r <= 1'b0;
    end else begin
      ram_read_q_r <= ram_en && !ram_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_read_q_r) begin
      ram_q_r <= ram_rdata;
    end
  end

  assign o_coef_rd_data = ram_q_r;

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  logic             cnt_rd_en;
  logic [CNT_W-1:0] cnt_rd_data;
  logic             beam_cnt_rd_en;
  logic [CNT_W-1:0] beam_cnt_rd_data;
  logic [ NIRQ-1:0] beam_irq_set;
  logic [      9:0] irq_beam;
  logic             cnt_clear;

  // A CTRL write never waits for the COEF port, so the clear is formed
  // without the port grant, which would put the COEF request on the path to
  // every counter.
  assign cnt_clear = wr_req && wr_cnt_clear && !wr_refused;

  igz_regs_events #(
      .BEAMS(BEAMS)
  ) u_events (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fe_ev           (i_fe_ev),
      .i_pkt_ev          (i_pkt_ev),
      .i_norm_ev         (i_norm_ev),
      .i_rfi_ev          (i_rfi_ev),
      .i_dd_ev           (i_dd_ev),
      .i_snr_ev          (i_snr_ev),
      .i_clus_ev         (i_clus_ev),
      .i_reg_refused     (wr_ack && wr_refused),
      .i_plan_applied    (plan_switched),
      .i_plan_refused    (plan_refused),
      .i_clear           (cnt_clear),
      .i_cnt_rd_en       (cnt_rd_en),
      .i_beam_cnt_rd_en  (beam_cnt_rd_en),
      .i_rd_addr         (rd_addr),
      .o_cnt_rd_data     (cnt_rd_data),
      .o_beam_cnt_rd_data(beam_cnt_rd_data),
      .o_irq_set         (beam_irq_set),
      .o_irq_beam        (irq_beam)
  );

  // ==========================================================================
  // INTERRUPT
  // ==========================================================================
  logic [NIRQ-1:0] irq_wr_bits;

  assign irq_wr_bits = wr_data[NIRQ-1:0] & wr_bits[NIRQ-1:0];

  always_comb begin
    irq_set = beam_irq_set;
    irq_set[IRQ_PLAN_APPLIED] = plan_switched;
    irq_set[IRQ_PLAN_ERROR] = plan_refused;

    irq_clear = '0;
    irq_enable_nxt = irq_enable_r;
    if (wr_effect && (wr_addr == REG_IRQ_STATUS)) begin
      irq_clear = irq_wr_bits;
    end
    if (wr_effect && (wr_addr == REG_IRQ_ENABLE)) begin
      irq_enable_nxt = (irq_enable_r & ~wr_bits[NIRQ-1:0]) | irq_wr_bits;
    end

    // An event meeting its clear wins
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // ==========================================================================
  // BEAM SELECT
  // ==========================================================================
  logic [BEAM_SEL_W-1:0] beam_sel;

  if (BEAMS > 1) begin : g_beam_sel
    logic [BEAM_SEL_W-1:0] beam_sel_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beam_sel_r <= '0;
      end else if (wr_effect && (wr_addr == REG_BEAM_SEL) && wr_strb[0]) begin
        beam_sel_r <= wr_data[BEAM_SEL_W-1:0];
      end
    end

    assign beam_sel = beam_sel_r;
  end else begin : g_one_beam
    assign beam_sel = '0;
  end

  // ==========================================================================
  // READ
  // ==========================================================================
  // Every register is sampled in the cycle after the AR handshake (rd_start)
  // and the response is formed one cycle later. A COEF read waits for the RAM
  // port and takes two cycles more.
  region_e                      rd_region;
  logic       [           31:0] rd_view;
  logic       [           31:0] rd_local_r;
  read_kind_e                   rd_kind_r;
  logic       [            1:0] rd_resp_r;
  logic                         rd_form_r;
  logic                         rd_coef_q1_r;
  logic                         rd_coef_q2_r;
  logic       [NCHAN_LIMIT-1:0] dead_pad;
  logic       [NCHAN_LIMIT-1:0] sk_pad;
  logic       [           31:0] status_word;

  assign rd_region = decode(rd_addr);
  assign rd_coef = (rd_region == REGION_COEF) && coef_in_build(rd_addr[9:2]);
  assign coef_rd_req = (rd_start && rd_coef) || coef_rd_wait_r;
  assign cnt_rd_en = rd_start && (rd_region == REGION_CNT);
  assign beam_cnt_rd_en = rd_start && (rd_region == REGION_BEAM_CNT);

  assign dead_pad = NCHAN_LIMIT'(i_dead[beam_sel]);
  assign sk_pad = NCHAN_LIMIT'(i_sk_flags[beam_sel]);

  always_comb begin
    status_word = '0;
    status_word[STATUS_BUSY] = busy_r;
    status_word[STATUS_PENDING] = status_pending_r;
    status_word[STATUS_PLAN_ERR] = plan_err_r;
    status_word[STATUS_ACTIVE] = active_r;
    status_word[STATUS_CAUSE_LSB+:4] = cause_r;
    status_word[STATUS_EPOCH] = epoch_r;
    status_word[STATUS_STORM] = |i_storm;
    status_word[STATUS_BLANK] = |i_blank;
    if (BEAMS > 1) begin
      status_word[STATUS_BEAM_STORM_LSB+:BEAMS] = i_storm;
      status_word[STATUS_BEAM_BLANK_LSB+:BEAMS] = i_blank[BEAMS-1:0];
    end
    if (TIERS > 1) begin
      status_word[STATUS_TIER_BLANK_LSB+:TIERS] = i_blank[TIERS-1:0];
    end
  end

  tier_offset_t rd_tier;

  assign rd_tier = rd_addr[TIER_OFFSET_W-1:0];

  always_comb begin
    rd_view = '0;
    unique case (rd_region)
      REGION_CSR: begin
        unique case (rd_addr)
          REG_ID: rd_view = ID_VALUE;
          REG_BUILD: begin
            rd_view = {16'(NDM_MAX), 16'(NCHAN)};
            rd_view[BUILD_BEAMS_LSB+:BEAM_W] = BEAM_W'(BEAMS - 1);
            rd_view[BUILD_TIERS_LSB+:TIER_W] = TIER_W'(TIERS - 1);
          end
          REG_STATUS: rd_view = status_word;
          REG_IRQ_STATUS: rd_view = 32'(irq_status_r);
          REG_IRQ_ENABLE: rd_view = 32'(irq_enable_r);
          REG_MAX_DELAY: rd_view = 32'(max_delay_r);
          REG_IRQ_BEAM: rd_view = 32'(irq_beam);
          REG_BEAM_SEL: rd_view = 32'(beam_sel);
          default: ;
        endcase
      end
      REGION_PLAN, REGION_MASK, REGION_FE: rd_view = shadow_rd_word;
      REGION_TIER: begin
        if (rd_tier.word == TIER_WORD_W'(TIER_MAX_DELAY)) begin
          rd_view = 32'(tier_delay[rd_tier.tier]);
        end else begin
          rd_view = shadow_rd_word;
        end
      end
      REGION_DEAD: rd_view = dead_pad[rd_addr[4:2]*WORD_BITS+:WORD_BITS];
      REGION_SKFLAG: rd_view = sk_pad[rd_addr[4:2]*WORD_BITS+:WORD_BITS];
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_form_r      <= 1'b0;
      coef_rd_wait_r <= 1'b0;
      rd_coef_q1_r   <= 1'b0;
      rd_coef_q2_r   <= 1'b0;
    end else begin
      rd_form_r      <= rd_start && !rd_coef;
      coef_rd_wait_r <= coef_rd_req && !coef_rd_grant;
      rd_coef_q1_r   <= coef_rd_grant;
      rd_coef_q2_r   <= rd_coef_q1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_start) begin
      rd_local_r <= rd_view;
      rd_resp_r  <= (rd_region == REGION_NONE) ? RESP_DECERR : RESP_OKAY;
      if (rd_region == REGION_CNT) begin
        rd_kind_r <= READ_CNT;
      end else if (rd_region == REGION_BEAM_CNT) begin
        rd_kind_r <= READ_BEAM_CNT;
      end else if (rd_coef) begin
        rd_kind_r <= READ_COEF;
      end else begin
        rd_kind_r <= READ_LOCAL;
      end
    end
  end

  assign rd_done = rd_form_r || rd_coef_q2_r;
  assign rd_resp = rd_resp_r;

  always_comb begin
    unique case (rd_kind_r)
      READ_CNT:      rd_data = cnt_rd_data;
      READ_BEAM_CNT: rd_data = beam_cnt_rd_data;
      READ_COEF:     rd_data = 32'(ram_q_r);
      default:       rd_data = rd_local_r;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_build :
    assert ((NCHAN % WORD_BITS == 0) && (NCHAN <= NCHAN_LIMIT) && (NDM_MAX <= NDM_LIMIT) &&
            (NDM_MAX % (DM_PER_GROUP * BEAMS) == 0) && ((BEAMS == 1) || (BEAMS == BEAMS_LIMIT)) &&
            ((TIERS == 1) || ((TIERS == TIERS_LIMIT) && (BEAMS == 1))))
    else
      $fatal(
          1,
          "igz_regs: unsupported build NCHAN=%0d NDM_MAX=%0d BEAMS=%0d TIERS=%0d",
          NCHAN,
          NDM_MAX,
          BEAMS,
          TIERS
      );
  end

  // verilog_format: off
  a_taken_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plan_taken |-> plan_pending_r)
  else $error("igz_regs: plan taken while none pending");
  a_done_after_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plan_done |-> status_pending_r && !plan_pending_r)
  else $error("igz_regs: plan done before taken or while none pending");
  a_pending_within_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plan_pending_r |-> status_pending_r);
  a_switch_within_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_pending_r |-> busy_r);
  a_validation_within_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_busy |-> busy_r);
  a_mask_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |=> !busy_r || $stable(o_mask));
  a_plan_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !plan_accepted |=> !busy_r || $stable(o_plan));
  a_plan_stable_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plan_pending_r |=> $stable(o_plan));
  a_coef_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_coef_rd_en |-> 32'(i_coef_rd_addr) < NCHAN)
  else $error("igz_regs: COEF read of channel %0d beyond NCHAN", i_coef_rd_addr);
  a_coef_port_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_coef_rd_en |=> ram_read_q_r);
  a_one_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({i_coef_rd_en, scan_grant, coef_rd_grant, coef_wr_grant}));
  a_refused_changes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_ack && wr_refused |=> $stable(o_mask) && !$rose(busy_r));
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == |(irq_status_r & irq_enable_r));
  // verilog_format: on
`endif

endmodule
