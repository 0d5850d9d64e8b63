// Plan validation at its limits, included in the body of tb_top after the register tests.

// ==========================================================================
// HELPERS
// ==========================================================================
localparam int LIMIT_POLLS = 50_000;

int limit_refused;

// Largest delay of the specification's validation formula, saturating
function automatic longint expected_delay(input logic [23:0] coef_max, input int dm0,
                                          input int ndm);
  longint delay;
  if (dm0 + ndm == 0) return 0;
  delay = (longint'(coef_max) * longint'(dm0 + ndm - 1) + 32768) >>> 16;
  return delay > 32'hFFFF ? 32'hFFFF : delay;
endfunction

task automatic wait_idle_status(output logic [31:0] status);
  int polls;
  polls = 0;
  do begin
    read_value(REG_STATUS, status);
    polls++;
  end while (status[STATUS_BUSY] && polls < LIMIT_POLLS);
  if (status[STATUS_BUSY]) fail("STATUS.BUSY did not clear");
endtask

task automatic wait_pending(output logic [31:0] status);
  int polls;
  polls = 0;
  do begin
    read_value(REG_STATUS, status);
    polls++;
  end while (status[STATUS_BUSY] && !status[STATUS_PENDING] && polls < LIMIT_POLLS);
endtask

// APPLY a plan that must be refused with this cause and largest delay
task automatic limit_refused_plan(input string name, input logic [3:0] cause,
                                  input longint max_delay);
  logic [31:0] status;
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  read_value(REG_STATUS, status);
  if (!status[STATUS_BUSY] || status[STATUS_PLAN_ERR] || status[STATUS_CAUSE_LSB+:4] != 0)
    fail($sformatf("plan %s: STATUS 0x%08h right after APPLY, BUSY alone expected", name, status));
  wait_idle_status(status);
  limit_refused++;
  if (!status[STATUS_PLAN_ERR] || status[STATUS_PENDING] || status[STATUS_CAUSE_LSB+:4] !== cause)
    fail($sformatf("plan %s: STATUS 0x%08h, expected PLAN_ERR with cause %0d", name, status, cause
         ));
  expect_reg(REG_MAX_DELAY, 32'(max_delay), 32'hFFFF);
  expect_reg(cnt_addr(CNT_PLAN_REFUSED), limit_refused, '1);
  u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'h7F);
  $display("plan limits: %s refused, MAX_DELAY %0d", name, max_delay);
endtask

// Feed spectra until a pending plan has switched. Meanwhile every COEF word
// is read back, so some reads meet the plan load of the dedispersion unit,
// and PLAN_APPLIED is cleared back to back, so one clear meets its event.
task automatic limit_switch(input string name, input int applied, input bit epoch,
                            input logic [31:0] pattern[]);
  logic [31:0] status;
  int polls;
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_PLAN_APPLIED));
  irq_high_cycles = 0;
  polls = 0;
  feed_run = 1;
  fork
    feed_spectra(100);
    begin
      do begin
        foreach (pattern[c]) begin
          expect_reg(coef_addr(c), pattern[c], 32'h00FF_FFFF);
          u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_PLAN_APPLIED));
        end
        read_value(REG_STATUS, status);
        polls++;
      end while (status[STATUS_BUSY] && polls < LIMIT_POLLS);
      feed_run = 0;
    end
  join
  if (status[STATUS_PLAN_ERR] || status[STATUS_PENDING] || !status[STATUS_ACTIVE] ||
      status[STATUS_BUSY] || status[STATUS_EPOCH] !== epoch)
    fail($sformatf("plan %s: STATUS 0x%08h after the switch", name, status));
  expect_reg(cnt_addr(CNT_PLAN_APPLIED), applied, '1);
  if (irq_high_cycles == 0) fail($sformatf("plan %s: PLAN_APPLIED lost to a W1C clear", name));
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 0);
  u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'h7F);
  $display("plan limits: %s switched, o_irq high for %0d cycles", name, irq_high_cycles);
endtask

// ==========================================================================
// LARGEST DELAY
// ==========================================================================
task automatic test_limit_delay();
  logic [11:0] last_coef;
  last_coef = coef_addr(NCHAN - 1);

  // DM0 + NDM of zero gives 0 whatever COEF holds
  u_harness.u_axil.write_ok(coef_addr(0), 32'h00FF_FFFF);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 0);
  limit_refused_plan("NDM 0 at DM0 0", CAUSE_NDM, 0);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);
  u_harness.u_axil.write_ok(coef_addr(0), 0);

  // Updated by a plan refused for another cause
  u_harness.u_axil.write_ok(coef_addr(0), 32'h0001_0000);
  u_harness.u_axil.write_ok(REG_PLAN_DECIM, 0);
  limit_refused_plan("DECIM 0 with delay 15", CAUSE_DECIM, expected_delay(24'h01_0000, 0, 16));
  u_harness.u_axil.write_ok(REG_PLAN_DECIM, 1);
  u_harness.u_axil.write_ok(coef_addr(0), 0);

  // Delays past 16 bits, where a wrapped sum would look small
  u_harness.u_axil.write_ok(last_coef, 32'h0001_0000);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 65_521);
  limit_refused_plan("delay 65536", CAUSE_DELAY, expected_delay(24'h01_0000, 65_521, 16));
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 65_535);
  limit_refused_plan("delay 65550", CAUSE_DELAY, expected_delay(24'h01_0000, 65_535, 16));
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 65_520);
  limit_refused_plan("delay 65535", CAUSE_DELAY, expected_delay(24'h01_0000, 65_520, 16));
  u_harness.u_axil.write_ok(last_coef, 32'h00FF_FFFF);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 65_535);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, NDM_MAX);
  limit_refused_plan("largest COEF, DM0 and NDM", CAUSE_DELAY,
                     expected_delay(24'hFF_FFFF, 65_535, NDM_MAX));
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 0);
  u_harness.u_axil.write_ok(last_coef, 0);
endtask

// ==========================================================================
// CAUSES NOT COVERED BY THE REGISTER TESTS
// ==========================================================================
task automatic test_limit_causes();
  logic [31:0] status;
  logic [1:0] resp;
  logic [31:0] rates[4];
  rates = '{32'h0004_0800, 32'h0504_0800, 32'h0B04_0800, 32'h0F04_0800};

  foreach (rates[i]) begin
    u_harness.u_axil.write_ok(REG_PLAN_SNR, rates[i]);
    limit_refused_plan($sformatf("SNR_RATE %0d", rates[i][27:24]), CAUSE_RATE, 0);
  end

  // Priority around RATE
  u_harness.u_axil.write_ok(REG_PLAN_SNR, 32'h0504_0800);
  u_harness.u_axil.write_ok(REG_PLAN_SPAN, 0);
  limit_refused_plan("WINDOW before RATE", CAUSE_WINDOW, 0);
  u_harness.u_axil.write_ok(REG_PLAN_SPAN, 256);
  u_harness.u_axil.write_ok(coef_addr(NCHAN - 1), COEF_DELAY_2041);
  limit_refused_plan("RATE before DELAY", CAUSE_RATE, 2041);
  u_harness.u_axil.write_ok(coef_addr(NCHAN - 1), 0);
  u_harness.u_axil.write_ok(REG_PLAN_SNR, 32'h0604_0800);

  // NDM beyond the build in the high bits of its field
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 32'h0000_0410);
  limit_refused_plan("NDM 1040", CAUSE_NDM, 0);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 32'h0000_07F0);
  limit_refused_plan("NDM 2032", CAUSE_NDM, 0);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);

  // SPAN_MAX one below the widest W
  u_harness.u_axil.write_ok(REG_PLAN_CLUS, 32'h0004_00FF);
  u_harness.u_axil.write_ok(REG_PLAN_SPAN, 254);
  limit_refused_plan("SPAN_MAX 254 below W 255", CAUSE_WINDOW, 0);
  u_harness.u_axil.write_ok(REG_PLAN_CLUS, 32'h0004_0008);
  u_harness.u_axil.write_ok(REG_PLAN_SPAN, 256);

  // CTRL without its low strobe neither applies nor clears, and PLAN_ERR stays
  u_harness.u_axil.write_skew(REG_CTRL, 32'h0000_0003, 4'b1110, 0, resp);
  if (resp !== RESP_OKAY) fail($sformatf("CTRL without wstrb[0]: response %0d", resp));
  read_value(REG_STATUS, status);
  if (status[STATUS_BUSY] || !status[STATUS_PLAN_ERR] || status[STATUS_CAUSE_LSB+:4] !== CAUSE_WINDOW)
    fail($sformatf("STATUS 0x%08h after CTRL without wstrb[0]", status));
  expect_reg(cnt_addr(CNT_PLAN_REFUSED), limit_refused, '1);
endtask

// ==========================================================================
// ACCEPTED PLANS AT THEIR LIMITS
// ==========================================================================
// Plan A takes the top of every range and the deepest delay at NDM_MAX
// trials. While it is busy the writes the specification lets through and
// those it refuses are tried, and COEF is read during validation.
task automatic test_limit_accept();
  logic [31:0] status;
  logic [31:0] data;
  logic [1:0] resp;
  logic [23:0] coef_deep;
  logic [31:0] pattern[];
  int refused_now;

  coef_deep = 24'((64'd2040 * 64'd65536) / 64'(NDM_MAX - 1));
  if (expected_delay(coef_deep, 0, NDM_MAX) != 2040) fail("plan A COEF does not reach 2,040");
  pattern = new[NCHAN];
  foreach (pattern[c]) pattern[c] = (c == NCHAN - 1) ? 32'(coef_deep) : 32'(c + 1);
  foreach (pattern[c]) u_harness.u_axil.write_ok(coef_addr(c), pattern[c]);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, NDM_MAX);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 0);
  u_harness.u_axil.write_ok(REG_PLAN_DECIM, 8);
  u_harness.u_axil.write_ok(REG_PLAN_NORM, 32'h3000_000C);
  u_harness.u_axil.write_ok(REG_PLAN_SK, 32'h0000_0104);
  u_harness.u_axil.write_ok(REG_PLAN_SK_BOUNDS, 32'h1000_1000);
  u_harness.u_axil.write_ok(REG_PLAN_SNR, 32'h0A04_0800);
  u_harness.u_axil.write_ok(REG_PLAN_CLUS, 32'h0004_00FF);
  u_harness.u_axil.write_ok(REG_PLAN_SPAN, 255);
  u_harness.u_axil.write_ok(REG_PLAN_STORM, 32'h0001_0040);

  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  read_value(REG_STATUS, status);
  if (!status[STATUS_BUSY] || status[STATUS_PLAN_ERR] || status[STATUS_CAUSE_LSB+:4] != 0)
    fail($sformatf("plan A: STATUS 0x%08h after APPLY, BUSY without PLAN_ERR or CAUSE expected",
                   status));

  // COEF read while validation scans it
  foreach (pattern[c]) expect_reg(coef_addr(c), pattern[c], 32'h00FF_FFFF);

  wait_pending(status);
  if (status[STATUS_PLAN_ERR] || !status[STATUS_PENDING])
    fail($sformatf("plan A: STATUS 0x%08h, expected PENDING", status));
  expect_reg(REG_MAX_DELAY, 2040, 32'hFFFF);

  // Refused while BUSY, words above NCHAN included
  read_value(cnt_addr(CNT_REG_REFUSED), data);
  refused_now = int'(data);
  if (NCHAN < NCHAN_LIMIT) begin
    write_expect(coef_addr(NCHAN), 32'h0000_0077, RESP_SLVERR);
    refused_now++;
  end
  write_expect(REG_MASK_BASE + 12'h1C, 32'hFFFF_FFFF, RESP_SLVERR);
  write_expect(REG_PLAN_STORM, 32'h0002_0010, RESP_SLVERR);
  refused_now += 2;
  expect_reg(cnt_addr(CNT_REG_REFUSED), refused_now, '1);
  expect_reg(REG_PLAN_STORM, 32'h0001_0040, '1);

  // Taken while BUSY
  write_expect(REG_FE_GAP, 32'h0000_0107, RESP_OKAY);
  expect_reg(REG_FE_GAP, 32'h0000_0107, '1);
  write_expect(REG_IRQ_ENABLE, 32'h0000_0001, RESP_OKAY);
  expect_reg(REG_IRQ_ENABLE, 32'h0000_0001, '1);
  write_expect(REG_CTRL, 32'(1 << CTRL_CNT_CLEAR), RESP_OKAY);
  expect_reg(cnt_addr(CNT_REG_REFUSED), 0, '1);
  expect_reg(cnt_addr(CNT_PLAN_REFUSED), 0, '1);
  limit_refused = 0;
  write_expect(REG_PLAN_DM0, 32'h0000_0001, RESP_SLVERR);
  expect_reg(cnt_addr(CNT_REG_REFUSED), 1, '1);
  write_expect(REG_FE_GAP, 32'h0000_0108, RESP_OKAY);
  read_value(REG_STATUS, status);
  if (!status[STATUS_BUSY] || !status[STATUS_PENDING])
    fail($sformatf("plan A: STATUS 0x%08h, still pending expected", status));

  limit_switch("A", 1, 1'b1, pattern);
  expect_reg(REG_PLAN_DM0, 0, '1);

  // Plan B takes the bottom of every range, with DM0 near its top
  foreach (pattern[c]) pattern[c] = (c == 0) ? 1 : 32'h0000_0100 - 32'(c);
  foreach (pattern[c]) u_harness.u_axil.write_ok(coef_addr(c), pattern[c]);
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 65_520);
  u_harness.u_axil.write_ok(REG_PLAN_DECIM, 1);
  u_harness.u_axil.write_ok(REG_PLAN_NORM, 32'h3000_0001);
  u_harness.u_axil.write_ok(REG_PLAN_SK, 32'h0000_0108);
  u_harness.u_axil.write_ok(REG_PLAN_SK_BOUNDS, 32'h0000_0000);
  u_harness.u_axil.write_ok(REG_PLAN_SNR, 32'h0604_0800);
  u_harness.u_axil.write_ok(REG_PLAN_CLUS, 32'h0000_0000);
  u_harness.u_axil.write_ok(REG_PLAN_SPAN, 1);
  u_harness.u_axil.write_ok(REG_PLAN_STORM, 32'h00FF_0000);
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  wait_pending(status);
  if (status[STATUS_PLAN_ERR])
    fail($sformatf("plan B: STATUS 0x%08h, refused", status));
  expect_reg(REG_MAX_DELAY, expected_delay(24'h00_00FF, 65_520, 16), 32'hFFFF);
  limit_switch("B", 2, 1'b0, pattern);
endtask


// ==========================================================================
// SEQUENCE
// ==========================================================================
task automatic run_plan_limits();
  limit_refused = 0;
  feed_count = 48'h0000_2000;
  first_cycle_access();
  restore_after_first_access();
  write_baseline_plan();
  test_limit_delay();
  $display("plan limits: largest delay done");
  test_limit_causes();
  $display("plan limits: causes done");
  test_limit_accept();
  $display("plan limits: accepted plans done");
endtask

// ==========================================================================
// RESET DURING A COEF WRITE
// ==========================================================================
// Both beats of a COEF write are taken and reset falls 0 to 3 cycles later,
// with the COEF port free. The write must land in every case, and no
// response may come. Reset lasts one cycle at offset 0 and three otherwise.
task automatic run_coef_reset();
  logic [31:0] value;
  int channel;
  first_cycle_access();
  restore_after_first_access();
  for (int offset = 0; offset < 4; offset++) begin
    channel = (5 * offset + 3) % NCHAN;
    value = 32'h00A5_0000 | 32'(offset << 8) | 32'(channel);
    u_harness.u_axil.write_ok(coef_addr(channel), 0);
    fork
      u_harness.u_axil.send_aw(coef_addr(channel), 0);
      u_harness.u_axil.send_w(value, 4'hF, 0);
    join
    if (u_harness.u_axil.aw_taken_cycle != u_harness.u_axil.w_taken_cycle)
      fail("COEF write beats not taken together");
    repeat (offset) @(negedge u_harness.clk);
    u_harness.rst_n = 1'b0;
    repeat (offset == 0 ? 1 : 3) @(negedge u_harness.clk);
    u_harness.rst_n = 1'b1;
    first_cycle_access();
    restore_after_first_access();
    expect_reg(coef_addr(channel), value, 32'h00FF_FFFF);
    $display("coef reset: reset %0d cycles after the write, COEF[%0d] checked", offset, channel);
  end
  expect_reg(REG_STATUS, 0, '1);

  // Reset in the middle of a validation, then a validation from reset values
  for (int c = 0; c < NCHAN; c++) u_harness.u_axil.write_ok(coef_addr(c), 32'(c + 1));
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  repeat (NCHAN / 2) @(negedge u_harness.clk);
  u_harness.rst_n = 1'b0;
  repeat (2) @(negedge u_harness.clk);
  u_harness.rst_n = 1'b1;
  first_cycle_access();
  check_reset_values();
  restore_after_first_access();
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  wait_idle_status(value);
  if (!value[STATUS_PLAN_ERR] || value[STATUS_CAUSE_LSB+:4] !== CAUSE_NDM || value[STATUS_ACTIVE])
    fail($sformatf("plan after a reset in validation: STATUS 0x%08h, NDM refusal expected", value));
  expect_reg(cnt_addr(CNT_PLAN_REFUSED), 1, '1);
  expect_reg(cnt_addr(CNT_PLAN_APPLIED), 0, '1);
  $display("coef reset: reset during validation done");
endtask

// ==========================================================================
// READ AND WRITE OF ONE REGISTER
// ==========================================================================
// A read and a write of one register are offered at offsets of -3 to 3
// cycles, with the write's beats together or 2 cycles apart. A read whose
// AR is taken no later than the write's last beat returns the old value,
// a later one the new value. COEF sits in a RAM with one port, the others
// in flops.
task automatic run_read_write_race();
  logic [11:0] targets[5];
  logic [31:0] masks[5];
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] data;
  logic [31:0] expected;
  logic [1:0] resp;
  logic [1:0] read_resp;
  int trial;
  int same_cycle;
  first_cycle_access();
  restore_after_first_access();
  same_cycle = 0;
  targets = '{coef_addr(0), coef_addr(NCHAN - 1), REG_MASK_BASE, REG_PLAN_DM0, REG_FE_TIMEOUT};
  masks = '{32'h00FF_FFFF, 32'h00FF_FFFF, mask_bits(0), 32'h0000_FFFF, 32'h00FF_FFFF};
  trial = 0;
  foreach (targets[i]) begin
    for (int write_skew = -2; write_skew <= 2; write_skew += 2) begin
      for (int offset = -3; offset <= 3; offset++) begin
        trial++;
        old_value = (32'h0012_3400 + 32'(trial)) & masks[i];
        new_value = (32'h00AB_CD00 + 32'(trial)) & masks[i];
        u_harness.u_axil.write_ok(targets[i], old_value);
        fork
          begin
            if (offset < 0) repeat (-offset) @(negedge u_harness.clk);
            u_harness.u_axil.write_skew(targets[i], new_value, 4'hF, write_skew, resp);
          end
          begin
            if (offset > 0) repeat (offset) @(negedge u_harness.clk);
            u_harness.u_axil.read(targets[i], data, read_resp);
          end
        join
        if (resp !== RESP_OKAY || read_resp !== RESP_OKAY)
          fail($sformatf("race on 0x%03h: responses %0d and %0d", targets[i], resp, read_resp));
        expected = (u_harness.u_axil.read_taken_cycle <= u_harness.u_axil.write_taken_cycle) ?
            old_value : new_value;
        if (u_harness.u_axil.read_taken_cycle == u_harness.u_axil.write_taken_cycle) same_cycle++;
        if ((data & masks[i]) !== expected)
          fail($sformatf(
               "race on 0x%03h: AR in cycle %0d, last write beat in %0d, read 0x%08h, expected 0x%08h",
               targets[i],
               u_harness.u_axil.read_taken_cycle,
               u_harness.u_axil.write_taken_cycle,
               data,
               expected
               ));
        expect_reg(targets[i], new_value, masks[i]);
      end
    end
  end
  $display("read and write race: %0d trials, %0d with AR and the last write beat in one cycle",
           trial, same_cycle);
  if (same_cycle == 0) fail("no read met its write in one cycle");
endtask

// o_irq a few cycles after the write response that changed its inputs
task automatic check_irq_level(input logic expected);
  repeat (3) @(negedge u_harness.clk);
  if (u_harness.irq !== expected)
    fail($sformatf("o_irq %b, expected %b with IRQ_STATUS and IRQ_ENABLE as written",
                   u_harness.irq, expected));
endtask

// ==========================================================================
// BYTE STROBES AND LOW ADDRESS BITS
// ==========================================================================
// Every strobe pattern on COEF words, which sit in a RAM, and on plan
// registers held in flops. Then accesses with the two low address bits set.
task automatic run_strobes_and_offsets();
  logic [11:0] targets[5];
  logic [31:0] masks[5];
  logic [31:0] value;
  logic [31:0] data;
  logic [31:0] lanes;
  logic [1:0] resp;
  targets = '{coef_addr(1), coef_addr(NCHAN - 2), REG_MASK_BASE, REG_PLAN_SNR, REG_PLAN_STORM};
  masks = '{32'h00FF_FFFF, 32'h00FF_FFFF, mask_bits(0), 32'h0FFF_FFFF, 32'h00FF_FFFF};
  foreach (targets[i]) begin
    for (int strobe = 0; strobe < 16; strobe++) begin
      value = 32'h1122_3344 ^ 32'(strobe * 32'h0101_0101);
      u_harness.u_axil.write_ok(targets[i], value);
      u_harness.u_axil.write_skew(targets[i], 32'hA5C3_5AE7, 4'(strobe), 0, resp);
      if (resp !== RESP_OKAY) fail($sformatf("strobed write of 0x%03h: response %0d", targets[i], resp));
      lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      expect_reg(targets[i], (32'hA5C3_5AE7 & lanes) | (value & ~lanes), masks[i]);
    end
  end

  // IRQ_STATUS: a W1C without the low strobe leaves the bit set
  u_harness.u_axil.write_ok(REG_PLAN_DECIM, 0);
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  do read_value(REG_STATUS, data); while (data[STATUS_BUSY]);
  u_harness.u_axil.write_skew(REG_IRQ_STATUS, 32'h0000_00FF, 4'b1110, 0, resp);
  expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_PLAN_ERROR), 32'h7F);

  // o_irq follows IRQ_ENABLE over a pending bit
  check_irq_level(1'b0);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 32'h7F & ~32'(1 << IRQ_PLAN_ERROR));
  check_irq_level(1'b0);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_PLAN_ERROR));
  check_irq_level(1'b1);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 0);
  check_irq_level(1'b0);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 32'h7F);
  check_irq_level(1'b1);
  u_harness.u_axil.write_skew(REG_IRQ_STATUS, 32'h0000_00FF, 4'b0001, 0, resp);
  expect_reg(REG_IRQ_STATUS, 0, 32'h7F);
  check_irq_level(1'b0);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 0);
  u_harness.u_axil.write_ok(REG_PLAN_DECIM, 1);

  // Low address bits ignored, for reads, writes and decode errors
  expect_reg(REG_ID + 12'd3, ID_VALUE, '1);
  u_harness.u_axil.write_ok(REG_FE_DST_IP + 12'd2, 32'h0A0B_0C0D);
  expect_reg(REG_FE_DST_IP, 32'h0A0B_0C0D, '1);
  expect_reg(REG_FE_DST_IP + 12'd1, 32'h0A0B_0C0D, '1);
  u_harness.u_axil.write_ok(REG_FE_DST_IP, 0);
  for (int c = 2; c <= 4; c++) u_harness.u_axil.write_ok(coef_addr(c), 0);
  u_harness.u_axil.write_ok(coef_addr(3) + 12'd3, 32'h0076_5432);
  expect_reg(coef_addr(3), 32'h0076_5432, 32'h00FF_FFFF);
  expect_reg(coef_addr(3) + 12'd1, 32'h0076_5432, 32'h00FF_FFFF);
  expect_reg(coef_addr(2), 0, 32'h00FF_FFFF);
  expect_reg(coef_addr(4), 0, 32'h00FF_FFFF);
  write_expect(12'h01E, 32'hFFFF_FFFF, RESP_DECERR);
  u_harness.u_axil.read(12'h07D, data, resp);
  if (resp !== RESP_DECERR) fail($sformatf("read 0x07D: response %0d, expected DECERR", resp));
  $display("strobes and address offsets done");
endtask

// ==========================================================================
// CHANNEL TIMING
// ==========================================================================
// rvalid three cycles after AR and bvalid two cycles after the last write
// beat, with the other channel's response held back by the master, and a
// second write held off until the first response is taken.
task automatic wait_valid(input bit read_channel, output longint seen);
  int waited;
  waited = 0;
  do begin
    @(posedge u_harness.clk);
    waited++;
  end while ((read_channel ? u_harness.rvalid : u_harness.bvalid) !== 1'b1 && waited < 200);
  seen = u_harness.u_axil.cycle;
  @(negedge u_harness.clk);
endtask

task automatic run_channel_timing();
  longint seen;
  longint first_write;
  logic [31:0] data;
  logic [1:0] resp;
  logic [11:0] addrs[4];
  addrs = '{REG_ID, REG_FE_GAP, cnt_addr(CNT_CYCLES), REG_PLAN_CLUS};

  // Reads alone
  foreach (addrs[i]) begin
    u_harness.u_axil.send_ar(addrs[i], 0);
    wait_valid(1, seen);
    if (seen != u_harness.u_axil.read_taken_cycle + 3)
      fail($sformatf("read 0x%03h: AR in cycle %0d, rvalid in %0d, expected 3 cycles later",
                     addrs[i], u_harness.u_axil.read_taken_cycle, seen));
    u_harness.u_axil.take_r(data, resp);
  end

  // Write alone, then a read while its response waits
  fork
    u_harness.u_axil.send_aw(REG_FE_TIMEOUT, 0);
    u_harness.u_axil.send_w(32'h0000_1234, 4'hF, 2);
  join
  first_write = u_harness.u_axil.write_taken_cycle;
  wait_valid(0, seen);
  if (seen != first_write + 2)
    fail($sformatf("write: last beat in cycle %0d, bvalid in %0d, expected 2 cycles later",
                   first_write, seen));
  u_harness.u_axil.send_ar(REG_FE_TIMEOUT, 0);
  wait_valid(1, seen);
  if (seen != u_harness.u_axil.read_taken_cycle + 3)
    fail($sformatf("read beside a waiting write response: rvalid %0d cycles after AR",
                   seen - u_harness.u_axil.read_taken_cycle));
  u_harness.u_axil.take_r(data, resp);
  if (data !== 32'h0000_1234) fail($sformatf("FE_TIMEOUT read 0x%08h, expected 0x1234", data));

  // A second write offered while the first response waits is taken only after it
  fork
    begin
      u_harness.u_axil.send_aw(REG_FE_TIMEOUT, 0);
    end
    begin
      u_harness.u_axil.send_w(32'h0000_5678, 4'hF, 0);
    end
    begin
      repeat (20) @(negedge u_harness.clk);
      if (u_harness.u_axil.aw_taken_cycle > first_write || u_harness.u_axil.w_taken_cycle > first_write)
        fail("second write taken while the first response waited");
      u_harness.u_axil.take_b(resp);
    end
  join
  if (u_harness.u_axil.write_taken_cycle <= u_harness.u_axil.b_taken_cycle)
    fail($sformatf("second write taken in cycle %0d, first response in %0d",
                   u_harness.u_axil.write_taken_cycle, u_harness.u_axil.b_taken_cycle));
  u_harness.u_axil.take_b(resp);
  expect_reg(REG_FE_TIMEOUT, 32'h0000_5678, '1);

  // A write while a read response waits
  u_harness.u_axil.send_ar(REG_ID, 0);
  repeat (6) @(negedge u_harness.clk);
  fork
    u_harness.u_axil.send_aw(REG_FE_TIMEOUT, 0);
    u_harness.u_axil.send_w(32'h0000_0000, 4'hF, 0);
  join
  wait_valid(0, seen);
  if (seen != u_harness.u_axil.write_taken_cycle + 2)
    fail($sformatf("write beside a waiting read response: bvalid %0d cycles after the last beat",
                   seen - u_harness.u_axil.write_taken_cycle));
  u_harness.u_axil.take_b(resp);
  if (u_harness.rvalid !== 1'b1) fail("read response dropped while it waited");
  u_harness.u_axil.take_r(data, resp);
  if (data !== ID_VALUE) fail($sformatf("waiting read returned 0x%08h", data));
  $display("channel timing done");
endtask
