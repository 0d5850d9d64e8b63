// Register block of the tiered build: tier block, tier causes, tier layout and STATUS per tier.
module tb_regs_tiers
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
  localparam int unsigned TIERS = 4;

  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_PENDING = 1;
  localparam int unsigned ST_PLAN_ERR = 2;

  localparam int unsigned C_REG_REFUSED = 44;
  localparam int unsigned C_PLAN_APPLIED = 45;
  localparam int unsigned C_PLAN_REFUSED = 46;

  // Tier words and cause codes of the interface specification
  localparam int OFFSET_NDM = 0;
  localparam int OFFSET_DM0 = 4;
  localparam int OFFSET_REGION = 8;
  localparam int OFFSET_MAX_DELAY = 12;

  localparam int CODE_NONE = 0;
  localparam int CODE_DELAY = 1;
  localparam int CODE_DECIM = 2;
  localparam int CODE_NDM = 3;
  localparam int CODE_NORM = 5;
  localparam int CODE_ROWS = 8;
  localparam int CODE_REGION = 9;
  localparam int CODE_TIERS = 10;

  localparam int LINE = 2048;
  localparam longint MARGIN = 8;
  localparam longint COEF_LIMIT = 64'hFF_FFFF;
  localparam int TIER_CYCLES = 18;  // validation time of each planned tier after the first

  // Words outside the tier block and the four-beam words, which answer DECERR
  localparam logic [11:0] DECODE_HOLES[5] = '{12'h01C, 12'h020, 12'h840, 12'h8FC, 12'h9F0};

  // Directed values refused by validation (NDM -1 stands for NDM_MAX + 16)
  localparam int TIER_COUNTS_BAD[4] = '{0, 5, 6, 7};
  localparam int NDM_BAD[4] = '{0, 8, 24, -1};
  localparam int REGION_BAD[6] = '{0, 128, 300, 768, 4095, 3072};

  // ==========================================================================
  // EVENT AND STATUS INPUTS
  // ==========================================================================
  fe_ev_t               fe_ev;
  clus_ev_t             clus_ev;
  logic     [NCHAN-1:0] dead;
  logic     [NCHAN-1:0] sk_flags;

  `include "regs_bench.svh"

  assign coef_rd_en   = 1'b0;
  assign coef_rd_addr = '0;
  assign fe_ev        = '0;
  assign pkt_ev       = '0;
  assign norm_ev      = '0;
  assign rfi_ev       = '0;
  assign dd_ev        = '0;
  assign snr_ev       = '0;
  assign clus_ev      = '0;
  assign dead         = '0;
  assign sk_flags     = '0;

  // ==========================================================================
  // BENCH PLAN AND ITS EXPECTED RESULTS
  // ==========================================================================
  typedef struct {
    int tiers;
    int ndm[TIERS_LIMIT];  // tier 0 is PLAN_NDM
    int dm0[TIERS_LIMIT];  // tier 0 is PLAN_DM0
    int region[TIERS_LIMIT];
    int decim;
    int norm_shift;
  } bench_plan_t;

  longint coef_max = 0;
  longint coef_words[NCHAN];

  // Cycles from APPLY to PENDING of accepted plans, by tier count
  longint apply_cycle = 0;
  longint pending_cycle = 0;
  longint latency_low[TIERS_LIMIT+1];
  longint latency_high[TIERS_LIMIT+1];
  logic pending_q = 1'b0;

  always @(posedge i_clk) begin
    pending_q <= plan_pending;
    if (plan_pending && !pending_q) pending_cycle <= u_axil.cycle;
  end

  function automatic logic [11:0] tier_addr(int tier, int offset);
    return A_PLAN_TIERS + 12'(16 * tier + offset);
  endfunction

  function automatic longint largest_delay(bench_plan_t setup, int tier);
    longint last;
    last = longint'(setup.dm0[tier]) + longint'(setup.ndm[tier]) - 1;
    if (last < 0) last = 0;
    return (coef_max * last + 32768) >>> 16;
  endfunction

  // TIER_MAX_DELAY_k as read: tier 0 always, the others below PLAN_TIERS
  function automatic logic [31:0] delay_register(bench_plan_t setup, int tier);
    longint delay;
    if ((tier > 0) && (tier >= setup.tiers)) return 32'h0;
    delay = largest_delay(setup, tier);
    return (delay > 65535) ? 32'hFFFF : 32'(delay);
  endfunction

  function automatic logic region_legal(int region);
    return (region == 256) || (region == 512) || (region == 1024) || (region == 2048);
  endfunction

  function automatic int expected_cause(bench_plan_t setup);
    int rows;
    int regions;
    if ((setup.decim < 1) || (setup.decim > 8)) return CODE_DECIM;
    if ((setup.tiers < 1) || (setup.tiers > TIERS)) return CODE_TIERS;
    for (int k = 0; k < setup.tiers; k++) begin
      if ((setup.ndm[k] % 16 != 0) || (setup.ndm[k] < 16) || (setup.ndm[k] > NDM_MAX)) begin
        return CODE_NDM;
      end
    end
    rows = 0;
    for (int k = 0; k < setup.tiers; k++) rows += setup.ndm[k];
    if (rows > NDM_MAX) return CODE_ROWS;
    regions = 0;
    for (int k = 0; k < setup.tiers; k++) begin
      if (!region_legal(setup.region[k])) return CODE_REGION;
      regions += setup.region[k];
    end
    if (regions > LINE) return CODE_REGION;
    if ((setup.norm_shift < 1) || (setup.norm_shift > 12)) return CODE_NORM;
    for (int k = 0; k < setup.tiers; k++) begin
      if (largest_delay(setup, k) + MARGIN > longint'(setup.region[k])) return CODE_DELAY;
    end
    return CODE_NONE;
  endfunction

  // A legal plan of the given tiers: rows and regions split at random, every
  // delay within its region for the current COEF_max only by chance
  function automatic bench_plan_t random_plan(int tiers);
    bench_plan_t setup;
    int          groups;
    int          total;
    setup.tiers      = tiers;
    setup.decim      = $urandom_range(1, 8);
    setup.norm_shift = $urandom_range(1, 12);
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      setup.ndm[k]    = $urandom_range(0, 2047);
      setup.dm0[k]    = $urandom_range(0, 65535);
      setup.region[k] = $urandom_range(0, 4095);
    end
    groups = $urandom_range(tiers, NDM_MAX / 16);
    for (int k = 0; k < tiers; k++) setup.ndm[k] = 16;
    for (int group = tiers; group < groups; group++) begin
      int k;
      k = $urandom_range(0, tiers - 1);
      setup.ndm[k] += 16;
    end
    for (int k = 0; k < tiers; k++) begin
      setup.region[k] = 256;
      setup.dm0[k] = $urandom_range(0, ($urandom_range(0, 3) == 0) ? 65535 : 2000);
    end
    total = 256 * tiers;
    for (int step = 0; step < 6; step++) begin
      int k;
      k = $urandom_range(0, tiers - 1);
      if ((setup.region[k] < LINE) && (total + setup.region[k] <= LINE)) begin
        total += setup.region[k];
        setup.region[k] *= 2;
      end
    end
    return setup;
  endfunction

  // Largest COEF_max for which every planned tier fits its region
  function automatic longint coef_bound(bench_plan_t setup);
    longint bound;
    bound = COEF_LIMIT;
    for (int k = 0; k < setup.tiers; k++) begin
      longint last;
      longint limit;
      longint region;
      last   = longint'(setup.dm0[k]) + longint'(setup.ndm[k]) - 1;
      region = longint'(setup.region[k]);
      if (last <= 0) continue;
      limit = (((region - MARGIN) << 16) + 32767) / last;
      while ((limit > 0) && (((limit * last + 32768) >>> 16) + MARGIN > region)) limit--;
      if (limit < bound) bound = limit;
    end
    return bound;
  endfunction

  // Coefficient whose delay at the given last trial is exactly delay
  function automatic longint coef_for(longint delay, longint last);
    longint coef;
    coef = (delay << 16) / last;
    while (((coef * last + 32768) >>> 16) < delay) coef++;
    while (((coef * last + 32768) >>> 16) > delay) coef--;
    return coef;
  endfunction

  // ==========================================================================
  // ACCESS
  // ==========================================================================
  // Field bits of each tier word, from the interface specification
  function automatic logic [31:0] tier_word_bits(int word);
    unique case (word % 4)
      0: return (word == 0) ? 32'h7 : 32'h7FF;
      1: return (word == 1) ? 32'h0 : 32'hFFFF;
      2: return 32'hFFF;
      default: return 32'h0;
    endcase
  endfunction

  task automatic wait_pending();
    int count;
    count = 0;
    while (!plan_pending && (count < 5000)) begin
      tick();
      count++;
    end
    if (!plan_pending) fail("o_plan_pending never rose");
  endtask

  task automatic read_counter(int index, output logic [31:0] value);
    rd_resp(A_CNT + 12'(4 * index), value);
  endtask

  // Words above the new largest value are lowered first
  task automatic set_coef_max(longint value);
    int chan;
    chan = $urandom_range(0, NCHAN - 1);
    for (int other = 0; other < NCHAN; other++) begin
      if ((other != chan) && (coef_words[other] > value)) begin
        coef_words[other] = longint'($urandom_range(0, 32'(value)));
        wr(A_COEF + 12'(4 * other), 32'(coef_words[other]));
      end
    end
    coef_words[chan] = value;
    coef_max = value;
    wr(A_COEF + 12'(4 * chan), 32'(value));
  endtask

  task automatic write_plan(bench_plan_t setup);
    wr(A_NDM, 32'(setup.ndm[0]));
    wr(A_DM0, 32'(setup.dm0[0]));
    wr(A_DECIM, 32'(setup.decim));
    wr(A_NORM, 32'h3000_0000 | 32'(setup.norm_shift));
    wr(A_PLAN_TIERS, 32'(setup.tiers));
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      wr(tier_addr(k, OFFSET_REGION), 32'(setup.region[k]));
      if (k > 0) begin
        wr(tier_addr(k, OFFSET_NDM), 32'(setup.ndm[k]));
        wr(tier_addr(k, OFFSET_DM0), 32'(setup.dm0[k]));
      end
    end
  endtask

  task automatic check_delays(bench_plan_t setup);
    rd_check(A_MAX_DELAY, delay_register(setup, 0), "MAX_DELAY");
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      string name;
      name = $sformatf("TIER_MAX_DELAY_%0d", k);
      rd_check(tier_addr(k, OFFSET_MAX_DELAY), delay_register(setup, k), name);
    end
  endtask

  // Tier fields at o_plan: the layout is formed by validation, the rest
  // follows the registers
  task automatic check_plan(bench_plan_t setup, logic formed);
    int row_base;
    int region_base;
    check32("o_plan.tiers", 32'(plan.tiers), 32'(setup.tiers));
    check32("o_plan.ndm", 32'(plan.ndm), 32'(setup.ndm[0]));
    check32("o_plan.dm0", 32'(plan.dm0), 32'(setup.dm0[0]));
    row_base = 0;
    region_base = 0;
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      tier_plan_t got;
      got = plan.tier[k];
      if (k < setup.tiers) begin
        check32($sformatf("o_plan.tier[%0d].ndm", k), 32'(got.ndm), 32'(setup.ndm[k]));
        check32($sformatf("o_plan.tier[%0d].dm0", k), 32'(got.dm0), 32'(setup.dm0[k]));
        check32($sformatf("o_plan.tier[%0d].region", k), 32'(got.region), 32'(setup.region[k]));
        if (formed) begin
          longint delay;
          delay = largest_delay(setup, k);
          check32($sformatf("o_plan.tier[%0d].max_delay", k), 32'(got.max_delay), 32'(delay));
          check32($sformatf("o_plan.tier[%0d].row_base", k), 32'(got.row_base), 32'(row_base));
          check32($sformatf("o_plan.tier[%0d].word_base", k), 32'(got.word_base),
                  32'(region_base / 4));
        end
      end else if (got != '0) begin
        fail($sformatf("o_plan.tier[%0d] of a tier beyond PLAN_TIERS is not zero", k));
      end
      row_base += setup.ndm[k];
      region_base += setup.region[k];
    end
    if (formed) begin
      check32("o_plan.max_delay", 32'(plan.max_delay), 32'(largest_delay(setup, 0)));
    end
  endtask

  // Apply, check the result against the bench's own cause and delays, and
  // switch an accepted plan as the units would
  task automatic apply_check(bench_plan_t setup, string what);
    logic [31:0] status;
    logic [31:0] refused_before;
    logic [31:0] applied_before;
    logic [31:0] value;
    int          cause;
    int          tries;
    test_name = what;
    cause = expected_cause(setup);
    write_plan(setup);
    read_counter(C_PLAN_REFUSED, refused_before);
    read_counter(C_PLAN_APPLIED, applied_before);
    wr(A_CTRL, 32'h1);
    apply_cycle = u_axil.write_taken_cycle;
    tries = 0;
    do begin
      rd_resp(A_STATUS, status);
      tries++;
    end while (status[ST_BUSY] && !status[ST_PENDING] && (tries < 2000));
    check_delays(setup);
    if (cause == CODE_NONE) begin
      check32("STATUS of an accepted plan", status & 32'hF7,
              (32'(1) << ST_BUSY) | (32'(1) << ST_PENDING));
      if (!plan_pending) fail("o_plan_pending low for an accepted plan");
      check_plan(setup, 1'b1);
      begin
        longint latency;
        latency = pending_cycle - apply_cycle;
        if ((latency_low[setup.tiers] == 0) || (latency < latency_low[setup.tiers])) begin
          latency_low[setup.tiers] = latency;
        end
        if (latency > latency_high[setup.tiers]) latency_high[setup.tiers] = latency;
      end
      tick($urandom_range(1, 10));
      plan_taken = 1'b1;
      tick();
      plan_taken = 1'b0;
      tick($urandom_range(1, 10));
      plan_done = 1'b1;
      tick();
      plan_done = 1'b0;
      rd_resp(A_STATUS, status);
      check32("STATUS after the switch", status & 32'hFF, 32'h8);
      read_counter(C_PLAN_APPLIED, value);
      check32("PLAN_APPLIED", value, applied_before + 1);
    end else begin
      check32("STATUS of a refused plan", status & 32'hF7,
              (32'(1) << ST_PLAN_ERR) | (32'(cause) << 4));
      read_counter(C_PLAN_REFUSED, value);
      check32("PLAN_REFUSED", value, refused_before + 1);
      if (plan_pending) fail("a refused plan is pending");
    end
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_reset_and_map();
    logic [31:0] value;
    test_name = "reset values and map";
    rd_check(A_BUILD, {16'(NDM_MAX), 2'(TIERS - 1), 2'b00, 12'(NCHAN)}, "BUILD");
    rd_check(A_STATUS, 32'h0, "STATUS");
    rd_check(A_PLAN_TIERS, 32'h1, "PLAN_TIERS");
    rd_check(tier_addr(0, OFFSET_DM0), 32'h0, "reserved word");
    rd_check(tier_addr(0, OFFSET_REGION), 32'd2048, "PLAN_REGION_0");
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      rd_check(tier_addr(k, OFFSET_MAX_DELAY), 32'h0, $sformatf("TIER_MAX_DELAY_%0d", k));
      if (k > 0) begin
        rd_check(tier_addr(k, OFFSET_NDM), 32'h0, $sformatf("PLAN_NDM_%0d", k));
        rd_check(tier_addr(k, OFFSET_DM0), 32'h0, $sformatf("PLAN_DM0_%0d", k));
        rd_check(tier_addr(k, OFFSET_REGION), 32'h0, $sformatf("PLAN_REGION_%0d", k));
      end
    end
    check32("o_plan.tiers after reset", 32'(plan.tiers), 32'h1);
    check32("o_plan.tier[0].region after reset", 32'(plan.tier[0].region), 32'd2048);
    for (int k = 1; k < TIERS_LIMIT; k++) begin
      if (plan.tier[k] != '0) fail($sformatf("o_plan.tier[%0d] not zero after reset", k));
    end

    // Beyond the tier block, and the four-beam words
    foreach (DECODE_HOLES[index]) begin
      rd_resp(DECODE_HOLES[index], value, DECERR);
      check32("DECERR read", value, 32'h0);
      wr(DECODE_HOLES[index], 32'hFFFF_FFFF, DECERR);
    end
  endtask

  task automatic test_access();
    logic [11:0] addr;
    logic [31:0] bits;
    logic [31:0] value;
    logic [31:0] pattern;
    test_name = "tier block access";
    for (int word = 0; word < 16; word++) begin
      addr = A_PLAN_TIERS + 12'(4 * word);
      bits = tier_word_bits(word);
      wr(addr, 32'hFFFF_FFFF);
      rd_check(addr, bits, "all ones");
      wr(addr, 32'h0);
      rd_check(addr, 32'h0, "all zeros");
      pattern = $urandom;
      wr(addr, pattern);
      rd_check(addr, pattern & bits, "pattern");
      for (int rep = 0; rep < 3; rep++) begin
        logic [ 3:0] strb;
        logic [31:0] strobe_bits;
        rd_resp(addr, value);
        strb = 4'($urandom);
        strobe_bits = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        pattern = $urandom;
        wr(addr, pattern, OKAY, strb);
        value = ((value & ~strobe_bits) | (pattern & strobe_bits)) & bits;
        rd_check(addr, value, "strobes");
      end
    end

    // The read-only words stay zero before any validation
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      rd_check(tier_addr(k, OFFSET_MAX_DELAY), 32'h0, "read-only word after writes");
    end
    rd_check(tier_addr(0, OFFSET_DM0), 32'h0, "reserved word after writes");

    // o_plan shows the tiers below PLAN_TIERS only
    test_name = "tier fields at o_plan";
    for (int tiers = 0; tiers < 8; tiers++) begin
      bench_plan_t setup;
      setup = random_plan(4);
      setup.tiers = tiers;
      write_plan(setup);
      check_plan(setup, 1'b0);
    end
  endtask

  task automatic test_busy_refusal();
    bench_plan_t        setup;
    logic        [31:0] refused_before;
    logic        [31:0] value;
    logic        [31:0] previous       [16];
    int                 refusals;
    test_name = "tier block while busy";
    set_coef_max(1000);
    setup = random_plan(4);
    setup.decim = 1;
    for (int k = 0; k < TIERS_LIMIT; k++) setup.dm0[k] = $urandom_range(0, 100);
    write_plan(setup);
    for (int word = 0; word < 16; word++) rd_resp(A_PLAN_TIERS + 12'(4 * word), previous[word]);
    read_counter(C_REG_REFUSED, refused_before);
    wr(A_CTRL, 32'h1);
    // During validation
    wr(tier_addr(2, OFFSET_NDM), 32'h0, SLVERR);
    refusals = 1;
    wait_pending();
    // While pending, every read-write word refused and the read-only ones taken
    for (int word = 0; word < 16; word++) begin
      logic read_only;
      read_only = (tier_word_bits(word) == 32'h0) || (word % 4 == 3);
      wr(A_PLAN_TIERS + 12'(4 * word), ~previous[word], read_only ? OKAY : SLVERR);
      if (!read_only) refusals++;
    end
    for (int word = 0; word < 16; word++) begin
      if (word % 4 != 3) begin
        rd_check(A_PLAN_TIERS + 12'(4 * word), previous[word], "after refused writes");
      end
    end
    read_counter(C_REG_REFUSED, value);
    check32("REG_REFUSED", value, refused_before + 32'(refusals));
    check_plan(setup, 1'b1);
    plan_taken = 1'b1;
    tick();
    plan_taken = 1'b0;
    tick(3);
    plan_done = 1'b1;
    tick();
    plan_done = 1'b0;
    wr(tier_addr(2, OFFSET_NDM), 32'd32, OKAY);
    rd_check(tier_addr(2, OFFSET_NDM), 32'd32, "write after the switch");
  endtask

  // Directed causes: each with a later cause present, to check the order
  task automatic test_causes();
    bench_plan_t base;
    bench_plan_t setup;
    base.tiers = 4;
    base.decim = 1;
    base.norm_shift = 6;
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      base.ndm[k] = NDM_MAX / 4;
      base.dm0[k] = 16 * k;
    end
    base.region = '{256, 256, 512, 1024};
    set_coef_max(16384);
    setup = base;
    apply_check(setup, "legal four-tier plan");

    setup = base;
    setup.decim = 0;
    setup.tiers = 0;
    apply_check(setup, "DECIM before TIERS");
    foreach (TIER_COUNTS_BAD[index]) begin
      setup = base;
      setup.tiers = TIER_COUNTS_BAD[index];
      setup.ndm[1] = 24;
      apply_check(setup, $sformatf("PLAN_TIERS %0d before NDM", TIER_COUNTS_BAD[index]));
    end

    for (int k = 0; k < TIERS_LIMIT; k++) begin
      foreach (NDM_BAD[index]) begin
        setup = base;
        setup.ndm[k] = (NDM_BAD[index] < 0) ? NDM_MAX + 16 : NDM_BAD[index];
        setup.region[3] = 300;
        apply_check(setup, $sformatf("NDM_%0d of %0d before REGION", k, setup.ndm[k]));
      end
    end
    setup = base;
    setup.tiers = 3;
    setup.ndm[3] = 5;
    setup.region[3] = 7;
    apply_check(setup, "bad fields of a tier beyond PLAN_TIERS ignored");

    setup = base;
    setup.ndm[3] += 16;
    setup.region[0] = 300;
    apply_check(setup, "ROWS before REGION");
    setup = base;
    setup.tiers = 2;
    setup.ndm[0] = NDM_MAX - 16;
    setup.ndm[1] = 32;
    apply_check(setup, "ROWS of two tiers");

    for (int k = 0; k < TIERS_LIMIT; k++) begin
      foreach (REGION_BAD[index]) begin
        setup = base;
        setup.region[k] = REGION_BAD[index];
        setup.norm_shift = 0;
        apply_check(setup, $sformatf("REGION_%0d of %0d before NORM", k, REGION_BAD[index]));
      end
    end
    setup = base;
    setup.region = '{1024, 1024, 256, 256};
    apply_check(setup, "regions over 2048");
    setup = base;
    setup.tiers = 1;
    setup.region[0] = 2048;
    apply_check(setup, "one tier of 2048");
    setup = base;
    setup.tiers = 2;
    setup.region[0] = 2048;
    apply_check(setup, "two tiers of 2048 and 256");

    setup = base;
    setup.norm_shift = 13;
    setup.dm0[3] = 60000;
    apply_check(setup, "NORM before DELAY");
  endtask

  // Each tier at its delay limit and one over, the others far below
  task automatic test_delay_limits();
    bench_plan_t setup;
    setup.tiers = 4;
    setup.decim = 2;
    setup.norm_shift = 6;
    setup.region = '{256, 256, 512, 1024};
    for (int k = 0; k < TIERS_LIMIT; k++) setup.ndm[k] = NDM_MAX / 4;
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      longint last;
      for (int j = 0; j < TIERS_LIMIT; j++) setup.dm0[j] = 0;
      setup.dm0[k] = 4000;
      last = longint'(setup.dm0[k]) + longint'(setup.ndm[k]) - 1;
      set_coef_max(coef_for(longint'(setup.region[k]) - MARGIN, last));
      apply_check(setup, $sformatf("tier %0d at its delay limit", k));
      set_coef_max(coef_for(longint'(setup.region[k]) - MARGIN + 1, last));
      apply_check(setup, $sformatf("tier %0d one over its delay limit", k));
    end

    // A delay that saturates the register, and a tier with no trials
    setup.dm0 = '{0, 0, 0, 65535};
    set_coef_max(COEF_LIMIT);
    apply_check(setup, "saturating delay");
    setup.tiers  = 2;
    setup.ndm[1] = 0;
    setup.dm0[1] = 0;
    apply_check(setup, "tier of no trials");
  endtask

  task automatic test_status();
    logic [31:0] value;
    logic [31:0] expected;
    test_name = "STATUS per tier";
    for (int pattern = 0; pattern < 32; pattern++) begin
      blank = 4'(pattern);
      storm = 1'(pattern >> 4);
      rd_resp(A_STATUS, value);
      expected = (32'(pattern % 16) << 20) | (32'(pattern >= 16) << 9) |
          (32'(pattern % 16 != 0) << 10);
      check32("STATUS storm and blank bits", value & 32'h00FF_0600, expected);
    end
    blank = '0;
    storm = '0;
  endtask

  task automatic test_random_plans(int count);
    int causes[16];
    foreach (causes[code]) causes[code] = 0;
    for (int index = 0; index < count; index++) begin
      bench_plan_t setup;
      longint      bound;
      int          tier;
      int          fault;
      setup = random_plan($urandom_range(1, 4));
      bound = coef_bound(setup);
      tier  = $urandom_range(0, 3);
      fault = $urandom_range(0, 9);
      unique case (fault)
        0: setup.tiers = $urandom_range(0, 7);
        1: setup.ndm[tier] = $urandom_range(0, 2047);
        2: setup.ndm[tier] += 16;
        3: setup.region[tier] = 1 << $urandom_range(7, 11);
        4: setup.decim = $urandom_range(0, 15);
        5: setup.norm_shift = $urandom_range(0, 15);
        6: bound = bound + longint'($urandom_range(1, 100));
        default: ;
      endcase
      if (bound > COEF_LIMIT) bound = COEF_LIMIT;
      set_coef_max(($urandom_range(0, 3) == 0) ? bound : longint'($urandom_range(0, 32'(bound))));
      causes[expected_cause(setup)]++;
      apply_check(setup, $sformatf("random plan %0d", index));
    end
    $display("tb_regs: random plans accepted %0d, refused by DELAY %0d, DECIM %0d, NDM %0d",
             causes[CODE_NONE], causes[CODE_DELAY], causes[CODE_DECIM], causes[CODE_NDM]);
    $display("tb_regs: random plans refused by NORM %0d, ROWS %0d, REGION %0d, TIERS %0d",
             causes[CODE_NORM], causes[CODE_ROWS], causes[CODE_REGION], causes[CODE_TIERS]);
  endtask

  // The example plan of the interface specification
  task automatic test_example_plan();
    bench_plan_t setup;
    setup.tiers = 4;
    setup.decim = 1;
    setup.norm_shift = 6;
    setup.region = '{256, 256, 512, 1024};
    setup.ndm = '{160, 80, 240, 480};
    setup.dm0 = '{0, 80, 80, 160};
    set_coef_max(102220);
    apply_check(setup, "example plan");
    for (int k = 0; k < TIERS_LIMIT; k++) begin
      $display("tb_regs: example plan tier %0d largest delay %0d, reach %0d decimated samples", k,
               largest_delay(setup, k), largest_delay(setup, k) << k);
    end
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
    storm = '0;
    blank = '0;
    foreach (latency_low[tiers]) begin
      latency_low[tiers]  = 0;
      latency_high[tiers] = 0;
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 1019 + NCHAN + 7));
    wait (i_start);
    @(negedge i_clk);
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    tick();

    $display("tb_regs: TIERS=4 NCHAN=%0d reset_and_map", NCHAN);
    test_reset_and_map();
    for (int chan = 0; chan < NCHAN; chan++) begin
      coef_words[chan] = longint'($urandom_range(0, 255));
      wr(A_COEF + 12'(4 * chan), 32'(coef_words[chan]));
    end
    set_coef_max(255);
    for (int word = 0; word < NPLAN_WORDS; word++) wr(PLAN_ADDR[word], PLAN_DATA[word]);
    $display("tb_regs: TIERS=4 NCHAN=%0d access", NCHAN);
    test_access();
    $display("tb_regs: TIERS=4 NCHAN=%0d status", NCHAN);
    test_status();
    $display("tb_regs: TIERS=4 NCHAN=%0d busy_refusal", NCHAN);
    test_busy_refusal();
    $display("tb_regs: TIERS=4 NCHAN=%0d causes", NCHAN);
    test_causes();
    $display("tb_regs: TIERS=4 NCHAN=%0d delay_limits", NCHAN);
    test_delay_limits();
    if (NDM_MAX >= 960) begin
      $display("tb_regs: TIERS=4 NCHAN=%0d example_plan", NCHAN);
      test_example_plan();
    end
    $display("tb_regs: TIERS=4 NCHAN=%0d random_plans", NCHAN);
    test_random_plans((NCHAN > 64) ? 40 : 150);
    test_name = "validation time";
    for (int tiers = 1; tiers <= TIERS; tiers++) begin
      $display(
          "tb_regs: TIERS=4 NCHAN=%0d plans of %0d tiers pending %0d to %0d cycles after APPLY",
          NCHAN, tiers, latency_low[tiers], latency_high[tiers]);
      if ((latency_low[tiers] == 0) || (latency_high[tiers] != latency_low[tiers])) begin
        fail($sformatf("no fixed validation time measured for %0d tiers", tiers));
      end else begin
        check32($sformatf("validation time of %0d tiers over one tier", tiers),
                32'(latency_low[tiers] - latency_low[1]), 32'(TIER_CYCLES * (tiers - 1)));
      end
    end
    $display("tb_regs: TIERS=4 NCHAN=%0d NDM_MAX=%0d finished with %0d errors", NCHAN, NDM_MAX,
             errors);
    o_done = 1'b1;
  end

endmodule
