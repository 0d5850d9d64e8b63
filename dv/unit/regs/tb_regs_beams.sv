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
  localparam int unsigned TIERS = 1;
  localparam int unsigned NCHAN = 32;
  localparam int unsigned NDM_MAX = TEST4_NDM;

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
  // EVENT AND STATUS INPUTS
  // ==========================================================================
  fe_ev_t   [BEAMS-1:0]            fe_ev;
  clus_ev_t [BEAMS-1:0]            clus_ev;
  logic     [BEAMS-1:0][NCHAN-1:0] dead;
  logic     [BEAMS-1:0][NCHAN-1:0] sk_flags;

  `include "regs_bench.svh"

  // The COEF port and the events of norm, rfi, dd and snr stay idle
  assign coef_rd_en   = 1'b0;
  assign coef_rd_addr = '0;
  assign norm_ev      = '0;
  assign rfi_ev       = '0;
  assign dd_ev        = '0;
  assign snr_ev       = '0;

  // ==========================================================================
  // ACCESS
  // ==========================================================================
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

    // The words around the new ones and the tier block still answer DECERR
    for (int index = 0; index < 5; index++) begin
      logic [11:0] hole;
      hole = (index == 0) ? 12'h024 : (index == 1) ? 12'h03C : (index == 2) ? 12'h800 :
          (index == 3) ? 12'h808 : 12'h83C;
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
    for (int word = 0; word < NPLAN_WORDS; word++) wr(PLAN_ADDR[word], PLAN_DATA[word]);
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
