// Tier block reset values read in the first cycle after reset, included in the body of tb_top.

// ==========================================================================
// HELPERS
// ==========================================================================
localparam logic [31:0] TIER_COEF_ONE = 32'h0001_0000;  // one sample per DM step

function automatic logic [31:0] tier_reset_value(input logic [11:0] addr);
  if (addr == REG_PLAN_TIERS) return 1;
  if (addr == REG_TIER_BASE + 12'(TIER_REGION)) return DEPTH;
  return 0;
endfunction

// Every RW word of the tier block away from its reset value, and the largest
// delays formed by a plan that DELAY refuses: 20, 1,015, 2,015 and 3,015
task automatic tier_dirty_block();
  logic [31:0] status;
  for (int c = 0; c < NCHAN; c++) u_harness.u_axil.write_ok(coef_addr(c), TIER_COEF_ONE);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 5);
  u_harness.u_axil.write_ok(REG_PLAN_TIERS, 4);
  u_harness.u_axil.write_ok(REG_TIER_BASE + 12'(TIER_REGION), 256);
  for (int tier = 1; tier < TIERS; tier++) begin
    u_harness.u_axil.write_ok(tier_addr(tier, TIER_NDM), 16);
    u_harness.u_axil.write_ok(tier_addr(tier, TIER_DM0), 32'(1000 * tier));
    u_harness.u_axil.write_ok(tier_addr(tier, TIER_REGION),
                              tier == 3 ? 1024 : tier == 2 ? 512 : 256);
  end
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  wait_not_busy(status);
  if (!status[STATUS_PLAN_ERR] || status[STATUS_CAUSE_LSB+:4] !== CAUSE_DELAY)
    fail($sformatf("dirtying plan: STATUS 0x%08h, expected PLAN_ERR with cause DELAY", status));
  expect_reg(tier_addr(0, TIER_MAX_DELAY), 20, '1);
  for (int tier = 1; tier < TIERS; tier++)
    expect_reg(tier_addr(tier, TIER_MAX_DELAY), 32'(1000 * tier + 15), '1);
endtask

// ==========================================================================
// READ-ONLY WORDS
// ==========================================================================
// Writes to the largest delays and to 0x804 answer OKAY and change nothing
task automatic tier_read_only_writes();
  for (int tier = 0; tier < TIERS; tier++) begin
    write_expect(tier_addr(tier, TIER_MAX_DELAY), 32'hFFFF_FFFF, RESP_OKAY);
    expect_reg(tier_addr(tier, TIER_MAX_DELAY), tier == 0 ? 20 : 32'(1000 * tier + 15), '1);
  end
  write_expect(REG_TIER_BASE + 12'(TIER_DM0), 32'hFFFF_FFFF, RESP_OKAY);
  expect_reg(REG_TIER_BASE + 12'(TIER_DM0), 0, '1);
  expect_reg(REG_PLAN_DM0, 5, '1);
endtask

// ==========================================================================
// FIRST READ AFTER RESET
// ==========================================================================
// One reset per word, each read offered in the first cycle after reset
task automatic run_tier_first_reads();
  logic   [11:0] addr;
  logic   [31:0] data;
  logic   [31:0] expected;
  logic   [ 1:0] resp;
  longint        released;
  if (TIERS == 1) begin
    fail("the tier block exists only at TIERS = 4");
    return;
  end
  for (int word = 0; word < TIERS * TIER_STRIDE; word += 4) begin
    addr = REG_TIER_BASE + 12'(word);
    expected = tier_reset_value(addr);
    tier_dirty_block();
    if (word == 0) tier_read_only_writes();
    u_harness.apply_reset(RESET_CYCLES);
    released = u_harness.u_axil.cycle;
    u_harness.u_axil.read(addr, data, resp);
    if (resp !== RESP_OKAY || data !== expected)
      fail($sformatf(
           "read 0x%03h after reset: 0x%08h (response %0d), expected 0x%08h",
           addr,
           data,
           resp,
           expected
           ));
    if (u_harness.u_axil.read_taken_cycle - released != 1)
      fail($sformatf(
           "read 0x%03h offered in the first cycle after reset was taken %0d cycles later",
           addr,
           u_harness.u_axil.read_taken_cycle - released
           ));
  end
  $display("tier block: %0d words read in the first cycle after reset", TIERS * TIER_STRIDE / 4);
endtask

// ==========================================================================
// BUILD WITHOUT TIERS
// ==========================================================================
// Every word of the tier block answers DECERR and reads zero, before and
// after a write of all ones, and the writes land nowhere else in the map
task automatic run_tier_block_absent();
  logic [11:0] neighbours[23];
  logic [31:0] saved[23];
  logic [31:0] data;
  logic [ 1:0] resp;
  logic [11:0] addr;
  if (TIERS > 1) begin
    fail("the tier block answers DECERR only in builds without tiers");
    return;
  end
  neighbours = '{
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_MAX_DELAY,
      REG_PLAN_NDM,
      REG_PLAN_DM0,
      REG_PLAN_DECIM,
      REG_PLAN_NORM,
      REG_PLAN_DEAD,
      REG_PLAN_SK,
      REG_PLAN_SK_BOUNDS,
      REG_PLAN_RFI,
      REG_PLAN_SNR,
      REG_PLAN_SNR_FLOOR,
      REG_PLAN_CLUS,
      REG_PLAN_SPAN,
      REG_PLAN_STORM,
      REG_FE_GAP,
      REG_FE_PERIOD,
      REG_FE_TIMEOUT,
      REG_FE_DST_IP,
      REG_FE_DST_PORT
  };
  foreach (neighbours[i]) read_value(neighbours[i], saved[i]);
  expect_reg(REG_BUILD, {16'(NDM_MAX), 16'(NCHAN)}, '1);

  for (int word = 0; word < TIERS_LIMIT * TIER_STRIDE; word += 4) begin
    addr = REG_TIER_BASE + 12'(word);
    for (int pass = 0; pass < 2; pass++) begin
      u_harness.u_axil.read(addr, data, resp);
      if (resp !== RESP_DECERR || data !== 0)
        fail($sformatf("read 0x%03h without tiers: 0x%08h, response %0d, expected zero with DECERR",
                       addr, data, resp));
      if (pass == 0) write_expect(addr, 32'hFFFF_FFFF, RESP_DECERR);
    end
  end

  foreach (neighbours[i]) expect_reg(neighbours[i], saved[i], '1);
  $display("tier block: %0d words answer DECERR and read zero", TIERS_LIMIT * TIER_STRIDE / 4);
endtask

// ==========================================================================
// VALIDATION TIME
// ==========================================================================
// Plans of one to four tiers, each refused for tier 0's delay, timed from the
// APPLY write to the plan error interrupt. Only the step between tier counts
// is specified exactly, so the one-tier time is the reference.
localparam int TIER_VALIDATION_STEP = 18;
localparam int TIER_VALIDATION_LIMIT = 2000;  // cycles

task automatic run_tier_validation_time();
  longint took[TIERS_LIMIT];
  longint start;
  logic   [31:0] status;
  if (TIERS == 1) begin
    fail("the tier block exists only at TIERS = 4");
    return;
  end

  // Plan setup
  for (int c = 0; c < NCHAN; c++) u_harness.u_axil.write_ok(coef_addr(c), TIER_COEF_ONE);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 3000);
  u_harness.u_axil.write_ok(REG_TIER_BASE + 12'(TIER_REGION), 256);
  for (int tier = 1; tier < TIERS; tier++) begin
    u_harness.u_axil.write_ok(tier_addr(tier, TIER_NDM), 16);
    u_harness.u_axil.write_ok(tier_addr(tier, TIER_DM0), 32'(8 * tier));
    u_harness.u_axil.write_ok(tier_addr(tier, TIER_REGION),
                              tier == 3 ? 1024 : tier == 2 ? 512 : 256);
  end
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_PLAN_ERROR));

  // One refusal per tier count
  for (int tiers = 1; tiers <= TIERS; tiers++) begin
    u_harness.u_axil.write_ok(REG_PLAN_TIERS, tiers);
    u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
    start = u_harness.u_axil.write_taken_cycle;
    if (u_harness.irq) fail($sformatf("%0d tiers: o_irq high before the APPLY response was taken", tiers));
    // Wait on falling edges, because the master's next access must start from one
    while (!u_harness.irq && u_harness.u_axil.cycle - start < TIER_VALIDATION_LIMIT)
      @(negedge u_harness.clk);
    took[tiers-1] = u_harness.u_axil.cycle - start;
    if (!u_harness.irq) fail($sformatf("%0d tiers: no plan error interrupt", tiers));
    wait_not_busy(status);
    if (!status[STATUS_PLAN_ERR] || status[STATUS_CAUSE_LSB+:4] !== CAUSE_DELAY)
      fail($sformatf("%0d tiers: STATUS 0x%08h, expected PLAN_ERR with cause DELAY", tiers, status));
    u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_PLAN_ERROR));
    $display("%0d tiers: plan error interrupt %0d cycles after the APPLY write", tiers,
             took[tiers-1]);
  end

  for (int tiers = 2; tiers <= TIERS; tiers++)
    if (took[tiers-1] - took[0] != TIER_VALIDATION_STEP * (tiers - 1))
      fail($sformatf(
           "%0d tiers validated %0d cycles after one tier, expected %0d",
           tiers,
           took[tiers-1] - took[0],
           TIER_VALIDATION_STEP * (tiers - 1)
           ));
endtask
