// One build of the register block with its AXI4-Lite master, unit stubs and checks.
module tb_regs_env
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = 32,
    parameter int unsigned NDM_MAX = 64
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned BEAMS = 1;
  localparam int unsigned TIERS = 1;

  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_PENDING = 1;
  localparam int unsigned ST_PLAN_ERR = 2;
  localparam int unsigned ST_ACTIVE = 3;
  localparam int unsigned ST_EPOCH = 8;
  localparam int unsigned ST_STORM = 9;
  localparam int unsigned ST_BLANK = 10;

  localparam int unsigned C_PLAN_APPLIED = 45;
  localparam int unsigned C_PLAN_REFUSED = 46;
  localparam int unsigned C_REG_REFUSED = 44;
  localparam int unsigned C_CYCLES = 31;
  localparam int unsigned C_SNR_HITS = 32;

  localparam int unsigned MASK_WORDS = NCHAN / 32;

  // Every event input in port order: its counter index, its interrupt bit
  localparam int unsigned NEV = 41;
  localparam int EV_COUNTER[NEV] = '{
      0,
      1,
      2,
      3,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      15,
      16,
      17,
      18,
      20,
      21,
      22,
      23,
      24,
      25,
      28,
      29,
      30,
      32,
      33,
      36,
      37,
      38,
      39,
      40,
      41,
      42,
      43,
      -1,
      -1,
      -1
  };
  localparam int EV_IRQ[NEV] = '{
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      5,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      4,
      4,
      -1,
      -1,
      2,
      3,
      6
  };
  localparam int EV_SNR_HIT = 28;
  localparam int EV_QUEUE_DROP = 34;
  localparam int EV_STORM_START = 38;

  // ==========================================================================
  // EVENT AND STATUS INPUTS
  // ==========================================================================
  logic     [  NEV-1:0] ev;
  logic     [NCHAN-1:0] dead;
  logic     [NCHAN-1:0] sk_flags;
  fe_ev_t               fe_ev;
  clus_ev_t             clus_ev;

  `include "regs_bench.svh"

  assign fe_ev = '{
          spectra: ev[0],
          short_spec: ev[1],
          long_spec: ev[2],
          late: ev[3],
          gap_fill: ev[4],
          timeout_fill: ev[5],
          resync: ev[6],
          stray: ev[7],
          slot_drop: 1'b0
      };
  assign pkt_ev = '{
          frames: ev[8],
          mac_err: ev[9],
          ethertype: ev[10],
          ip_hdr: ev[11],
          fragment: ev[12],
          ip_csum: ev[13],
          proto: ev[14],
          dst: ev[15],
          length: ev[16],
          payload: ev[17],
          full: ev[18],
          beam_id: 1'b0
      };
  assign norm_ev = '{spectra: ev[19], clip: ev[20], dead: ev[21], idle_drop: ev[22]};
  assign rfi_ev = '{sk_flag: ev[23], impulse: ev[24]};
  assign dd_ev = '{sweep: ev[25], busy: ev[26], stall: ev[27]};
  assign snr_ev = '{hit: ev[28], blanked: ev[29]};
  assign clus_ev = '{
          cluster: ev[30],
          trigger: ev[31],
          record: ev[32],
          truncated: ev[33],
          queue_drop: ev[34],
          fifo_drop: ev[35],
          storm: ev[36],
          storm_hit: ev[37],
          storm_start: ev[38],
          storm_end: ev[39],
          cand_avail: ev[40]
      };

  // ==========================================================================
  // REGISTER MODEL
  // ==========================================================================
  logic [31:0] model[logic [11:0]];
  logic [31:0] field_mask[logic [11:0]];
  logic [31:0] reset_value[logic [11:0]];
  logic [23:0] coef_model[NCHAN];
  logic [11:0] rw_list[$];

  function automatic void define_rw(logic [11:0] addr, logic [31:0] reset, logic [31:0] bits);
    reset_value[addr] = reset;
    field_mask[addr]  = bits;
    rw_list.push_back(addr);
  endfunction

  function automatic void build_map();
    rw_list.delete();
    define_rw(A_IRQ_ENABLE, 32'h0, 32'h0000_007F);
    define_rw(A_NDM, 32'h0, 32'h0000_07FF);
    define_rw(A_DM0, 32'h0, 32'h0000_FFFF);
    define_rw(A_DECIM, 32'h1, 32'h0000_000F);
    define_rw(A_NORM, 32'h3000_0006, 32'hFFFF_000F);
    define_rw(A_DEAD_PLAN, 32'h0100_0000, 32'hFFFF_FFFF);
    define_rw(A_SK, 32'h0000_0008, 32'h0000_010F);
    define_rw(A_SK_BOUNDS, 32'hFFFF_0000, 32'hFFFF_FFFF);
    define_rw(A_RFI, 32'h0, 32'h0000_FF03);
    define_rw(A_SNR, 32'h0604_0800, 32'h0FFF_FFFF);
    define_rw(A_SNR_FLOOR, 32'h1, 32'h0000_FFFF);
    define_rw(A_CLUS, 32'h0004_0008, 32'h03FF_00FF);
    define_rw(A_SPAN, 32'd256, 32'h0000_FFFF);
    define_rw(A_STORM, 32'h0004_0040, 32'h00FF_FFFF);
    for (int word = 0; word < 8; word++) begin
      define_rw(A_MASK + 12'(4 * word), 32'h0, (word < MASK_WORDS) ? 32'hFFFF_FFFF : 32'h0);
    end
    define_rw(A_FE_GAP, 32'h0000_0108, 32'h0000_0F0F);
    define_rw(A_FE_PERIOD, 32'h0, 32'h00FF_FFFF);
    define_rw(A_FE_TIMEOUT, 32'h0, 32'h00FF_FFFF);
    define_rw(A_FE_DST_IP, 32'h0, 32'hFFFF_FFFF);
    define_rw(A_FE_DST_PORT, 32'h0, 32'h0000_FFFF);
  endfunction

  function automatic void model_reset();
    foreach (rw_list[index]) begin
      model[rw_list[index]] = reset_value[rw_list[index]];
    end
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] bits;
    bits = strobe_bits(strb);
    if (model.exists(addr)) begin
      model[addr] = ((model[addr] & ~bits) | (data & bits)) & field_mask[addr];
    end else if ((addr >= A_COEF) && (addr < A_COEF + 12'(4 * NCHAN))) begin
      coef_model[(addr-A_COEF)/4] = ((coef_model[(addr-A_COEF)/4] & ~bits[23:0]) |
                                     (data[23:0] & bits[23:0]));
    end
  endfunction

  function automatic logic is_plan_addr(logic [11:0] addr);
    return ((addr >= A_NDM) && (addr <= A_STORM)) || ((addr >= A_MASK) && (addr < A_FE_GAP)) ||
        ((addr >= A_COEF) && (addr < 12'h800));
  endfunction

  // ==========================================================================
  // UNIT STUBS
  // ==========================================================================
  task automatic pulse(int index, int cycles = 1);
    ev[index] = 1'b1;
    repeat (cycles) @(negedge i_clk);
    ev[index] = 1'b0;
  endtask

  // Event index high in cycle at, called on a falling edge no later than that
  task automatic pulse_in_cycle(int index, longint at);
    if (u_axil.cycle > at) fail($sformatf("event %0d for cycle %0d comes too late", index, at));
    while (u_axil.cycle < at) @(negedge i_clk);
    pulse(index);
  endtask

  task automatic pulse_taken();
    plan_taken = 1'b1;
    @(negedge i_clk);
    plan_taken = 1'b0;
  endtask

  task automatic pulse_done();
    plan_done = 1'b1;
    @(negedge i_clk);
    plan_done = 1'b0;
  endtask

  // Plan pending watch for refused plans
  int   pending_rises = 0;
  logic pending_q = 1'b0;
  always @(posedge i_clk) begin
    pending_q <= plan_pending;
    if (plan_pending && !pending_q && rst_n) begin
      pending_rises <= pending_rises + 1;
    end
  end

  // COEF port check: data in the second cycle after each request
  logic        dly_check = 1'b1;
  logic  [1:0] dly_en_q = '0;
  chan_t       dly_addr_q       [2];
  int          dly_reads = 0;
  always @(posedge i_clk) begin
    dly_en_q <= {dly_en_q[0], coef_rd_en && rst_n};
    dly_addr_q[0] <= coef_rd_addr;
    dly_addr_q[1] <= dly_addr_q[0];
    if (dly_en_q[1] && rst_n && dly_check) begin
      dly_reads <= dly_reads + 1;
      if (coef_rd_data !== coef_model[int'(dly_addr_q[1])]) begin
        fail($sformatf(
             "COEF port channel %0d: got 0x%06x, expected 0x%06x",
             dly_addr_q[1],
             coef_rd_data,
             coef_model[int'(dly_addr_q[1])]
             ));
      end
    end
  end

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // Called on a falling edge. Returns on the falling edge that ends reset,
  // so a beat offered at once meets the first cycle after it.
  task automatic reset_dut(int cycles_low = 4);
    rst_n = 1'b0;
    // The readies fall at the first edge of reset
    @(posedge i_clk);
    repeat (cycles_low - 1) begin
      @(posedge i_clk);
      if (awready || wready || arready) begin
        fail("a ready is high in reset");
      end
    end
    if (bvalid || rvalid || irq || plan_pending || plan_active) begin
      fail("bvalid, rvalid, irq or a plan output high in reset");
    end
    @(negedge i_clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic write_coefs(logic [23:0] values[NCHAN]);
    for (int chan = 0; chan < NCHAN; chan++) begin
      wr(A_COEF + 12'(4 * chan), 32'(values[chan]));
      coef_model[chan] = values[chan];
    end
  endtask

  task automatic write_model(logic [11:0] addr, logic [31:0] data);
    wr(addr, data);
    model_write(addr, data, 4'hF);
  endtask

  // A legal plan: NDM 16, DM0 0, everything else at the reset values
  task automatic write_legal_plan(logic [15:0] dm0 = 16'd0, logic [10:0] ndm = 11'd16);
    write_model(A_NDM, 32'(ndm));
    write_model(A_DM0, 32'(dm0));
    for (int word = 0; word < NPLAN_WORDS; word++) write_model(PLAN_ADDR[word], PLAN_DATA[word]);
  endtask

  function automatic longint expected_delay(logic [15:0] dm0, logic [10:0] ndm);
    longint coef_max;
    longint last;
    coef_max = 0;
    for (int chan = 0; chan < NCHAN; chan++) begin
      if (longint'(coef_model[chan]) > coef_max) begin
        coef_max = longint'(coef_model[chan]);
      end
    end
    last = longint'(dm0) + longint'(ndm) - 1;
    if (last < 0) begin
      last = 0;
    end
    return (coef_max * last + 32768) >>> 16;
  endfunction

  task automatic wait_status(int bit_index, logic value, int limit = 5000);
    logic [31:0] status;
    int tries;
    tries = 0;
    do begin
      rd(A_STATUS, status);
      tries++;
    end while ((status[bit_index] !== value) && (tries < limit));
    if (status[bit_index] !== value) begin
      fail($sformatf("STATUS bit %0d never became %0d", bit_index, value));
    end
  endtask

  task automatic wait_pending(int limit = 5000);
    int count;
    count = 0;
    while (!plan_pending && count < limit) begin
      @(negedge i_clk);
      count++;
    end
    if (!plan_pending) begin
      fail("o_plan_pending never rose");
    end
  endtask

  task automatic read_counter(int index, output logic [31:0] value);
    rd(A_CNT + 12'(4 * index), value);
  endtask

  // Switch an accepted plan as norm and clus would
  task automatic switch_plan();
    wait_pending();
    tick($urandom_range(1, 20));
    pulse_taken();
    tick($urandom_range(1, 30));
    pulse_done();
  endtask

  // Apply and expect a refusal with the given cause
  task automatic expect_refused(logic [3:0] cause, logic [15:0] dm0, logic [10:0] ndm, string what);
    logic   [31:0] status;
    logic   [31:0] refused_before;
    logic   [31:0] refused_after;
    logic   [31:0] value;
    logic          active_before;
    int            rises_before;
    longint        delay;
    test_name = {"refusal ", what};
    read_counter(C_PLAN_REFUSED, refused_before);
    active_before = plan_active;
    rises_before  = pending_rises;
    wr(A_IRQ_STATUS, 32'h7F);
    wr(A_CTRL, 32'h1);
    rd(A_STATUS, status);
    if (!status[ST_BUSY] || status[ST_PLAN_ERR] || (status[7:4] != 0)) begin
      fail($sformatf("STATUS 0x%03x right after APPLY", status));
    end
    wait_status(ST_BUSY, 1'b0);
    rd(A_STATUS, status);
    check32("STATUS after refusal", status & 32'h0FF,
            (32'(1) << ST_PLAN_ERR) | (32'(cause) << 4) | (32'(active_before) << ST_ACTIVE));
    read_counter(C_PLAN_REFUSED, refused_after);
    check32("PLAN_REFUSED", refused_after, refused_before + 1);
    rd(A_IRQ_STATUS, value);
    check32("IRQ_STATUS after refusal", value & 32'h3, 32'h2);
    delay = expected_delay(dm0, ndm);
    rd_check(A_MAX_DELAY, (delay > 65535) ? 32'hFFFF : 32'(delay), "MAX_DELAY");
    if (pending_rises != rises_before || plan_active != active_before) begin
      fail("a refused plan reached the units");
    end
  endtask

  task automatic expect_accepted(logic [15:0] dm0, logic [10:0] ndm, string what);
    logic   [31:0] status;
    logic   [31:0] applied_before;
    logic   [31:0] value;
    longint        delay;
    logic          epoch_before;
    test_name = {"acceptance ", what};
    read_counter(C_PLAN_APPLIED, applied_before);
    rd(A_STATUS, status);
    epoch_before = status[ST_EPOCH];
    wr(A_IRQ_STATUS, 32'h7F);
    wr(A_CTRL, 32'h1);
    rd(A_STATUS, status);
    if (!status[ST_BUSY] || status[ST_PLAN_ERR]) begin
      fail($sformatf("STATUS 0x%03x right after APPLY", status));
    end
    wait_pending();
    delay = expected_delay(dm0, ndm);
    rd_check(A_MAX_DELAY, 32'(delay), "MAX_DELAY");
    check32("o_plan.max_delay", 32'(plan.max_delay), 32'(delay));
    rd(A_STATUS, status);
    check32("STATUS while pending", status & 32'h0F,
            (32'(1) << ST_BUSY) | (32'(1) << ST_PENDING) | (32'(plan_active) << ST_ACTIVE));
    tick($urandom_range(1, 20));
    pulse_taken();
    tick();
    if (plan_pending) begin
      fail("o_plan_pending still high after i_plan_taken");
    end
    rd(A_STATUS, status);
    check32("STATUS taken, not done", status & 32'h7, 32'h3);
    tick($urandom_range(0, 30));
    pulse_done();
    rd(A_STATUS, status);
    check32("STATUS after switch", status & 32'h10F, (32'(!epoch_before) << ST_EPOCH) | 32'h8);
    if (!plan_active) begin
      fail("o_plan_active low after the first switch");
    end
    read_counter(C_PLAN_APPLIED, value);
    check32("PLAN_APPLIED", value, applied_before + 1);
    rd(A_IRQ_STATUS, value);
    check32("IRQ_STATUS after switch", value & 32'h3, 32'h1);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_reset_values();
    logic [31:0] value;
    test_name = "reset values";
    rd_check(A_ID, 32'h4947_5A46, "ID");
    rd_check(A_BUILD, {16'(NDM_MAX), 16'(NCHAN)}, "BUILD");
    rd_check(A_CTRL, 32'h0, "CTRL");
    rd_check(A_STATUS, 32'h0, "STATUS");
    rd_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    rd_check(A_MAX_DELAY, 32'h0, "MAX_DELAY");
    foreach (rw_list[index]) begin
      rd_check(rw_list[index], reset_value[rw_list[index]], "reset");
    end
    for (int word = 0; word < 8; word++) begin
      rd_check(A_DEAD + 12'(4 * word), 32'h0, "DEAD");
      rd_check(A_SKFLAG + 12'(4 * word), 32'h0, "SKFLAG");
    end
    for (int index = 0; index < 64; index++) begin
      rd(A_CNT + 12'(4 * index), value);
      if (index == C_CYCLES) begin
        if (value == 0 || value > 32'(u_axil.cycle)) begin
          fail($sformatf("CYCLES reads %0d after reset", value));
        end
      end else begin
        check32($sformatf("CNT[%0d] after reset", index), value, 32'h0);
      end
    end
    if (plan_pending || plan_active || irq) begin
      fail("plan or interrupt output high after reset");
    end
    if (fe_cfg.gap_fill_max != 4'd8 || fe_cfg.resync_run != 4'd1 || fe_cfg.period != 0) begin
      fail("o_fe_cfg not at reset values");
    end
    if (mask != '0) begin
      fail("o_mask not zero after reset");
    end
  endtask

  task automatic test_decode_errors();
    logic [11:0] holes[19] = '{
        12'h01C,
        12'h020,
        12'h03C,
        12'h074,
        12'h078,
        12'h07C,
        12'h0B4,
        12'h0BC,
        12'h200,
        12'h204,
        12'h3FC,
        12'h800,
        12'h804,
        12'h808,
        12'h80C,
        12'h810,
        12'h83C,
        12'hABC,
        12'hFFC
    };
    logic [31:0] value;
    logic [1:0] resp;
    test_name = "decode errors";
    foreach (holes[index]) begin
      axil_read(holes[index], 0, value, resp);
      if (resp !== DECERR) begin
        fail($sformatf("read 0x%03x: response %0d, expected DECERR", holes[index], resp));
      end
      wr(holes[index], 32'hFFFF_FFFF, DECERR);
    end
    foreach (rw_list[index]) begin
      rd_check(rw_list[index], model[rw_list[index]], "after decode errors");
    end
  endtask

  task automatic test_access_types();
    logic [31:0] pattern;
    test_name = "access types";

    // Read-write fields
    foreach (rw_list[index]) begin
      write_model(rw_list[index], 32'hFFFF_FFFF);
      rd_check(rw_list[index], field_mask[rw_list[index]], "all ones");
      write_model(rw_list[index], 32'h0);
      rd_check(rw_list[index], 32'h0, "all zeros");
      pattern = $urandom;
      write_model(rw_list[index], pattern);
      rd_check(rw_list[index], pattern & field_mask[rw_list[index]], "pattern");
    end

    // Byte strobes
    foreach (rw_list[index]) begin
      logic [3:0] strb;
      strb = 4'($urandom);
      pattern = $urandom;
      wr(rw_list[index], pattern, OKAY, strb);
      model_write(rw_list[index], pattern, strb);
      rd_check(rw_list[index], model[rw_list[index]], $sformatf("strobes %b", strb));
    end

    // Read-only and write-only registers ignore writes with OKAY
    wr(A_ID, 32'h0);
    rd_check(A_ID, 32'h4947_5A46, "ID after write");
    wr(A_BUILD, 32'h0);
    rd_check(A_BUILD, {16'(NDM_MAX), 16'(NCHAN)}, "BUILD after write");
    wr(A_STATUS, 32'hFFFF_FFFF);
    rd_check(A_STATUS, 32'h0, "STATUS after write");
    wr(A_MAX_DELAY, 32'hFFFF_FFFF);
    rd_check(A_MAX_DELAY, 32'h0, "MAX_DELAY after write");
    wr(A_DEAD, 32'hFFFF_FFFF);
    rd_check(A_DEAD, 32'h0, "DEAD after write");
    wr(A_SKFLAG + 12'h1C, 32'hFFFF_FFFF);
    rd_check(A_SKFLAG + 12'h1C, 32'h0, "SKFLAG after write");
    wr(A_CNT + 12'(4 * C_SNR_HITS), 32'h1234);
    rd_check(A_CNT + 12'(4 * C_SNR_HITS), 32'h0, "counter after write");
    wr(A_CTRL, 32'h0);
    rd_check(A_CTRL, 32'h0, "CTRL");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    rd_check(A_IRQ_STATUS, 32'h0, "W1C with nothing set");

    // COEF words, in the build and above it
    for (int chan = 0; chan < NCHAN; chan++) begin
      pattern = $urandom;
      wr(A_COEF + 12'(4 * chan), pattern);
      coef_model[chan] = pattern[23:0];
    end
    for (int rep = 0; rep < 16; rep++) begin
      int chan;
      logic [3:0] strb;
      chan = $urandom_range(NCHAN - 1);
      strb = 4'($urandom);
      pattern = $urandom;
      wr(A_COEF + 12'(4 * chan), pattern, OKAY, strb);
      model_write(A_COEF + 12'(4 * chan), pattern, strb);
    end
    for (int chan = 0; chan < NCHAN; chan++) begin
      rd_check(A_COEF + 12'(4 * chan), 32'(coef_model[chan]), "COEF");
    end
    for (int chan = NCHAN; chan < 256; chan += (NCHAN == 256) ? 1 : 7) begin
      wr(A_COEF + 12'(4 * chan), 32'hFF_FFFF);
      rd_check(A_COEF + 12'(4 * chan), 32'h0, "COEF above NCHAN");
    end

    // Mask output follows the words
    for (int word = 0; word < 8; word++) begin
      write_model(A_MASK + 12'(4 * word), $urandom);
    end
    for (int chan = 0; chan < NCHAN; chan++) begin
      if (mask[chan] !== model[A_MASK+12'(4*(chan/32))][chan%32]) begin
        fail($sformatf("o_mask[%0d] differs from MASK", chan));
      end
    end
  endtask

  task automatic test_fe_settings();
    test_name = "front-end settings";
    write_model(A_FE_GAP, 32'h0000_0F0C);
    if (fe_cfg.gap_fill_max != 4'd8 || fe_cfg.resync_run != 4'd15) begin
      fail("GAP_FILL_MAX above 8 must act as 8");
    end
    rd_check(A_FE_GAP, 32'h0000_0F0C, "FE_GAP reads as written");
    write_model(A_FE_GAP, 32'h0000_0005);
    if (fe_cfg.gap_fill_max != 4'd5 || fe_cfg.resync_run != 4'd1) begin
      fail("RESYNC_RUN of 0 must act as 1");
    end
    write_model(A_FE_PERIOD, 32'h12_3456);
    write_model(A_FE_TIMEOUT, 32'hAB_CDEF);
    write_model(A_FE_DST_IP, 32'hC0A8_0102);
    write_model(A_FE_DST_PORT, 32'h0000_BEEF);
    if (fe_cfg.period != 24'h12_3456 || fe_cfg.timeout != 24'hAB_CDEF ||
        fe_cfg.dst_ip != 32'hC0A8_0102 || fe_cfg.dst_port != 16'hBEEF) begin
      fail("o_fe_cfg does not follow the FE registers");
    end
  endtask

  // Random traffic with both beat orders and backpressure, against the model
  task automatic test_random_traffic(int ops);
    test_name = "random traffic";
    u_axil.set_resp_delay(3);
    for (int op = 0; op < ops; op++) begin
      logic [11:0] waddr;
      logic [11:0] raddr;
      logic [31:0] wvalue;
      logic [31:0] rvalue;
      logic [ 3:0] strb;
      logic [ 1:0] wresp;
      logic [ 1:0] rresp_got;
      int          aw_delay;
      int          w_delay;
      waddr  = rw_list[$urandom_range(rw_list.size()-1)];
      raddr  = rw_list[$urandom_range(rw_list.size()-1)];
      wvalue = $urandom;
      strb   = 4'($urandom);
      unique case ($urandom_range(
          2
      ))
        0: begin
          aw_delay = 0;
          w_delay  = $urandom_range(1, 4);
        end
        1: begin
          aw_delay = $urandom_range(1, 4);
          w_delay  = 0;
        end
        default: begin
          aw_delay = 0;
          w_delay  = 0;
        end
      endcase
      if (waddr == raddr) begin
        raddr = A_ID;
      end
      fork
        axil_write(waddr, wvalue, strb, aw_delay, w_delay, wresp);
        axil_read(raddr, $urandom_range(3), rvalue, rresp_got);
      join
      if (wresp !== OKAY || rresp_got !== OKAY) begin
        fail($sformatf("random op %0d: responses %0d %0d", op, wresp, rresp_got));
      end
      if (raddr == A_ID) begin
        check32("ID", rvalue, 32'h4947_5A46);
      end else begin
        check32($sformatf("random read 0x%03x", raddr), rvalue, model[raddr]);
      end
      model_write(waddr, wvalue, strb);
    end
    foreach (rw_list[index]) begin
      rd_check(rw_list[index], model[rw_list[index]], "after random traffic");
    end
    u_axil.set_resp_delay(0);
  endtask

  // A read sampling in the effect cycle of a write to the same register, then
  // one cycle before and one cycle after it
  task automatic test_read_write_same_cycle();
    logic [31:0] value;
    logic [ 1:0] wresp;
    logic [ 1:0] rresp_got;
    test_name = "read and write in one cycle";
    write_model(A_FE_DST_IP, 32'h1111_1111);
    fork
      u_axil.write(A_FE_DST_IP, 32'h2222_2222, wresp);
      u_axil.read(A_FE_DST_IP, value, rresp_got);
    join
    model_write(A_FE_DST_IP, 32'h2222_2222, 4'hF);
    if (wresp !== OKAY || rresp_got !== OKAY) begin
      fail("responses of a read and write in one cycle");
    end
    if (u_axil.read_taken_cycle != u_axil.write_taken_cycle) begin
      fail("read did not meet the write's effect cycle");
    end
    check32("read meeting the write", value, 32'h1111_1111);

    fork
      u_axil.write_skew(A_FE_DST_IP, 32'h3333_3333, 4'hF, 1, wresp);
      u_axil.read(A_FE_DST_IP, value, rresp_got);
    join
    model_write(A_FE_DST_IP, 32'h3333_3333, 4'hF);
    if (u_axil.read_taken_cycle + 1 != u_axil.write_taken_cycle) begin
      fail("read did not sample one cycle before the write's effect");
    end
    check32("read one cycle before the write", value, 32'h2222_2222);

    fork
      u_axil.write(A_FE_DST_IP, 32'h4444_4444, wresp);
      axil_read(A_FE_DST_IP, 1, value, rresp_got);
    join
    model_write(A_FE_DST_IP, 32'h4444_4444, 4'hF);
    if (u_axil.read_taken_cycle != u_axil.write_taken_cycle + 1) begin
      fail("read did not sample one cycle after the write's effect");
    end
    check32("read one cycle after the write", value, 32'h4444_4444);
  endtask

  task automatic test_windows();
    logic [NCHAN_LIMIT-1:0] dead_pad;
    logic [NCHAN_LIMIT-1:0] sk_pad;
    test_name = "status windows";
    for (int rep = 0; rep < 3; rep++) begin
      for (int chan = 0; chan < NCHAN; chan++) begin
        dead[chan] = 1'($urandom);
        sk_flags[chan] = 1'($urandom);
      end
      storm = 1'(rep);
      blank = !1'(rep);
      tick();
      dead_pad = NCHAN_LIMIT'(dead);
      sk_pad   = NCHAN_LIMIT'(sk_flags);
      for (int word = 0; word < 8; word++) begin
        rd_check(A_DEAD + 12'(4 * word), dead_pad[32*word+:32], "DEAD");
        rd_check(A_SKFLAG + 12'(4 * word), sk_pad[32*word+:32], "SKFLAG");
      end
      rd_check(A_STATUS, (32'(rep[0]) << ST_STORM) | (32'(!rep[0]) << ST_BLANK), "STORM and BLANK");
    end
    dead = '0;
    sk_flags = '0;
    storm = 1'b0;
    blank = 1'b0;
    tick();
  endtask

  task automatic test_counters();
    logic   [31:0] value;
    logic   [31:0] first;
    logic   [ 1:0] resp;
    longint        first_cycle;
    int            expected    [64];
    test_name = "counter map";

    // Each event a different number of times
    wr(A_CTRL, 32'h2);
    for (int index = 0; index < 64; index++) begin
      expected[index] = 0;
    end
    for (int event_index = 0; event_index < NEV; event_index++) begin
      pulse(event_index, event_index + 1);
      if (EV_COUNTER[event_index] >= 0) begin
        expected[EV_COUNTER[event_index]] = event_index + 1;
      end
    end
    for (int index = 0; index < 64; index++) begin
      if (index != C_CYCLES) begin
        rd_check(A_CNT + 12'(4 * index), 32'(expected[index]), $sformatf("CNT[%0d]", index));
      end
    end

    // CYCLES advances one per cycle between read samples
    test_name = "cycle counter";
    u_axil.read(A_CNT + 12'(4 * C_CYCLES), first, resp);
    first_cycle = u_axil.read_taken_cycle;
    tick($urandom_range(5, 50));
    u_axil.read(A_CNT + 12'(4 * C_CYCLES), value, resp);
    check32("CYCLES step", value - first, 32'(u_axil.read_taken_cycle - first_cycle));

    // A read samples in the cycle after AR, and returns the value from before
    // an increment in that cycle
    test_name = "counter read meets increment";
    read_counter(C_SNR_HITS, first);
    first_cycle = u_axil.cycle;
    fork
      u_axil.read(A_CNT + 12'(4 * C_SNR_HITS), value, resp);
      pulse_in_cycle(EV_SNR_HIT, first_cycle + 1);
    join
    if (u_axil.read_taken_cycle != first_cycle) begin
      fail("counter read address not taken in the first cycle");
    end
    check32("read meeting its increment", value, first);
    check32("counter read response", 32'(resp), 32'(OKAY));
    read_counter(C_SNR_HITS, value);
    check32("read after the increment", value, first + 1);
    first_cycle = u_axil.cycle;
    fork
      u_axil.read(A_CNT + 12'(4 * C_SNR_HITS), value, resp);
      pulse_in_cycle(EV_SNR_HIT, first_cycle);
    join
    check32("increment in the address cycle", value, first + 2);

    // A clear takes effect in the cycle after its beats, and an increment in
    // that same cycle leaves 1
    test_name = "counter clear meets increment";
    for (int offset = 0; offset < 3; offset++) begin
      logic [1:0] wresp;
      longint start;
      start = u_axil.cycle;
      fork
        u_axil.write(A_CTRL, 32'h2, wresp);
        pulse_in_cycle(EV_SNR_HIT, start + longint'(offset));
      join
      if (u_axil.aw_taken_cycle != start || u_axil.w_taken_cycle != start || wresp !== OKAY) begin
        fail("CNT_CLEAR beats not taken in the first cycle");
      end
      read_counter(C_SNR_HITS, value);
      check32($sformatf("count after clear, event %0d cycles after the beats", offset), value,
              (offset >= 1) ? 32'h1 : 32'h0);
    end

  endtask

  task automatic test_interrupts();
    logic [1:0] wresp;
    test_name = "interrupts";
    wr(A_IRQ_ENABLE, 32'h0);
    wr(A_IRQ_STATUS, 32'h7F);
    for (int event_index = 0; event_index < NEV; event_index++) begin
      if (EV_IRQ[event_index] >= 0) begin
        wr(A_IRQ_ENABLE, 32'h0);
        pulse(event_index);
        tick();
        rd_check(A_IRQ_STATUS, 32'(1) << EV_IRQ[event_index], "source");
        if (irq) begin
          fail("o_irq high with the source disabled");
        end
        wr(A_IRQ_ENABLE, 32'(1) << EV_IRQ[event_index]);
        tick();
        if (!irq) begin
          fail("o_irq low with an enabled source set");
        end
        wr(A_IRQ_ENABLE, ~(32'(1) << EV_IRQ[event_index]));
        tick();
        if (irq) begin
          fail("o_irq high with only other sources enabled");
        end
        wr(A_IRQ_ENABLE, 32'h7F);
        wr(A_IRQ_STATUS, 32'(1) << EV_IRQ[event_index]);
        tick();
        if (irq) begin
          fail("o_irq high after W1C");
        end
        rd_check(A_IRQ_STATUS, 32'h0, "after W1C");
      end
    end

    // An event meeting its clear keeps the bit
    for (int offset = 0; offset < 3; offset++) begin
      longint start;
      pulse(EV_STORM_START);
      tick();
      start = u_axil.cycle;
      fork
        u_axil.write(A_IRQ_STATUS, 32'h4, wresp);
        pulse_in_cycle(EV_STORM_START, start + longint'(offset));
      join
      if (u_axil.write_taken_cycle != start || wresp !== OKAY) begin
        fail("W1C beats not taken in the first cycle");
      end
      tick();
      rd_check(A_IRQ_STATUS, (offset >= 1) ? 32'h4 : 32'h0, $sformatf(
               "event %0d cycles after the W1C beats", offset));
      if (irq !== (offset >= 1)) begin
        fail("o_irq does not follow the surviving bit");
      end
      wr(A_IRQ_STATUS, 32'h7F);
    end

    // A W1C without the byte strobe clears nothing
    pulse(EV_QUEUE_DROP);
    wr(A_IRQ_STATUS, 32'h10, OKAY, 4'b1110);
    rd_check(A_IRQ_STATUS, 32'h10, "W1C without strobe");
    wr(A_IRQ_STATUS, 32'h10);
    wr(A_IRQ_ENABLE, 32'h0);
    model[A_IRQ_ENABLE] = 32'h0;
  endtask

  task automatic test_plans();
    logic [23:0] values[NCHAN];
    test_name = "plans";

    // Accepted plan with random coefficients
    for (int chan = 0; chan < NCHAN; chan++) begin
      values[chan] = 24'($urandom_range(0, 24'h01_0000));
    end
    write_coefs(values);
    write_legal_plan(16'd20, 11'(NDM_MAX));
    for (int word = 0; word < 8; word++) begin
      write_model(A_MASK + 12'(4 * word), $urandom);
    end
    expect_accepted(16'd20, 11'(NDM_MAX), "random coefficients");
    check32("o_plan.ndm", 32'(plan.ndm), model[A_NDM]);
    check32("o_plan.dm0", 32'(plan.dm0), model[A_DM0]);
    check32("o_plan.decim", 32'(plan.decim), model[A_DECIM]);
    check32("o_plan.norm", {plan.norm_gain, 12'h0, plan.norm_shift}, model[A_NORM]);
    check32("o_plan.dead", {plan.dead_spectra, plan.dead_floor}, model[A_DEAD_PLAN]);
    check32("o_plan.sk", 32'({plan.sk_en, 4'h0, plan.sk_log2m}), model[A_SK]);
    check32("o_plan.sk bounds", {plan.sk_hi, plan.sk_lo}, model[A_SK_BOUNDS]);
    check32("o_plan.rfi", 32'({plan.impulse_thresh, 6'h0, plan.impulse_en, plan.zerodm_en}),
            model[A_RFI]);
    check32("o_plan.snr", 32'({plan.snr_rate, plan.snr_warm, plan.snr_thr}), model[A_SNR]);
    check32("o_plan.snr floor", 32'(plan.snr_floor), model[A_SNR_FLOOR]);
    check32("o_plan.clus", 32'({plan.clus_dmwin, 8'h0, plan.clus_w}), model[A_CLUS]);
    check32("o_plan.span", 32'(plan.span_max), model[A_SPAN]);
    check32("o_plan.storm", 32'({plan.storm_batches, plan.storm_hits}), model[A_STORM]);
    for (int chan = 0; chan < NCHAN; chan++) begin
      if (mask[chan] !== model[A_MASK+12'(4*(chan/32))][chan%32]) begin
        fail($sformatf("o_mask[%0d] differs from MASK", chan));
      end
    end

    // Largest delay exactly at the limit, the largest coefficient at either end
    for (int place = 0; place < 2; place++) begin
      for (int chan = 0; chan < NCHAN; chan++) begin
        values[chan] = 24'($urandom_range(0, 24'h07_0000));
      end
      values[(place==0)?0 : NCHAN-1] = 24'd524416;  // 524416 x 255 rounds to 2,040
      write_coefs(values);
      write_legal_plan(16'd240, 11'd16);
      expect_accepted(16'd240, 11'd16, "delay 2040");
      values[(place==0)?NCHAN-1 : 0] = 24'd524417;  // rounds to 2,041
      write_coefs(values);
      expect_refused(4'd1, 16'd240, 11'd16, "delay 2041");
    end

    // Each cause alone, and the first of two
    for (int chan = 0; chan < NCHAN; chan++) begin
      values[chan] = 24'($urandom_range(0, 24'h01_0000));
    end
    write_coefs(values);
    write_legal_plan();
    write_model(A_DECIM, 32'd0);
    expect_refused(4'd2, 16'd0, 11'd16, "DECIM 0");
    write_model(A_DECIM, 32'd9);
    expect_refused(4'd2, 16'd0, 11'd16, "DECIM 9");
    write_model(A_NDM, 32'd8);
    expect_refused(4'd2, 16'd0, 11'd8, "DECIM before NDM");
    write_model(A_DECIM, 32'd8);
    expect_refused(4'd3, 16'd0, 11'd8, "NDM 8");
    write_model(A_NDM, 32'd24);
    expect_refused(4'd3, 16'd0, 11'd24, "NDM 24");
    write_model(A_NDM, 32'(NDM_MAX + 16));
    expect_refused(4'd3, 16'd0, 11'(NDM_MAX + 16), "NDM above NDM_MAX");
    write_model(A_NDM, 32'd0);
    expect_refused(4'd3, 16'd0, 11'd0, "NDM 0");
    write_model(A_NORM, 32'h3000_0000);
    expect_refused(4'd3, 16'd0, 11'd0, "NDM before NORM");
    write_model(A_NDM, 32'(NDM_MAX));
    expect_refused(4'd5, 16'd0, 11'(NDM_MAX), "NORM_SHIFT 0");
    write_model(A_NORM, 32'h3000_000D);
    write_model(A_SK, 32'h3);
    expect_refused(4'd5, 16'd0, 11'(NDM_MAX), "NORM before SK");
    write_model(A_NORM, 32'h3000_000C);
    expect_refused(4'd4, 16'd0, 11'(NDM_MAX), "SK_LOG2M 3");
    write_model(A_SK, 32'h9);
    expect_refused(4'd4, 16'd0, 11'(NDM_MAX), "SK_LOG2M 9");
    write_model(A_SK, 32'h104);
    write_model(A_SK_BOUNDS, 32'h1000_1001);
    write_model(A_SPAN, 32'd0);
    expect_refused(4'd4, 16'd0, 11'(NDM_MAX), "SK_LO above SK_HI, before WINDOW");
    write_model(A_SK_BOUNDS, 32'h1000_1000);
    expect_refused(4'd6, 16'd0, 11'(NDM_MAX), "SPAN_MAX 0");
    write_model(A_CLUS, 32'h0004_000A);
    write_model(A_SPAN, 32'd9);
    expect_refused(4'd6, 16'd0, 11'(NDM_MAX), "SPAN_MAX below W");
    write_model(A_SPAN, 32'd10);
    write_model(A_STORM, 32'h0000_0040);
    write_coefs('{default: 24'hFF_FFFF});
    write_model(A_DM0, 32'hFFFF);
    write_model(A_SNR, 32'h0504_0800);
    expect_refused(4'd6, 16'hFFFF, 11'(NDM_MAX), "STORM_BATCHES 0, before RATE and DELAY");
    write_model(A_STORM, 32'h0001_0040);
    expect_refused(4'd7, 16'hFFFF, 11'(NDM_MAX), "SNR_RATE 5, before DELAY");
    write_model(A_SNR, 32'h0B04_0800);
    expect_refused(4'd7, 16'hFFFF, 11'(NDM_MAX), "SNR_RATE 11");
    write_model(A_SNR, 32'h0A04_0800);
    expect_refused(4'd1, 16'hFFFF, 11'(NDM_MAX), "MAX_DELAY saturates");

    // Every limit at its legal edge
    write_coefs(values);
    write_model(A_DM0, 32'h0);
    write_model(A_DECIM, 32'd1);
    write_model(A_NDM, 32'd16);
    write_model(A_NORM, 32'h3000_0001);
    write_model(A_SK, 32'h8);
    expect_accepted(16'd0, 11'd16, "legal edges");
  endtask

  // Shadow writes and APPLY back to back while busy, all refused
  task automatic hammer_while_busy(logic expect_accept);
    logic   [11:0] targets        [6];
    logic   [31:0] data           [6];
    logic   [31:0] refused_before;
    logic   [31:0] refused_after;
    logic   [31:0] cycles_before;
    logic   [31:0] value;
    logic   [ 1:0] resp;
    logic          ended;
    logic          late_apply;
    logic          late_clear;
    longint        end_cycle;
    int            slverr_count;
    int            step;
    targets = '{A_COEF + 12'(4 * (NCHAN - 1)), A_DM0, A_MASK, A_CTRL, A_CTRL, A_COEF};
    data = '{32'h00_FFFF, 32'h0000_1234, 32'hFFFF_FFFF, 32'h1, 32'h3, 32'h00_0001};
    read_counter(C_REG_REFUSED, refused_before);
    read_counter(C_CYCLES, cycles_before);
    wr(A_IRQ_STATUS, 32'h7F);
    write_model(A_IRQ_ENABLE, 32'h2);
    wr(A_CTRL, 32'h1);
    ended = 1'b0;
    late_apply = 1'b0;
    late_clear = 1'b0;
    end_cycle = 0;
    slverr_count = 0;
    step = 0;
    fork
      begin
        if (expect_accept) begin
          wait_pending();
          tick($urandom_range(1, 20));
          pulse_taken();
          tick($urandom_range(1, 20));
          end_cycle = u_axil.cycle;
          pulse_done();
        end else begin
          while (!irq) @(negedge i_clk);
          end_cycle = u_axil.cycle - 1;
        end
        ended = 1'b1;
      end
      begin
        while (!ended) begin
          logic [11:0] addr;
          addr = targets[step%6];
          axil_write(addr, data[step%6], 4'hF, 0, 0, resp);
          if (u_axil.b_taken_cycle <= end_cycle || !ended) begin
            if (resp !== SLVERR) begin
              fail($sformatf(
                   "write 0x%03x while busy: response %0d at cycle %0d",
                   addr,
                   resp,
                   u_axil.b_taken_cycle
                   ));
            end
          end
          if (resp === SLVERR) begin
            slverr_count++;
          end else if (resp === OKAY) begin
            model_write(addr, data[step%6], 4'hF);
            if (addr == A_CTRL) begin
              late_apply = data[step%6][0];
              late_clear = data[step%6][1];
            end
          end
          step++;
        end
      end
    join
    if (step < 10) begin
      fail($sformatf("only %0d writes while busy", step));
    end

    // The write in flight as BUSY fell may have been an APPLY, which is then taken
    if (late_apply) begin
      if (expect_accept) begin
        switch_plan();
      end else begin
        wait_status(ST_BUSY, 1'b0);
      end
    end
    read_counter(C_REG_REFUSED, refused_after);
    if (!late_clear) begin
      check32("REG_REFUSED", refused_after - refused_before, 32'(slverr_count));
    end
    read_counter(C_CYCLES, value);
    if (value < cycles_before && !late_clear) begin
      fail("a refused CNT_CLEAR cleared the counters");
    end
    rd_check(A_DM0, model[A_DM0], "DM0 after the busy period");
    rd_check(A_MASK, model[A_MASK], "MASK after the busy period");
    rd_check(A_COEF, 32'(coef_model[0]), "COEF[0] after the busy period");
    rd_check(A_COEF + 12'(4 * (NCHAN - 1)), 32'(coef_model[NCHAN-1]), "COEF[last]");
    rd(A_STATUS, value);
    if (value[ST_BUSY]) begin
      fail("still busy after the hammer");
    end
    write_model(A_IRQ_ENABLE, 32'h0);
    wr(A_IRQ_STATUS, 32'h7F);
  endtask

  task automatic test_busy_refusals();
    logic [23:0] values[NCHAN];
    logic [31:0] value;
    test_name = "writes while busy";
    for (int chan = 0; chan < NCHAN; chan++) begin
      values[chan] = 24'($urandom_range(0, 24'h00_8000));
    end
    write_coefs(values);
    write_legal_plan(16'd3, 11'd16);
    write_model(A_MASK, 32'h0F0F_0F0F);
    hammer_while_busy(1'b1);
    check32("o_plan.dm0 after hammer", 32'(plan.dm0), model[A_DM0]);
    test_name = "writes while a refused plan is validated";
    write_model(A_DECIM, 32'd0);
    hammer_while_busy(1'b0);

    // Front-end, interrupt and clear writes act while busy
    test_name = "settings while busy";
    write_legal_plan(16'd3, 11'd16);
    wr(A_CTRL, 32'h1);
    write_model(A_FE_PERIOD, 32'h00_0777);
    if (fe_cfg.period != 24'h777) begin
      fail("FE_PERIOD write while busy did not act");
    end
    write_model(A_IRQ_ENABLE, 32'h1);
    wr(A_CTRL, 32'h2);
    read_counter(C_PLAN_APPLIED, value);
    check32("CNT_CLEAR while busy", value, 32'h0);
    switch_plan();
    wr(A_IRQ_ENABLE, 32'h0);
    model[A_IRQ_ENABLE] = 32'h0;
    wr(A_IRQ_STATUS, 32'h7F);
  endtask

  // The COEF port has priority over AXI
  task automatic test_coef_port();
    logic   [23:0] values    [NCHAN];
    logic   [31:0] value;
    logic   [ 1:0] resp;
    longint        burst_end;
    test_name = "COEF port priority";
    for (int chan = 0; chan < NCHAN; chan++) begin
      values[chan] = 24'($urandom_range(0, 24'h0F_FFFF));
    end
    write_coefs(values);
    burst_end = 0;
    fork
      begin
        for (int rep = 0; rep < 40; rep++) begin
          coef_rd_en   = 1'b1;
          coef_rd_addr = chan_t'((rep * 7) % NCHAN);
          @(negedge i_clk);
        end
        coef_rd_en = 1'b0;
        burst_end  = u_axil.cycle - 1;
      end
      begin
        tick(3);
        axil_read(A_COEF + 12'(4 * 5), 0, value, resp);
      end
    join
    check32("COEF read behind the port", value, 32'(values[5]));
    check32("COEF read response", 32'(resp), 32'(OKAY));
    if (u_axil.r_taken_cycle <= burst_end) begin
      fail("AXI COEF read answered while the port was busy");
    end

    // Random port traffic beside AXI reads and non-COEF writes
    fork
      begin
        for (int rep = 0; rep < 300; rep++) begin
          coef_rd_en   = 1'($urandom);
          coef_rd_addr = chan_t'($urandom_range(NCHAN - 1));
          @(negedge i_clk);
        end
        coef_rd_en = 1'b0;
      end
      begin
        for (int rep = 0; rep < 20; rep++) begin
          int chan;
          chan = $urandom_range(NCHAN - 1);
          rd_check(A_COEF + 12'(4 * chan), 32'(values[chan]), "COEF beside the port");
          write_model(A_FE_DST_IP, $urandom);
        end
      end
    join

    // A COEF write waits for the port too
    dly_check = 1'b0;
    fork
      begin
        for (int rep = 0; rep < 20; rep++) begin
          coef_rd_en   = 1'b1;
          coef_rd_addr = chan_t'(1);
          @(negedge i_clk);
        end
        coef_rd_en = 1'b0;
        burst_end  = u_axil.cycle - 1;
      end
      begin
        tick(2);
        wr(A_COEF + 12'h4, 32'h00AB_CDEF);
      end
    join
    coef_model[1] = 24'hAB_CDEF;
    if (u_axil.b_taken_cycle <= burst_end) begin
      fail("AXI COEF write answered while the port was busy");
    end
    tick(3);
    dly_check = 1'b1;
    rd_check(A_COEF + 12'h4, 32'h00AB_CDEF, "COEF written behind the port");
    wr(A_COEF + 12'h4, 32'(values[1]));
    coef_model[1] = values[1];

    // An AXI COEF read during validation waits for the scan
    test_name = "COEF read during validation";
    write_legal_plan();
    fork
      wr(A_CTRL, 32'h1);
      begin
        tick(1);
        rd_check(A_COEF + 12'(4 * (NCHAN - 1)), 32'(coef_model[NCHAN-1]), "during validation");
        if (u_axil.r_taken_cycle - u_axil.read_taken_cycle < longint'(NCHAN / 2)) begin
          fail("AXI COEF read did not wait for the validation scan");
        end
      end
    join
    switch_plan();
    if (dly_reads == 0) begin
      fail("no COEF port read was checked");
    end
  endtask

  task automatic test_reset_mid_transaction();
    logic [31:0] value;
    logic [31:0] coef_first;
    test_name = "reset in mid-transaction";
    rd(A_COEF, coef_first);

    // Address taken, data not yet, then reset. The lone data beat after
    // reset may or may not be taken, and must never complete a write.
    write_model(A_FE_DST_PORT, 32'h1234);
    u_axil.send_aw(A_FE_DST_PORT, 0);
    reset_dut();
    fork
      u_axil.send_w(32'h5678, 4'hF, 0);
    join_none
    tick(3);
    disable fork;
    u_axil.quiet();
    if (bvalid) begin
      fail("a write completed from a data beat alone after reset");
    end
    reset_dut();
    rd_check(A_FE_DST_PORT, 32'h0, "after reset");

    // Responses waiting on bready and rready when reset comes
    write_model(A_SNR_FLOOR, 32'h55);
    fork
      u_axil.send_aw(A_SNR_FLOOR, 0);
      u_axil.send_w(32'h66, 4'hF, 0);
      u_axil.send_ar(A_ID, 0);
    join
    tick(5);
    if (!bvalid || !rvalid) begin
      fail("responses not waiting before the reset");
    end
    reset_dut();
    tick();
    if (bvalid || rvalid) begin
      fail("responses survive reset");
    end
    rd_check(A_SNR_FLOOR, 32'h1, "SNR_FLOOR after reset");

    // A COEF write held off by the port when reset comes never lands
    dly_check = 1'b0;
    coef_rd_en = 1'b1;
    coef_rd_addr = '0;
    fork
      u_axil.send_aw(A_COEF + 12'h8, 0);
      u_axil.send_w(~32'(coef_model[2]), 4'hF, 0);
    join
    tick(1);
    // The plan load's read enable is a register, so it still holds the write
    // off at the first edge of reset
    rst_n = 1'b0;
    tick();
    coef_rd_en = 1'b0;
    reset_dut();
    tick(3);
    dly_check = 1'b1;
    rd_check(A_COEF + 12'h8, 32'(coef_model[2]), "COEF write cut by reset");

    // Reset during validation and while pending
    test_name = "reset with a plan in flight";
    write_legal_plan();
    wr(A_CTRL, 32'h1);
    tick(2);
    reset_dut();
    rd_check(A_STATUS, 32'h0, "STATUS after reset in validation");
    tick(NCHAN + 40);
    if (plan_pending || plan_active) begin
      fail("a plan survived reset");
    end
    write_legal_plan();
    wr(A_CTRL, 32'h1);
    switch_plan();
    rd(A_STATUS, value);
    check32("ACTIVE after the switch", value & 32'h10F, 32'h108);
    write_legal_plan();
    wr(A_CTRL, 32'h1);
    wait_pending();
    reset_dut();
    rd_check(A_STATUS, 32'h0, "STATUS after reset while pending");
    if (plan_pending || plan_active) begin
      fail("o_plan_pending or o_plan_active high after reset");
    end
    rd_check(A_COEF, coef_first, "COEF keeps its contents through reset");
    foreach (rw_list[index]) begin
      rd_check(rw_list[index], reset_value[rw_list[index]], "reset after plans");
    end
    read_counter(C_PLAN_APPLIED, value);
    check32("counters cleared by reset", value, 32'h0);

    // Accesses offered in the first cycle after reset wait for ready and are
    // then taken normally
    test_name = "access in the first cycle after reset";
    reset_dut();
    fork
      u_axil.send_aw(A_FE_DST_IP, 0);
      u_axil.send_w(32'hCAFE_F00D, 4'hF, 0);
      u_axil.send_ar(A_ID, 0);
    join
    fork
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        u_axil.take_r(data, resp);
        if (resp !== OKAY) begin
          fail("read in the first cycle after reset refused");
        end
        check32("read in the first cycle after reset", data, 32'h4947_5A46);
      end
      begin
        logic [1:0] resp;
        u_axil.take_b(resp);
        if (resp !== OKAY) begin
          fail("write in the first cycle after reset refused");
        end
      end
    join
    model_write(A_FE_DST_IP, 32'hCAFE_F00D, 4'hF);
    rd_check(A_FE_DST_IP, 32'hCAFE_F00D, "write in the first cycle after reset");
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int seed;
    o_done = 1'b0;
    rst_n = 1'b0;
    ev = '0;
    plan_taken = 1'b0;
    plan_done = 1'b0;
    coef_rd_en = 1'b0;
    coef_rd_addr = '0;
    dead = '0;
    sk_flags = '0;
    storm = 1'b0;
    blank = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 1009 + NCHAN));
    build_map();
    model_reset();
    foreach (coef_model[chan]) begin
      coef_model[chan] = 'x;
    end
    dly_check = 1'b0;
    wait (i_start);
    @(negedge i_clk);

    reset_dut(6);
    tick();
    dly_check = 1'b1;

    $display("tb_regs: NCHAN=%0d seed %0d reset_values", NCHAN, seed);
    test_reset_values();
    $display("tb_regs: NCHAN=%0d decode_errors", NCHAN);
    test_decode_errors();
    $display("tb_regs: NCHAN=%0d access_types", NCHAN);
    test_access_types();
    $display("tb_regs: NCHAN=%0d fe_settings", NCHAN);
    test_fe_settings();
    $display("tb_regs: NCHAN=%0d random_traffic", NCHAN);
    test_random_traffic(300);
    $display("tb_regs: NCHAN=%0d read_write_same_cycle", NCHAN);
    test_read_write_same_cycle();
    $display("tb_regs: NCHAN=%0d windows", NCHAN);
    test_windows();
    $display("tb_regs: NCHAN=%0d counters", NCHAN);
    test_counters();
    $display("tb_regs: NCHAN=%0d interrupts", NCHAN);
    test_interrupts();
    $display("tb_regs: NCHAN=%0d plans", NCHAN);
    test_plans();
    $display("tb_regs: NCHAN=%0d busy_refusals", NCHAN);
    test_busy_refusals();
    $display("tb_regs: NCHAN=%0d coef_port", NCHAN);
    test_coef_port();
    $display("tb_regs: NCHAN=%0d reset_mid_transaction", NCHAN);
    test_reset_mid_transaction();

    $display("tb_regs: NCHAN=%0d NDM_MAX=%0d finished with %0d errors, %0d COEF port reads checked",
             NCHAN, NDM_MAX, errors, dly_reads);
    o_done = 1'b1;
  end

endmodule
