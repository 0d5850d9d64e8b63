// Directed register tests through the top, included in the body of tb_top.

// ==========================================================================
// HELPERS
// ==========================================================================
localparam logic [31:0] COEF_DELAY_2040 = 32'd8_910_712;  // 15 trials reach 2,040
localparam logic [31:0] COEF_DELAY_2041 = 32'd8_915_081;  // 15 trials reach 2,041
localparam int STATUS_TIMEOUT = 4000;

logic [47:0] feed_count;
int coef_pick[3];
bit feed_run;
int irq_high_cycles;

initial coef_pick = '{0, 1, NCHAN - 1};

initial
  forever begin
    @(posedge u_harness.clk);
    if (u_harness.rst_n && u_harness.irq === 1'b1) irq_high_cycles++;
  end

function automatic logic [11:0] cnt_addr(int index);
  return REG_CNT_BASE + 12'(4 * index);
endfunction

function automatic logic [11:0] coef_addr(int channel);
  return REG_COEF_BASE + 12'(4 * channel);
endfunction

function automatic logic [31:0] mask_bits(int word);
  if (32 * word >= NCHAN) return 0;
  if (32 * (word + 1) <= NCHAN) return '1;
  return (32'h1 << (NCHAN - 32 * word)) - 1;
endfunction

task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                            input logic [1:0] expected);
  logic [1:0] resp;
  u_harness.u_axil.write(addr, data, resp);
  if (resp !== expected)
    fail($sformatf("write 0x%03h = 0x%08h: response %0d, expected %0d", addr, data, resp, expected
         ));
endtask

task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  u_harness.u_axil.read(addr, data, resp);
  if (resp !== RESP_OKAY) fail($sformatf("read 0x%03h: response %0d", addr, resp));
endtask

// Poll STATUS until BUSY is low
task automatic wait_not_busy(output logic [31:0] status);
  int polls;
  polls = 0;
  do begin
    read_value(REG_STATUS, status);
    polls++;
  end while (status[STATUS_BUSY] && polls < STATUS_TIMEOUT);
  if (status[STATUS_BUSY]) fail("STATUS.BUSY did not clear");
endtask

// Spectra with consecutive counters and random powers until feed_run drops
task automatic feed_spectra(input int idle);
  while (feed_run) begin
    u_harness.u_src.send_random_spectrum(NCHAN, feed_count);
    feed_count++;
    u_harness.u_src.wait_cycles(longint'(idle));
  end
endtask

task automatic write_baseline_plan();
  u_harness.u_axil.write_ok(REG_PLAN_NDM, 16);
  u_harness.u_axil.write_ok(REG_PLAN_DM0, 0);
  u_harness.u_axil.write_ok(REG_PLAN_DECIM, 1);
  u_harness.u_axil.write_ok(REG_PLAN_NORM, 32'h3000_0006);
  u_harness.u_axil.write_ok(REG_PLAN_SK, 32'h0000_0008);
  u_harness.u_axil.write_ok(REG_PLAN_SK_BOUNDS, 32'hFFFF_0000);
  u_harness.u_axil.write_ok(REG_PLAN_CLUS, 32'h0004_0008);
  u_harness.u_axil.write_ok(REG_PLAN_SPAN, 256);
  u_harness.u_axil.write_ok(REG_PLAN_STORM, 32'h0004_0040);
  for (int c = 0; c < NCHAN; c++) u_harness.u_axil.write_ok(coef_addr(c), 0);
endtask

// ==========================================================================
// ACCESS TYPES
// ==========================================================================
task automatic check_rw(input logic [11:0] addr, input logic [31:0] mask,
                        input logic [31:0] reset_value);
  logic [31:0] patterns[4];
  patterns = '{32'hFFFF_FFFF, 32'h5555_5555, 32'hAAAA_AAAA, 32'h0000_0000};
  foreach (patterns[i]) begin
    u_harness.u_axil.write_ok(addr, patterns[i]);
    expect_reg(addr, patterns[i] & mask, '1);
  end
  u_harness.u_axil.write_ok(addr, reset_value);
endtask

task automatic check_ro(input logic [11:0] addr, input logic [31:0] value);
  u_harness.u_axil.write_ok(addr, 32'hFFFF_FFFF);
  expect_reg(addr, value, '1);
  u_harness.u_axil.write_ok(addr, 32'h0000_0000);
  expect_reg(addr, value, '1);
endtask

task automatic test_access_types();
  logic [ 1:0] resp;
  logic [ 1:0] read_resp;
  logic [31:0] data;

  check_rw(REG_IRQ_ENABLE, 32'h0000_007F, 0);
  check_rw(REG_PLAN_NDM, 32'h0000_07FF, 0);
  check_rw(REG_PLAN_DM0, 32'h0000_FFFF, 0);
  check_rw(REG_PLAN_DECIM, 32'h0000_000F, 1);
  check_rw(REG_PLAN_NORM, 32'hFFFF_000F, 32'h3000_0006);
  check_rw(REG_PLAN_DEAD, 32'hFFFF_FFFF, 32'h0100_0000);
  check_rw(REG_PLAN_SK, 32'h0000_010F, 32'h0000_0008);
  check_rw(REG_PLAN_SK_BOUNDS, 32'hFFFF_FFFF, 32'hFFFF_0000);
  check_rw(REG_PLAN_RFI, 32'h0000_FF03, 0);
  check_rw(REG_PLAN_SNR, 32'h0FFF_FFFF, 32'h0604_0800);
  check_rw(REG_PLAN_SNR_FLOOR, 32'h0000_FFFF, 1);
  check_rw(REG_PLAN_CLUS, 32'h03FF_00FF, 32'h0004_0008);
  check_rw(REG_PLAN_SPAN, 32'h0000_FFFF, 256);
  check_rw(REG_PLAN_STORM, 32'h00FF_FFFF, 32'h0004_0040);
  for (int k = 0; k < 8; k++) check_rw(REG_MASK_BASE + 12'(4 * k), mask_bits(k), 0);
  check_rw(REG_FE_GAP, 32'h0000_0F0F, 32'h0000_0108);
  check_rw(REG_FE_PERIOD, 32'h00FF_FFFF, 0);
  check_rw(REG_FE_TIMEOUT, 32'h00FF_FFFF, 0);
  check_rw(REG_FE_DST_IP, 32'hFFFF_FFFF, 0);
  check_rw(REG_FE_DST_PORT, 32'h0000_FFFF, 0);

  // COEF inside and outside the build
  foreach (coef_pick[i]) begin
    check_rw(coef_addr(coef_pick[i]), 32'h00FF_FFFF, 0);
  end
  if (NCHAN < NCHAN_LIMIT) begin
    check_ro(coef_addr(NCHAN), 0);
    check_ro(coef_addr(NCHAN_LIMIT - 1), 0);
  end

  check_ro(REG_ID, ID_VALUE);
  check_ro(REG_BUILD, {16'(NDM_MAX), 16'(NCHAN) | 16'((TIERS - 1) << BUILD_TIERS_LSB)});
  check_ro(REG_STATUS, 0);
  check_ro(REG_MAX_DELAY, 0);
  check_ro(REG_DEAD_BASE, 0);
  check_ro(REG_SKFLAG_BASE + 12'h1C, 0);
  check_ro(cnt_addr(CNT_FE_LATE), 0);
  check_ro(cnt_addr(63), 0);

  // CTRL reads zero, IRQ_STATUS ignores ones where nothing is pending
  u_harness.u_axil.write_ok(REG_CTRL, 32'h0000_0000);
  expect_reg(REG_CTRL, 0, '1);
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_CNT_CLEAR));
  expect_reg(REG_CTRL, 0, '1);
  u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  expect_reg(REG_IRQ_STATUS, 0, '1);

  // Byte strobes
  u_harness.u_axil.write_ok(REG_FE_DST_IP, 0);
  u_harness.u_axil.write_skew(REG_FE_DST_IP, 32'hAABB_CCDD, 4'b0101, 0, resp);
  if (resp !== RESP_OKAY) fail("strobed write refused");
  expect_reg(REG_FE_DST_IP, 32'h00BB_00DD, '1);
  u_harness.u_axil.write_skew(REG_FE_DST_IP, 32'h1122_3344, 4'b1010, 0, resp);
  expect_reg(REG_FE_DST_IP, 32'h11BB_33DD, '1);
  u_harness.u_axil.write_skew(REG_FE_DST_IP, 32'h5566_7788, 4'b0000, 0, resp);
  expect_reg(REG_FE_DST_IP, 32'h11BB_33DD, '1);

  // Address and data beats apart, in either order
  for (int skew = -3; skew <= 3; skew++) begin
    u_harness.u_axil.write_skew(REG_FE_DST_IP, 32'hC0A8_0000 + 32'(skew + 3), 4'hF, skew, resp);
    if (resp !== RESP_OKAY) fail($sformatf("write with skew %0d: response %0d", skew, resp));
    expect_reg(REG_FE_DST_IP, 32'hC0A8_0000 + 32'(skew + 3), '1);
  end
  u_harness.u_axil.write_ok(REG_FE_DST_IP, 0);

  // Read and write of one register offered together
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 32'h0000_0011);
  fork
    u_harness.u_axil.write(REG_IRQ_ENABLE, 32'h0000_0022, resp);
    u_harness.u_axil.read(REG_IRQ_ENABLE, data, read_resp);
  join
  if (read_resp !== RESP_OKAY) fail($sformatf("IRQ_ENABLE read: response %0d", read_resp));
  if (u_harness.u_axil.read_taken_cycle <= u_harness.u_axil.write_taken_cycle) begin
    if (data !== 32'h0000_0011)
      fail($sformatf(
           "read beside a write of IRQ_ENABLE returned 0x%08h, expected the old 0x11", data));
  end else begin
    $display("note: read taken %0d cycles after its write, same-cycle rule not exercised",
             u_harness.u_axil.read_taken_cycle - u_harness.u_axil.write_taken_cycle);
  end
  expect_reg(REG_IRQ_ENABLE, 32'h0000_0022, '1);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 0);
endtask

// ==========================================================================
// DECODE ERRORS
// ==========================================================================
task automatic test_decerr();
  logic [11:0] holes[10];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] data;  // read data of a DECERR response are not specified
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] resp;
  holes = '{
      12'h01C,
      12'h03C,
      12'h074,
      12'h07C,
      12'h0B4,
      12'h0BC,
      12'h200,
      12'h3FC,
      TIERS > 1 ? 12'h840 : 12'h800,  // the tier block ends at 0x83C
      12'hFFC
  };
  foreach (holes[i]) begin
    u_harness.u_axil.read(holes[i], data, resp);
    if (resp !== RESP_DECERR)
      fail($sformatf("read 0x%03h outside the map: response %0d, expected DECERR", holes[i], resp));
    write_expect(holes[i], 32'hFFFF_FFFF, RESP_DECERR);
  end
  // Neighbours untouched by the refused writes
  expect_reg(REG_MAX_DELAY, 0, '1);
  expect_reg(REG_PLAN_STORM, 32'h0004_0040, '1);
  expect_reg(REG_FE_DST_PORT, 0, '1);
endtask

// ==========================================================================
// PLAN REFUSALS
// ==========================================================================
typedef struct {
  string       name;
  logic [11:0] addr_a;
  logic [31:0] data_a;
  logic [11:0] addr_b;  // 0 when one field is enough
  logic [31:0] data_b;
  logic [3:0]  cause;
} refusal_t;

task automatic restore_field(input logic [11:0] addr);
  case (addr)
    REG_PLAN_NDM: u_harness.u_axil.write_ok(addr, 16);
    REG_PLAN_DM0: u_harness.u_axil.write_ok(addr, 0);
    REG_PLAN_DECIM: u_harness.u_axil.write_ok(addr, 1);
    REG_PLAN_NORM: u_harness.u_axil.write_ok(addr, 32'h3000_0006);
    REG_PLAN_SK: u_harness.u_axil.write_ok(addr, 32'h0000_0008);
    REG_PLAN_SK_BOUNDS: u_harness.u_axil.write_ok(addr, 32'hFFFF_0000);
    REG_PLAN_CLUS: u_harness.u_axil.write_ok(addr, 32'h0004_0008);
    REG_PLAN_SPAN: u_harness.u_axil.write_ok(addr, 256);
    REG_PLAN_STORM: u_harness.u_axil.write_ok(addr, 32'h0004_0040);
    default: u_harness.u_axil.write_ok(addr, 0);  // COEF
  endcase
endtask

task automatic apply_refused(input refusal_t item, inout int refused);
  logic [31:0] status;
  u_harness.u_axil.write_ok(item.addr_a, item.data_a);
  if (item.addr_b != 0) u_harness.u_axil.write_ok(item.addr_b, item.data_b);
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  wait_not_busy(status);
  refused++;
  if (status[STATUS_PENDING] || !status[STATUS_PLAN_ERR] || status[STATUS_ACTIVE] ||
        status[STATUS_CAUSE_LSB+:4] !== item.cause)
    fail($sformatf(
         "plan %s: STATUS 0x%08h, expected PLAN_ERR with cause %0d", item.name, status, item.cause
         ));
  expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_PLAN_ERROR), 32'h7F);
  u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_PLAN_ERROR));
  expect_reg(REG_IRQ_STATUS, 0, 32'h7F);
  expect_reg(cnt_addr(CNT_PLAN_REFUSED), refused, '1);
  expect_reg(cnt_addr(CNT_PLAN_APPLIED), 0, '1);
  restore_field(item.addr_a);
  if (item.addr_b != 0) restore_field(item.addr_b);
endtask

task automatic test_refusals(inout int refused);
  refusal_t items[$];
  refusal_t delay_2041;
  logic [11:0] last_coef;
  last_coef = coef_addr(NCHAN - 1);
  delay_2041 = '{"delay 2041 in the last channel", last_coef, COEF_DELAY_2041, 0, 0, CAUSE_DELAY};
  items = '{
      '{"DECIM 0", REG_PLAN_DECIM, 0, 0, 0, CAUSE_DECIM},
      '{"DECIM 9", REG_PLAN_DECIM, 9, 0, 0, CAUSE_DECIM},
      '{"DECIM 15", REG_PLAN_DECIM, 15, 0, 0, CAUSE_DECIM},
      '{"NDM 0", REG_PLAN_NDM, 0, 0, 0, CAUSE_NDM},
      '{"NDM 8", REG_PLAN_NDM, 8, 0, 0, CAUSE_NDM},
      '{"NDM 24", REG_PLAN_NDM, 24, 0, 0, CAUSE_NDM},
      '{"NDM above NDM_MAX", REG_PLAN_NDM, NDM_MAX + 16, 0, 0, CAUSE_NDM},
      '{"NORM_SHIFT 0", REG_PLAN_NORM, 32'h3000_0000, 0, 0, CAUSE_NORM},
      '{"NORM_SHIFT 13", REG_PLAN_NORM, 32'h3000_000D, 0, 0, CAUSE_NORM},
      '{"SK_LOG2M 3", REG_PLAN_SK, 32'h0000_0103, 0, 0, CAUSE_SK},
      '{"SK_LOG2M 9", REG_PLAN_SK, 32'h0000_0009, 0, 0, CAUSE_SK},
      '{"SK_LO above SK_HI", REG_PLAN_SK_BOUNDS, 32'h1000_1001, 0, 0, CAUSE_SK},
      '{"SPAN_MAX 0", REG_PLAN_SPAN, 0, 0, 0, CAUSE_WINDOW},
      '{"SPAN_MAX below W", REG_PLAN_SPAN, 7, 0, 0, CAUSE_WINDOW},
      '{"STORM_BATCHES 0", REG_PLAN_STORM, 32'h0000_0040, 0, 0, CAUSE_WINDOW},
      delay_2041,
      '{"DECIM before NDM", REG_PLAN_DECIM, 0, REG_PLAN_NDM, 0, CAUSE_DECIM},
      '{"NDM before NORM", REG_PLAN_NDM, 0, REG_PLAN_NORM, 32'h3000_0000, CAUSE_NDM},
      '{"NORM before SK", REG_PLAN_NORM, 32'h3000_0000, REG_PLAN_SK, 32'h3, CAUSE_NORM},
      '{"SK before WINDOW", REG_PLAN_SK, 32'h3, REG_PLAN_SPAN, 0, CAUSE_SK},
      '{"WINDOW before DELAY", REG_PLAN_SPAN, 0, last_coef, COEF_DELAY_2041, CAUSE_WINDOW}
  };
  foreach (items[i]) apply_refused(items[i], refused);

  // The largest delay seen by validation, at its limit
  apply_refused(delay_2041, refused);
  expect_reg(REG_MAX_DELAY, 2041, 32'hFFFF);
endtask

// ==========================================================================
// BUSY PLAN
// ==========================================================================
// The plan with a largest delay of exactly 2,040 is accepted and stays
// pending until data flow. Every shadow write and APPLY in that time must be
// refused and counted, and the shadow must keep its values.
task automatic test_busy_plan();
  logic [31:0] status;
  logic [31:0] count;
  logic [11:0] addr;
  logic [31:0] data;
  logic [1:0] resp;
  logic [1:0] read_resp;
  logic [11:0] taken_addr;
  logic [31:0] taken_data;
  int tries;
  int skew;
  int applied;
  int refused;
  bit cleared;

  refused = 0;

  u_harness.u_axil.write_ok(coef_addr(0), COEF_DELAY_2040);
  u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
  read_value(REG_STATUS, status);
  if (!status[STATUS_BUSY]) fail($sformatf("STATUS 0x%08h after APPLY, BUSY expected", status));

  // Counter read offered together with a refused write
  fork
    u_harness.u_axil.write(REG_PLAN_DM0, 32'h0000_0100, resp);
    u_harness.u_axil.read(cnt_addr(CNT_REG_REFUSED), count, read_resp);
  join
  if (resp !== RESP_SLVERR) fail($sformatf("DM0 write while BUSY: response %0d", resp));
  if (read_resp !== RESP_OKAY) fail($sformatf("REG_REFUSED read: response %0d", read_resp));
  if (u_harness.u_axil.read_taken_cycle != u_harness.u_axil.write_taken_cycle)
    $display(
        "note: REG_REFUSED read taken %0d cycles from its write",
        u_harness.u_axil.read_taken_cycle - u_harness.u_axil.write_taken_cycle
    );
  refused++;
  if (u_harness.u_axil.read_taken_cycle <= u_harness.u_axil.write_taken_cycle &&
      count !== refused - 1)
    fail($sformatf(
         "REG_REFUSED read beside its increment gave %0d, expected %0d", count, refused - 1));
  expect_reg(cnt_addr(CNT_REG_REFUSED), refused, '1);

  // Validation has to find the plan good before data are sent
  tries = 0;
  do begin
    read_value(REG_STATUS, status);
    tries++;
  end while (!status[STATUS_PENDING] && status[STATUS_BUSY] && tries < STATUS_TIMEOUT);
  if (status[STATUS_PLAN_ERR] || !status[STATUS_PENDING] || !status[STATUS_BUSY])
    fail($sformatf("plan with delay 2040: STATUS 0x%08h, expected BUSY and PENDING", status));
  expect_reg(REG_MAX_DELAY, 2040, 32'hFFFF);
  repeat (200) @(negedge u_harness.clk);
  read_value(REG_STATUS, status);
  if (!status[STATUS_BUSY] || !status[STATUS_PENDING] || status[STATUS_ACTIVE])
    fail($sformatf("plan switched with no data, STATUS 0x%08h", status));

  // Hammer the shadow while spectra flow, until the first write is taken
  feed_run = 1;
  taken_addr = 0;
  tries = 0;
  fork
    feed_spectra(200);
    begin
      do begin
        skew = (tries % 5) - 2;
        case (tries % 6)
          0: begin
            addr = coef_addr(tries % NCHAN);
            data = 32'h0000_0123 + 32'(tries);
          end
          1: begin
            addr = REG_PLAN_DM0;
            data = 32'h0000_0200 + 32'(tries);
          end
          2: begin
            addr = REG_MASK_BASE;
            data = 32'h0000_0001 << (tries % 32);
          end
          3: begin
            addr = REG_CTRL;
            data = 32'(1 << CTRL_APPLY);
          end
          4: begin
            addr = REG_CTRL;
            data = 32'(1 << CTRL_APPLY) | 32'(1 << CTRL_CNT_CLEAR);
          end
          default: begin
            addr = REG_PLAN_SNR;
            data = 32'h0604_0900 + 32'(tries);
          end
        endcase
        u_harness.u_axil.write_skew(addr, data, 4'hF, skew, resp);
        tries++;
        if (resp === RESP_SLVERR) refused++;
        else if (resp === RESP_OKAY) begin
          taken_addr = addr;
          taken_data = data;
        end else fail($sformatf("write 0x%03h while BUSY: response %0d", addr, resp));
      end while (resp === RESP_SLVERR && tries < 50_000);
      if (resp === RESP_SLVERR) fail("BUSY never cleared while spectra flowed");
      wait_not_busy(status);
      feed_run = 0;
    end
  join
  $display("busy plan: %0d writes refused before 0x%03h was taken", tries - 1, taken_addr);

  // One plan switched, or two when the first write taken was an APPLY
  applied = (taken_addr == REG_CTRL) ? 2 : 1;
  if (status[STATUS_PLAN_ERR] || status[STATUS_PENDING] || !status[STATUS_ACTIVE] ||
        status[STATUS_EPOCH] !== (applied == 1))
    fail($sformatf("after the plan switch STATUS 0x%08h", status));
  // A CNT_CLEAR taken with the APPLY leaves only the second plan counted
  cleared = (taken_addr == REG_CTRL) && taken_data[CTRL_CNT_CLEAR];
  expect_reg(cnt_addr(CNT_REG_REFUSED), cleared ? 0 : refused, '1);
  expect_reg(cnt_addr(CNT_PLAN_APPLIED), cleared ? 1 : applied, '1);
  expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_PLAN_APPLIED), 32'(1 << IRQ_PLAN_APPLIED));
  if (!(taken_addr == REG_CTRL && taken_data[CTRL_CNT_CLEAR])) begin
    read_value(cnt_addr(CNT_FE_SPECTRA), count);
    if (count == 0) fail("counters cleared by a refused CTRL write");
  end

  // Shadow as before the hammer, but for the one write taken
  expect_reg(REG_PLAN_DM0, taken_addr == REG_PLAN_DM0 ? taken_data : 0, '1);
  expect_reg(REG_MASK_BASE, taken_addr == REG_MASK_BASE ? taken_data & mask_bits(0) : 0, '1);
  expect_reg(REG_PLAN_SNR, taken_addr == REG_PLAN_SNR ? taken_data : 32'h0604_0800, '1);
  for (int c = 0; c < NCHAN; c++) begin
    addr = coef_addr(c);
    expect_reg(addr, taken_addr == addr ? taken_data : (c == 0 ? COEF_DELAY_2040 : 0),
               32'h00FF_FFFF);
  end
  u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'h7F);
endtask

// ==========================================================================
// CLEAR AGAINST INCREMENT
// ==========================================================================
// CYCLES counts in every cycle, so a clear always meets an increment. The
// value read afterwards is 1 plus the cycles from the clear to the read,
// and that offset must be the same at every spacing.
task automatic test_clear_race();
  logic [31:0] value;
  longint offset;
  longint first_offset;
  for (int spacing = 0; spacing < 6; spacing++) begin
    u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_CNT_CLEAR));
    repeat (spacing) @(negedge u_harness.clk);
    read_value(cnt_addr(CNT_CYCLES), value);
    offset = longint'(value) -
             (u_harness.u_axil.read_taken_cycle - u_harness.u_axil.write_taken_cycle);
    if (spacing == 0) first_offset = offset;
    if (value == 0 || offset != first_offset || offset < -2 || offset > 3)
      fail($sformatf(
           "CYCLES read %0d, %0d cycles after CNT_CLEAR",
           value,
           u_harness.u_axil.read_taken_cycle - u_harness.u_axil.write_taken_cycle
           ));
  end
  expect_reg(cnt_addr(CNT_FE_SPECTRA), 0, '1);
endtask

// A refused plan raises PLAN_ERROR while W1C writes of that bit run back to
// back. Over the start phases one clear meets the event, and o_irq must
// still be seen high after every refusal.
task automatic test_irq_race();
  logic [31:0] status;
  logic [31:0] refused;
  read_value(cnt_addr(CNT_PLAN_REFUSED), refused);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_PLAN_ERROR));
  u_harness.u_axil.write_ok(coef_addr(NCHAN - 1), COEF_DELAY_2041);
  for (int phase = 0; phase < 8; phase++) begin
    u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'h7F);
    irq_high_cycles = 0;
    u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_APPLY));
    repeat (phase) @(negedge u_harness.clk);
    repeat (NCHAN + 32) u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_PLAN_ERROR));
    wait_not_busy(status);
    refused++;
    if (!status[STATUS_PLAN_ERR] || status[STATUS_CAUSE_LSB+:4] !== CAUSE_DELAY)
      fail($sformatf("irq race phase %0d: STATUS 0x%08h", phase, status));
    if (irq_high_cycles == 0)
      fail($sformatf("irq race phase %0d: PLAN_ERROR lost to a W1C clear", phase));
    $display("irq race phase %0d: o_irq high for %0d cycles", phase, irq_high_cycles);
  end
  expect_reg(cnt_addr(CNT_PLAN_REFUSED), refused, '1);
  u_harness.u_axil.write_ok(REG_IRQ_ENABLE, 0);
  u_harness.u_axil.write_ok(REG_IRQ_STATUS, 32'h7F);
endtask

// ==========================================================================
// SEQUENCE
// ==========================================================================
task automatic run_reg_tests();
  int refused;
  refused = 0;
  feed_count = 48'h0000_1000;
  first_cycle_access();
  check_reset_values();
  restore_after_first_access();
  $display("reg tests: reset values and first access done");
  test_access_types();
  $display("reg tests: access types done");
  test_decerr();
  $display("reg tests: decode errors done");
  write_baseline_plan();
  test_refusals(refused);
  $display("reg tests: %0d refusals done", refused);
  test_busy_plan();
  $display("reg tests: busy plan done");
  test_clear_race();
  test_irq_race();
  $display("reg tests: races done");
endtask
