// Top-level testbench of the stream variant.
module tb_top
  import igz_pkg::*;
  import igz_tb_pkg::*;
#(
    parameter int unsigned NCHAN   = 32,
    parameter int unsigned NDM_MAX = 64
);

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 10;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int NO_ORD = 32'h7FFF_FFFF;
  localparam logic [31:0] FIRST_ACCESS_PORT = 32'h0000_5A5A;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic        check_en;

  logic        spec_tvalid;
  logic        spec_tready;
  logic [63:0] spec_tdata;
  logic        spec_tlast;
  logic [47:0] spec_tuser;

  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  logic        irq;
  logic        cand_tvalid;
  logic        cand_tready;
  logic [63:0] cand_tdata;
  logic        cand_tlast;
  logic        trig;

  initial begin
    clk      = 1'b0;
    rst_n    = 1'b0;
    check_en = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  igz_frb_stream #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX)
  ) u_dut (
      .i_clk         (clk),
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
      .i_spec_tvalid (spec_tvalid),
      .o_spec_tready (spec_tready),
      .i_spec_tdata  (spec_tdata),
      .i_spec_tlast  (spec_tlast),
      .i_spec_tuser  (spec_tuser),
      .o_cand_tvalid (cand_tvalid),
      .i_cand_tready (cand_tready),
      .o_cand_tdata  (cand_tdata),
      .o_cand_tlast  (cand_tlast),
      .o_trig        (trig)
  );

  // ==========================================================================
  // BUS-FUNCTIONAL MODELS AND CHECKERS
  // ==========================================================================
  igz_tb_spec_src u_src (
      .i_clk   (clk),
      .o_tvalid(spec_tvalid),
      .i_tready(spec_tready),
      .o_tdata (spec_tdata),
      .o_tlast (spec_tlast),
      .o_tuser (spec_tuser)
  );

  igz_tb_axil_master u_axil (
      .i_clk    (clk),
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

  igz_tb_cand_sink u_sink (
      .i_clk   (clk),
      .o_tready(cand_tready)
  );

  igz_tb_scoreboard u_sb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_spec_tvalid(spec_tvalid),
      .i_spec_tready(spec_tready),
      .i_spec_tlast (spec_tlast),
      .i_cand_tvalid(cand_tvalid),
      .i_cand_tready(cand_tready),
      .i_cand_tdata (cand_tdata),
      .i_cand_tlast (cand_tlast),
      .i_trig       (trig)
  );

  igz_tb_port_checks u_checks (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_check_en   (check_en),
      .i_spec_tvalid(spec_tvalid),
      .i_spec_tready(spec_tready),
      .i_cand_tvalid(cand_tvalid),
      .i_cand_tready(cand_tready),
      .i_cand_tdata (cand_tdata),
      .i_cand_tlast (cand_tlast),
      .i_awready    (awready),
      .i_wready     (wready),
      .i_arready    (arready),
      .i_bvalid     (bvalid),
      .i_bready     (bready),
      .i_bresp      (bresp),
      .i_rvalid     (rvalid),
      .i_rready     (rready),
      .i_rdata      (rdata),
      .i_rresp      (rresp),
      .i_irq        (irq),
      .i_trig       (trig)
  );

  // ==========================================================================
  // RUN STATE
  // ==========================================================================
  string       test_name;
  string       case_dir;
  int unsigned seed;
  int          errors = 0;
  longint      cycle;
  longint      cycle_limit = 200_000;
  longint      reset_at;  // cycle of a reset in mid-case, 0 for none
  int          reset_len;
  int          gap_pct;  // chance of extra idle cycles ahead of a beat
  int          gap_max;

  // Case contents
  meta_t       meta;
  reg_op_q_t   reg_ops;
  beat_q_t     beats;
  record_q_t   records;
  trigger_q_t  triggers;
  counter_q_t  counters;

  int          spectra_sent;
  int          program_ord;  // ordinal of the next register access not yet done


  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ==========================================================================
  // RESET
  // ==========================================================================
  // Reset changes on a falling edge, so the DUT sees it low at exactly
  // the given number of rising edges.
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n    = 1'b0;
    check_en = 1'b1;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Called in the cycle that follows reset: offer a write, a read and a
  // one-beat spectrum at once. The spectrum is short, so it is counted in
  // FE_SHORT and leaves the sequence state alone.
  task automatic first_cycle_access();
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    logic [31:0] id;
    fork
      u_axil.write(REG_FE_DST_PORT, FIRST_ACCESS_PORT, write_resp);
      u_axil.read(REG_ID, id, read_resp);
      u_src.send_beat({$urandom(), $urandom()}, 1'b1, 48'h0);
    join
    if (write_resp !== RESP_OKAY)
      fail($sformatf("first write after reset: response %0d", write_resp));
    if (read_resp !== RESP_OKAY || id !== ID_VALUE)
      fail($sformatf("first read after reset: ID 0x%08h, response %0d", id, read_resp));
    u_src.wait_cycles(2 * NCHAN);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask);
    logic [31:0] data;
    logic [ 1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp !== RESP_OKAY) fail($sformatf("read 0x%03h: response %0d", addr, resp));
    else if ((data & mask) !== (value & mask))
      fail($sformatf(
           "read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value, mask));
  endtask

  // Every register with a reset value, after first_cycle_access
  task automatic check_reset_values();
    expect_reg(REG_ID, ID_VALUE, '1);
    expect_reg(REG_BUILD, {16'(NDM_MAX), 16'(NCHAN)}, '1);
    expect_reg(REG_CTRL, 0, '1);
    expect_reg(REG_STATUS, 0, '1);
    expect_reg(REG_IRQ_STATUS, 0, '1);
    expect_reg(REG_IRQ_ENABLE, 0, '1);
    expect_reg(REG_MAX_DELAY, 0, '1);
    expect_reg(REG_PLAN_NDM, 0, '1);
    expect_reg(REG_PLAN_DM0, 0, '1);
    expect_reg(REG_PLAN_DECIM, 1, '1);
    expect_reg(REG_PLAN_NORM, 32'h3000_0006, '1);
    expect_reg(REG_PLAN_DEAD, 32'h0100_0000, '1);
    expect_reg(REG_PLAN_SK, 32'h0000_0008, '1);
    expect_reg(REG_PLAN_SK_BOUNDS, 32'hFFFF_0000, '1);
    expect_reg(REG_PLAN_RFI, 0, '1);
    expect_reg(REG_PLAN_SNR, 32'h0004_0800, '1);
    expect_reg(REG_PLAN_SNR_FLOOR, 1, '1);
    expect_reg(REG_PLAN_CLUS, 32'h0004_0008, '1);
    expect_reg(REG_PLAN_SPAN, 256, '1);
    expect_reg(REG_PLAN_STORM, 32'h0004_0040, '1);
    for (int k = 0; k < 8; k++) begin
      expect_reg(REG_MASK_BASE + 12'(4 * k), 0, '1);
      expect_reg(REG_DEAD_BASE + 12'(4 * k), 0, '1);
      expect_reg(REG_SKFLAG_BASE + 12'(4 * k), 0, '1);
    end
    expect_reg(REG_FE_GAP, 32'h0000_0108, '1);
    expect_reg(REG_FE_PERIOD, 0, '1);
    expect_reg(REG_FE_TIMEOUT, 0, '1);
    expect_reg(REG_FE_DST_IP, 0, '1);
    expect_reg(REG_FE_DST_PORT, FIRST_ACCESS_PORT, '1);
    for (int index = 0; index < NCNT; index++) begin
      if (index == CNT_CYCLES) continue;
      expect_reg(REG_CNT_BASE + 12'(4 * index), index == CNT_FE_SHORT ? 1 : 0, '1);
    end
  endtask

  // Undo what first_cycle_access left behind
  task automatic restore_after_first_access();
    u_axil.write_ok(REG_FE_DST_PORT, 0);
    u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_CNT_CLEAR));
    expect_reg(REG_CNT_BASE + 12'(4 * CNT_FE_SHORT), 0, '1);
  endtask

  // ==========================================================================
  // CASE REPLAY
  // ==========================================================================
  // A first-beat counter more than 8 below the highest one so far starts a
  // new numbering, because the front end drops smaller steps back as late.
  function automatic bit numbering_restarts();
    bit first_beat;
    bit have_count;
    logic [47:0] highest;
    first_beat = 1;
    have_count = 0;
    highest    = 0;
    foreach (beats[i]) begin
      if (first_beat) begin
        if (have_count && beats[i].user + 48'd8 < highest) return 1;
        if (!have_count || beats[i].user > highest) highest = beats[i].user;
        have_count = 1;
      end
      first_beat = beats[i].last;
    end
    return 0;
  endfunction

  task automatic load_case();
    longint budget;
    read_meta(case_dir, meta);
    if (meta.nchan != NCHAN || meta.ndm_max != NDM_MAX || meta.variant != "stream")
      $fatal(
          1,
          "case %s is for %s %0d/%0d, bench is stream %0d/%0d",
          case_dir,
          meta.variant,
          meta.nchan,
          meta.ndm_max,
          NCHAN,
          NDM_MAX
      );
    read_regs(case_dir, reg_ops);
    read_input(case_dir, beats);
    read_records(case_dir, records);
    read_triggers(case_dir, triggers);
    read_counters(case_dir, counters);
    for (int i = 1; i < reg_ops.size(); i++)
      if (reg_ops[i].ord < reg_ops[i-1].ord)
        $fatal(1, "regs.txt: ordinals go backward at line %0d", i + 1);

    // Records may go backward only where the source numbering does
    if (!meta.restart) meta.restart = numbering_restarts();
    if (meta.restart) $display("note: source numbering restarts, record order check off");

    budget = meta.drain + meta.stall_cycles + 64 * reg_ops.size() + 1000;
    foreach (beats[i]) budget += longint'(beats[i].idle) + 1 + gap_max * gap_pct / 100;
    if (meta.max_cycles > 0) budget = meta.max_cycles;
    cycle_limit = 2 * budget + 20_000;
    if (reset_at > 0) cycle_limit += reset_at + 20_000;
  endtask

  task automatic run_program();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int i = 0; i < reg_ops.size(); i++) begin
      program_ord = reg_ops[i].ord;
      wait (spectra_sent >= reg_ops[i].ord);
      if (reg_ops[i].is_write) begin
        u_axil.write(reg_ops[i].addr, reg_ops[i].data, resp);
        if (resp !== RESP_OKAY)
          fail($sformatf(
               "regs.txt line %0d: write 0x%03h = 0x%08h: response %0d",
               i + 1,
               reg_ops[i].addr,
               reg_ops[i].data,
               resp
               ));
      end else begin
        u_axil.read(reg_ops[i].addr, data, resp);
        if (resp !== RESP_OKAY || (data & reg_ops[i].mask) !== reg_ops[i].data)
          fail($sformatf(
               "regs.txt line %0d: read 0x%03h = 0x%08h (response %0d), expected 0x%08h under 0x%08h",
               i + 1,
               reg_ops[i].addr,
               data,
               resp,
               reg_ops[i].data,
               reg_ops[i].mask
               ));
      end
    end
    program_ord = NO_ORD;
  endtask

  // A spectrum starts only once the register accesses due before it are
  // done. Its idle cycles run meanwhile, as accesses take no time in the model.
  task automatic run_input();
    bit spectrum_start;
    int idle;
    spectrum_start = 1;
    // Ready is low from cycle stall_from of the input timeline, and the sink
    // drops it at the edge after the call, hence the cycle taken off.
    if (meta.sink_stall)
      fork
        begin
          u_src.wait_cycles(meta.stall_from > 0 ? meta.stall_from - 1 : 0);
          u_sink.stall(meta.stall_cycles);
        end
      join_none
    foreach (beats[i]) begin
      idle = beats[i].idle;
      if (gap_pct > 0 && $urandom_range(99) < gap_pct) idle += $urandom_range(gap_max, 1);
      fork
        u_src.wait_cycles(longint'(idle));
        if (spectrum_start) wait (program_ord > spectra_sent);
      join
      u_src.send_beat(beats[i].data, beats[i].last, beats[i].user);
      spectrum_start = beats[i].last;
      if (beats[i].last) spectra_sent++;
    end
  endtask

  // In the sink-stall case the DUT may drop more records than the model did,
  // and the scoreboard counts those extra drops.
  task automatic check_counters();
    logic [31:0] value;
    logic [31:0] expected;
    logic [1:0] resp;
    bit fifo_drop_listed;
    fifo_drop_listed = 0;
    foreach (counters[i]) if (counters[i].index == CNT_CL_FIFO_DROP) fifo_drop_listed = 1;
    if (meta.sink_stall && !fifo_drop_listed) counters.push_back('{CNT_CL_FIFO_DROP, 0});
    foreach (counters[i]) begin
      expected = counters[i].value;
      if (meta.sink_stall && counters[i].index == CNT_CL_FIFO_DROP)
        expected += u_sb.records_dropped;
      if (meta.sink_stall && counters[i].index == CNT_CL_RECORDS) expected -= u_sb.records_dropped;
      u_axil.read(REG_CNT_BASE + 12'(4 * counters[i].index), value, resp);
      if (resp !== RESP_OKAY || value !== expected)
        fail($sformatf(
             "counter %0d = 0x%08h (response %0d), expected 0x%08h",
             counters[i].index,
             value,
             resp,
             expected
             ));
    end
  endtask

  task automatic run_case();
    u_sb.clear();
    u_sb.load(records, triggers, meta.sink_stall, !meta.restart);
    u_sb.arm();
    spectra_sent = 0;
    program_ord  = reg_ops.size() > 0 ? reg_ops[0].ord : NO_ORD;
    fork
      run_program();
      run_input();
    join
    u_src.wait_cycles(meta.drain);
    u_sb.final_check();
    check_counters();
    $display("case %s: %0d spectra, %0d records seen, %0d dropped, %0d triggers", case_dir,
             spectra_sent, u_sb.records_seen, u_sb.records_dropped, u_sb.triggers_seen);
  endtask

  // Reset in mid-case, then the whole case again from the start. The model
  // does not cover the reset itself, so the first run is checked only up to
  // the cut. Anything out of the DUT between the two runs is a leak.
  task automatic run_case_with_reset();
    bit finished;
    finished = 0;
    fork
      begin
        run_case();
        finished = 1;
      end
      wait (cycle >= reset_at);
    join_any
    disable fork;
    if (finished) $fatal(1, "RESET_AT=%0d comes after the end of the case", reset_at);
    $display("reset at cycle %0d for %0d cycles", cycle, reset_len);
    @(negedge clk);
    u_src.quiet();
    u_axil.quiet();
    u_sink.resume();
    u_sb.clear();
    apply_reset(reset_len);
    first_cycle_access();
    check_reset_values();
    restore_after_first_access();
    run_case();
  endtask

  `include "igz_reg_tests.svh"

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int sink_pct;
    int resp_delay;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "case";
    if (!$value$plusargs("CASE=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("RESET_LEN=%d", reset_len)) reset_len = 3;
    if (!$value$plusargs("SINK_READY=%d", sink_pct)) sink_pct = 100;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("GAP_MAX=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("AXIL_DELAY=%d", resp_delay)) resp_delay = 0;
    void'($urandom(seed));
    if (gap_max < 1) gap_pct = 0;
    u_sink.set_ready(sink_pct, int'(seed) ^ 32'h5EED);
    u_axil.set_resp_delay(resp_delay);
    $display("test %s, case '%s', seed %0d, sink ready %0d%%", test_name, case_dir, seed, sink_pct);

    case (test_name)
      "case": begin
        if (case_dir == "") $fatal(1, "+CASE=DIR is required");
        load_case();
        apply_reset(RESET_CYCLES);
        if (reset_at > 0) run_case_with_reset();
        else run_case();
      end
      "regs": begin
        cycle_limit = 400_000;
        apply_reset(RESET_CYCLES);
        run_reg_tests();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(posedge clk);
    errors += u_sb.errors + u_axil.errors + u_checks.errors;
    if (u_checks.trig_pulses != u_sb.triggers_seen && test_name == "case" && reset_at == 0)
      fail($sformatf(
           "%0d trigger pulses at the port, %0d counted", u_checks.trig_pulses, u_sb.triggers_seen
           ));
    if (errors > 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
