// Register block of the four-beam build: per-beam counters, IRQ_BEAM, BEAM_SEL, STATUS and plan limits.
module tb_regs_beams
  import igz_pkg::*;
(
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned BEAMS = 4;
  localparam int unsigned NCHAN = 32;
  localparam int unsigned NDM_MAX = TEST4_NDM;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] DECERR = 2'b11;

  // Offsets and fields as the interface specification gives them
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_BEAM = 12'h01C;
  localparam logic [11:0] A_BEAM_SEL = 12'h020;
  localparam logic [11:0] A_NDM = 12'h040;
  localparam logic [11:0] A_DM0 = 12'h044;
  localparam logic [11:0] A_DECIM = 12'h048;
  localparam logic [11:0] A_NORM = 12'h04C;
  localparam logic [11:0] A_SK = 12'h054;
  localparam logic [11:0] A_SK_BOUNDS = 12'h058;
  localparam logic [11:0] A_SNR = 12'h060;
  localparam logic [11:0] A_CLUS = 12'h068;
  localparam logic [11:0] A_SPAN = 12'h06C;
  localparam logic [11:0] A_STORM = 12'h070;
  localparam logic [11:0] A_MAX_DELAY = 12'h018;
  localparam logic [11:0] A_DEAD = 12'h0C0;
  localparam logic [11:0] A_SKFLAG = 12'h0E0;
  localparam logic [11:0] A_CNT = 12'h100;
  localparam logic [11:0] A_BEAM_CNT = 12'h200;
  localparam logic [11:0] A_COEF = 12'h400;

  // Per-beam counter index of each fe_ev_t field (in declaration order) and
  // clus_ev_t field, and the global counter that adds them
  localparam int NFE = 9;
  localparam int FE_BEAM_INDEX[NFE] = '{0, 1, 2, 3, 4, 5, 6, 7, 8};
  localparam int FE_GLOBAL_INDEX[NFE] = '{0, 1, 2, 3, 4, 5, 6, 7, 26};
  localparam int NCL = 8;
  localparam int CL_BEAM_INDEX[NCL] = '{16, 17, 18, 19, 20, 21, 22, 23};
  localparam int CL_GLOBAL_INDEX[NCL] = '{36, 37, 38, 39, 40, 41, 42, 43};
  localparam int C_PKT_BEAM = 19;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                            rst_n;
  logic                            awvalid;
  logic                            awready;
  logic     [     11:0]            awaddr;
  logic     [      2:0]            awprot;
  logic                            wvalid;
  logic                            wready;
  logic     [     31:0]            wdata;
  logic     [      3:0]            wstrb;
  logic                            bvalid;
  logic                            bready;
  logic     [      1:0]            bresp;
  logic                            arvalid;
  logic                            arready;
  logic     [     11:0]            araddr;
  logic     [      2:0]            arprot;
  logic                            rvalid;
  logic                            rready;
  logic     [     31:0]            rdata;
  logic     [      1:0]            rresp;
  logic                            irq;
  plan_t                           plan;
  logic     [NCHAN-1:0]            mask;
  fe_cfg_t                         fe_cfg;
  logic                            plan_pending;
  logic                            plan_active;
  logic                            plan_taken;
  logic                            plan_done;
  coef_t                           coef_rd_data;
  fe_ev_t   [BEAMS-1:0]            fe_ev;
  pkt_ev_t                         pkt_ev;
  clus_ev_t [BEAMS-1:0]            clus_ev;
  logic     [BEAMS-1:0][NCHAN-1:0] dead;
  logic     [BEAMS-1:0][NCHAN-1:0] sk_flags;
  logic     [BEAMS-1:0]            storm;
  logic     [BEAMS-1:0]            blank;

  igz_regs #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_awprot (awprot),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .i_axil_arprot (arprot),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_irq         (irq),
      .o_plan        (plan),
      .o_mask        (mask),
      .o_fe_cfg      (fe_cfg),
      .o_plan_pending(plan_pending),
      .o_plan_active (plan_active),
      .i_plan_taken  (plan_taken),
      .i_plan_done   (plan_done),
      .i_coef_rd_en  (1'b0),
      .i_coef_rd_addr('0),
      .o_coef_rd_data(coef_rd_data),
      .i_fe_ev       (fe_ev),
      .i_pkt_ev      (pkt_ev),
      .i_norm_ev     ('0),
      .i_rfi_ev      ('0),
      .i_dd_ev       ('0),
      .i_snr_ev      ('0),
      .i_clus_ev     (clus_ev),
      .i_dead        (dead),
      .i_sk_flags    (sk_flags),
      .i_storm       (storm),
      .i_blank       (blank)
  );

  igz_tb_axil_master u_axil (
      .i_clk    (i_clk),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_awprot (awprot),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .o_arprot (arprot),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  // ==========================================================================
  // CHECKING AND ACCESS
  // ==========================================================================
  int    errors = 0;
  string test_name = "";

  assign o_errors = errors;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: [BEAMS=4] %s: %s (cycle %0d)", test_name, msg, u_axil.cycle);
  endfunction

  function automatic void check32(string what, logic [31:0] got, logic [31:0] exp);
    if (got !== exp) fail($sformatf("%s: got 0x%08x, expected 0x%08x", what, got, exp));
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(negedge i_clk);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [1:0] exp_resp = OKAY, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    u_axil.write_skew(addr, data, strb, 0, resp);
    if (resp !== exp_resp) begin
      fail($sformatf("write 0x%03x: response %0d, expected %0d", addr, resp, exp_resp));
    end
  endtask

  task automatic rd_resp(input logic [11:0] addr, output logic [31:0] data,
                         input logic [1:0] exp_resp = OKAY);
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp !== exp_resp) begin
      fail($sformatf("read 0x%03x: response %0d, expected %0d", addr, resp, exp_resp));
    end
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd_resp(addr, data);
    check32($sformatf("read 0x%03x %s", addr, what), data, exp);
  endtask

  function automatic logic [11:0] beam_cnt_addr(int beam, int index);
    return A_BEAM_CNT + 12'(128 * beam + 4 * index);
  endfunction

  // ==========================================================================
  // EVENT MODEL
  // ==========================================================================
  longint beam_count[BEAMS][32];
  longint global_count[64];

  function automatic void model_clear();
    foreach (beam_count[b, i]) beam_count[b][i] = 0;
    foreach (global_count[i]) global_count[i] = 0;
  endfunction

  // One cycle of events, driven at a falling edge and counted by the model
  task automatic drive_events(logic [BEAMS-1:0][NFE-1:0] fe_bits,
                              logic [BEAMS-1:0][NCL-1:0] cl_bits, logic pkt_beam);
    for (int b = 0; b < BEAMS; b++) begin
      fe_ev[b] = fe_ev_t'(fe_bits[b]);
      clus_ev[b] = '0;
      {clus_ev[b].cluster, clus_ev[b].trigger, clus_ev[b].record, clus_ev[b].truncated,
       clus_ev[b].queue_drop, clus_ev[b].fifo_drop, clus_ev[b].storm,
       clus_ev[b].storm_hit} = cl_bits[b];
      for (int f = 0; f < NFE; f++) begin
        if (fe_bits[b][NFE-1-f]) begin
          beam_count[b][FE_BEAM_INDEX[f]]++;
          global_count[FE_GLOBAL_INDEX[f]]++;
        end
      end
      for (int f = 0; f < NCL; f++) begin
        if (cl_bits[b][NCL-1-f]) begin
          beam_count[b][CL_BEAM_INDEX[f]]++;
          global_count[CL_GLOBAL_INDEX[f]]++;
        end
      end
    end
    pkt_ev = '0;
    pkt_ev.beam_id = pkt_beam;
    if (pkt_beam) global_count[C_PKT_BEAM]++;
    tick();
    fe_ev   = '0;
    clus_ev = '0;
    pkt_ev  = '0;
  endtask

  task automatic check_all_counters(string what);
    logic [31:0] value;
    for (int b = 0; b < BEAMS; b++) begin
      for (int i = 0; i < 32; i++) begin
        rd_resp(beam_cnt_addr(b, i), value);
        check32($sformatf("%s beam %0d counter %0d", what, b, i), value, 32'(beam_count[b][i]));
      end
    end
    foreach (FE_GLOBAL_INDEX[f]) begin
      rd_resp(A_CNT + 12'(4 * FE_GLOBAL_INDEX[f]), value);
      check32($sformatf("%s CNT[%0d]", what, FE_GLOBAL_INDEX[f]), value,
              32'(global_count[FE_GLOBAL_INDEX[f]]));
    end
    foreach (CL_GLOBAL_INDEX[f]) begin
      rd_resp(A_CNT + 12'(4 * CL_GLOBAL_INDEX[f]), value);
      check32($sformatf("%s CNT[%0d]", what, CL_GLOBAL_INDEX[f]), value,
              32'(global_count[CL_GLOBAL_INDEX[f]]));
    end
    rd_resp(A_CNT + 12'(4 * C_PKT_BEAM), value);
    check32($sformatf("%s CNT[%0d]", what, C_PKT_BEAM), value, 32'(global_count[C_PKT_BEAM]));
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_reset_and_map();
    logic [31:0] value;
    test_name = "reset values and map";
    rd_check(A_BUILD, 32'h0080_3020, "BUILD");
    rd_check(A_IRQ_BEAM, 32'h0, "IRQ_BEAM");
    rd_check(A_BEAM_SEL, 32'h0, "BEAM_SEL");
    rd_check(A_STATUS, 32'h0, "STATUS");
    model_clear();
    check_all_counters("after reset");

    // Writes to read-only words are taken and ignored
    wr(A_IRQ_BEAM, 32'hFFFF_FFFF);
    wr(beam_cnt_addr(2, 5), 32'h1234_5678);
    rd_check(A_IRQ_BEAM, 32'h0, "IRQ_BEAM after a write");
    rd_check(beam_cnt_addr(2, 5), 32'h0, "counter after a write");

    // The words around the new ones still answer DECERR
    for (int index = 0; index < 3; index++) begin
      logic [11:0] hole;
      hole = (index == 0) ? 12'h024 : (index == 1) ? 12'h03C : 12'h800;
      rd_resp(hole, value, DECERR);
      wr(hole, 32'hFFFF_FFFF, DECERR);
    end
  endtask

  task automatic test_counters();
    logic   [31:0] value;
    logic   [31:0] value_before;
    logic   [ 1:0] resp;
    longint        start;
    test_name = "per-beam counters";
    wr(A_CTRL, 32'h2);
    model_clear();

    // Dense random events, often in several beams in one cycle
    for (int cycle = 0; cycle < 3000; cycle++) begin
      logic [BEAMS-1:0][NFE-1:0] fe_bits;
      logic [BEAMS-1:0][NCL-1:0] cl_bits;
      for (int b = 0; b < BEAMS; b++) begin
        for (int f = 0; f < NFE; f++) fe_bits[b][f] = ($urandom_range(3) == 0);
        for (int f = 0; f < NCL; f++) cl_bits[b][f] = ($urandom_range(3) == 0);
      end
      drive_events(fe_bits, cl_bits, $urandom_range(2) == 0);
    end
    check_all_counters("after traffic");

    // Every beam in one cycle adds four to the global counter
    test_name = "four beams in one cycle";
    drive_events({BEAMS{9'h100}}, {BEAMS{8'h80}}, 1'b0);
    check_all_counters("after a four-beam event");

    // A read returns the value from before an increment in its sampling cycle
    test_name = "per-beam counter read meets increment";
    value_before = 32'(beam_count[3][CL_BEAM_INDEX[2]]);
    start = u_axil.cycle;
    fork
      u_axil.read(beam_cnt_addr(3, CL_BEAM_INDEX[2]), value, resp);
      begin
        while (u_axil.cycle < start + 1) tick();
        drive_events('0, {8'h20, 24'h0}, 1'b0);
      end
    join
    check32("read meeting its increment", value, value_before);
    rd_check(beam_cnt_addr(3, CL_BEAM_INDEX[2]), value_before + 1, "after the increment");

    // CNT_CLEAR clears every beam, and an increment in its effect cycle stays
    test_name = "per-beam counter clear meets increment";
    start = u_axil.cycle;
    fork
      u_axil.write(A_CTRL, 32'h2, resp);
      begin
        while (u_axil.cycle < start + 1) tick();
        model_clear();
        drive_events({9'h0, 9'h0, 9'h100, 9'h100}, '0, 1'b0);
      end
    join
    check_all_counters("after clear meeting increments");
    wr(A_CTRL, 32'h2);
    model_clear();
    check_all_counters("after clear");
  endtask

  task automatic test_irq_beam();
    logic [31:0] value;
    test_name = "IRQ_BEAM";
    wr(A_IRQ_STATUS, 32'h7F);
    for (int source = 0; source < 5; source++) begin
      for (int step = 0; step < 3; step++) begin
        logic [BEAMS-1:0] beams;
        int lowest;
        beams  = (step == 0) ? 4'b0100 : (step == 1) ? 4'b1010 : 4'b1000;
        lowest = (step == 0) ? 2 : (step == 1) ? 1 : 3;
        for (int b = 0; b < BEAMS; b++) begin
          fe_ev[b]   = '0;
          clus_ev[b] = '0;
          if (beams[b]) begin
            unique case (source)
              0: clus_ev[b].storm_start = 1'b1;
              1: clus_ev[b].storm_end = 1'b1;
              2:
              if (b % 2 == 0) clus_ev[b].queue_drop = 1'b1;
              else clus_ev[b].fifo_drop = 1'b1;
              3: fe_ev[b].resync = 1'b1;
              default: clus_ev[b].cand_avail = 1'b1;
            endcase
          end
        end
        tick();
        fe_ev   = '0;
        clus_ev = '0;
        rd_resp(A_IRQ_BEAM, value);
        check32($sformatf("source %0d step %0d field", source, step), (value >> (2 * source)) & 3,
                32'(lowest));
        rd_resp(A_IRQ_STATUS, value);
        check32($sformatf("source %0d IRQ_STATUS", source), value & 32'h7C, 32'(1) << (source + 2));
        wr(A_IRQ_STATUS, 32'h7F);
      end
    end
    // Resync events reached the per-beam and global counters too
    model_clear();
    wr(A_CTRL, 32'h2);
  endtask

  task automatic test_beam_sel_status();
    logic [31:0] value;
    test_name = "BEAM_SEL";
    for (int b = 0; b < BEAMS; b++) begin
      dead[b] = NCHAN'(32'h0101_0101 * (b + 1) + 32'h8000_0000 * (b % 2));
      sk_flags[b] = NCHAN'(32'hF00F_0000 >> (4 * b));
    end
    for (int b = 0; b < BEAMS; b++) begin
      wr(A_BEAM_SEL, 32'(b));
      rd_check(A_BEAM_SEL, 32'(b), "read back");
      rd_check(A_DEAD, 32'(dead[b]), $sformatf("DEAD of beam %0d", b));
      rd_check(A_SKFLAG, 32'(sk_flags[b]), $sformatf("SKFLAG of beam %0d", b));
      rd_check(A_DEAD + 12'h4, 32'h0, "DEAD word beyond NCHAN");
    end
    wr(A_BEAM_SEL, 32'h1, OKAY, 4'h0);
    rd_check(A_BEAM_SEL, 32'h3, "write without strobes");
    wr(A_BEAM_SEL, 32'hFFFF_FFF1);
    rd_check(A_BEAM_SEL, 32'h1, "only bits 1:0 kept");
    rd_check(A_DEAD, 32'(dead[1]), "DEAD of beam 1");

    test_name = "STATUS per beam";
    for (int pattern = 0; pattern < 16; pattern++) begin
      storm = 4'(pattern);
      blank = 4'(15 - pattern);
      rd_resp(A_STATUS, value);
      check32("STATUS storm and blank bits", value & 32'h00FF_0600,
              (32'(pattern) << 16) | (32'(15 - pattern) << 20) | (32'(pattern != 0) << 9) |
              (32'(pattern != 15) << 10));
    end
    storm = '0;
    blank = '0;
  endtask

  // ==========================================================================
  // PLAN LIMITS
  // ==========================================================================
  task automatic write_plan(int dm0, int ndm);
    wr(A_NDM, 32'(ndm));
    wr(A_DM0, 32'(dm0));
    wr(A_DECIM, 32'd1);
    wr(A_NORM, 32'h3000_0006);
    wr(A_SK, 32'h0000_0008);
    wr(A_SK_BOUNDS, 32'hFFFF_0000);
    wr(A_CLUS, 32'h0004_0008);
    wr(A_SPAN, 32'd256);
    wr(A_STORM, 32'h0004_0040);
    wr(A_SNR, 32'h0604_0800);
  endtask

  task automatic apply_expect(logic [3:0] cause, string what);
    logic [31:0] status;
    int tries;
    test_name = what;
    wr(A_CTRL, 32'h1);
    tries = 0;
    do begin
      rd_resp(A_STATUS, status);
      tries++;
      if (plan_pending) begin
        tick(3);
        plan_taken = 1'b1;
        tick();
        plan_taken = 1'b0;
        tick(5);
        plan_done = 1'b1;
        tick();
        plan_done = 1'b0;
      end
    end while (status[0] && tries < 2000);
    if (status[0]) fail("plan never left BUSY");
    check32("STATUS plan error and cause", status & 32'hF4,
            (cause == 0) ? 32'h0 : (32'h4 | (32'(cause) << 4)));
  endtask

  // Coefficient whose largest delay over DM0 0 and NDM 16 is exactly delay
  function automatic logic [23:0] coef_for(int delay);
    longint coef;
    coef = (longint'(delay) << 16) / 15;
    while (((coef * 15 + 32768) >> 16) < delay) coef++;
    while (((coef * 15 + 32768) >> 16) > delay) coef--;
    return 24'(coef);
  endfunction

  task automatic test_plan_limits();
    int limit;
    limit = 2048 / BEAMS - 8;
    for (int chan = 0; chan < NCHAN; chan++) wr(A_COEF + 12'(4 * chan), 32'h0);

    write_plan(0, NDM_MAX / BEAMS);
    apply_expect(4'd0, "NDM at the beam's limit");
    write_plan(0, NDM_MAX / BEAMS + 16);
    apply_expect(4'd3, "NDM over the beam's limit");
    write_plan(0, NDM_MAX);
    apply_expect(4'd3, "NDM at the build's total");
    write_plan(0, 24);
    apply_expect(4'd3, "NDM not a multiple of 16");

    write_plan(0, 16);
    wr(A_COEF + 12'(4 * 7), 32'(coef_for(limit)));
    apply_expect(4'd0, "largest delay at the beam's limit");
    rd_check(A_MAX_DELAY, 32'(limit), "MAX_DELAY at the limit");
    wr(A_COEF + 12'(4 * 7), 32'(coef_for(limit + 1)));
    apply_expect(4'd1, "largest delay one over the beam's limit");
    rd_check(A_MAX_DELAY, 32'(limit + 1), "MAX_DELAY over the limit");
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int seed;
    o_done = 1'b0;
    rst_n = 1'b0;
    plan_taken = 1'b0;
    plan_done = 1'b0;
    fe_ev = '0;
    pkt_ev = '0;
    clus_ev = '0;
    dead = '0;
    sk_flags = '0;
    storm = '0;
    blank = '0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 1013 + 4));
    wait (i_start);
    @(negedge i_clk);
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    tick();

    $display("tb_regs: BEAMS=4 reset_and_map");
    test_reset_and_map();
    $display("tb_regs: BEAMS=4 counters");
    test_counters();
    $display("tb_regs: BEAMS=4 irq_beam");
    test_irq_beam();
    $display("tb_regs: BEAMS=4 beam_sel_status");
    test_beam_sel_status();
    $display("tb_regs: BEAMS=4 plan_limits");
    test_plan_limits();
    $display("tb_regs: BEAMS=4 finished with %0d errors", errors);
    o_done = 1'b1;
  end

endmodule
