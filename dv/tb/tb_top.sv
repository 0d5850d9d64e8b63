// Top-level testbench of both variants.
module tb_top
  import igz_pkg::*;
  import igz_tb_pkg::*;
#(
    parameter int unsigned NCHAN   = 32,
`ifdef IGZ_BEAMS4
    parameter int unsigned NDM_MAX = TEST4_NDM,
    parameter int unsigned BEAMS   = 4,
    parameter int unsigned TIERS   = 1
`elsif IGZ_TIERS4
    parameter int unsigned NDM_MAX = 64,
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 4
`else
    parameter int unsigned NDM_MAX = 64,
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 1
`endif
);

  localparam int RESET_CYCLES = 10;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int NO_ORD = 32'h7FFF_FFFF;
  localparam logic [31:0] FIRST_ACCESS_PORT = 32'h0000_5A5A;
  localparam int USER_W = COUNT_W + ((BEAMS > 1) ? BEAM_W : 0);

  // ==========================================================================
  // HARNESS AND SCOREBOARD
  // ==========================================================================
  igz_tb_harness #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_harness ();

  igz_tb_scoreboard #(
      .BEAMS(BEAMS),
      .TIERS(TIERS)
  ) u_sb (
      .i_clk        (u_harness.clk),
      .i_rst_n      (u_harness.rst_n),
      .i_spec_tvalid(u_harness.in_tvalid),
      .i_spec_tready(u_harness.in_tready),
      .i_spec_tlast (u_harness.in_tlast),
      .i_cand_tvalid(u_harness.cand_tvalid),
      .i_cand_tready(u_harness.cand_tready),
      .i_cand_tdata (u_harness.cand_tdata),
      .i_cand_tlast (u_harness.cand_tlast),
      .i_trig       (u_harness.trig)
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
  record_bound_q_t record_bounds;
  bit          have_record_bounds;  // the model gives the trigger bound of each record

  logic [3:0]  restarts;  // beams whose source numbering restarts
  bit          cluster_checks;  // checks of triggers and latency that need no model
  bit          counts_cleared;  // the case clears the counters itself
  int          spectra_sent;
  int          program_ord;  // ordinal of the next register access not yet done


  initial cycle = 0;

  always @(posedge u_harness.clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ==========================================================================
  // INPUT VARIANT
  // ==========================================================================
`ifdef IGZ_VARIANT_PKT
  localparam string VARIANT = "pkt";
`else
  localparam string VARIANT = "stream";
`endif

  task automatic send_input_beat(input beat_t beat);
`ifdef IGZ_VARIANT_PKT
    u_harness.u_src.send_beat(beat.data, beat.keep, beat.last, beat.user[0]);
`else
    u_harness.u_src.send_beat(beat.data, beat.last, beat.user);
`endif
  endtask

  // Counters raised by the one-beat input of first_cycle_access. A runt
  // frame counts as a frame and a length drop, a lone beat as a short spectrum.
  function automatic bit first_access_counts(int index);
`ifdef IGZ_VARIANT_PKT
    return index inside {CNT_PKT_FRAMES, CNT_PKT_LENGTH};
`else
    return index == CNT_FE_SHORT;
`endif
  endfunction

  // Counter and beam carried by the spectrum or frame that starts at beats[first]
  function automatic bit input_count(int first, output logic [47:0] count, output int beam);
    bit valid;
`ifdef IGZ_VARIANT_PKT
    valid = frame_sequence(beats, first, count, beam);
`else
    valid = 1;
    count = beats[first].user[COUNT_W-1:0];
    beam  = int'(beats[first].user[COUNT_W+:BEAM_W]);
`endif
    if (BEAMS == 1) beam = 0;
    return valid;
  endfunction

  // Counter of one beam that the one-beat input of first_cycle_access raises
  function automatic bit first_access_beam_counts(int beam, int index);
`ifdef IGZ_VARIANT_PKT
    return 0;
`else
    return beam == 0 && index == BCNT_FE_SHORT;
`endif
  endfunction

  function automatic logic [11:0] beam_counter_addr(int beam, int index);
    return REG_BEAM_CNT_BASE + 12'(BEAM_CNT_STRIDE * beam) + 12'(4 * index);
  endfunction

  function automatic logic [11:0] tier_addr(int tier, int offset);
    return REG_TIER_BASE + 12'(TIER_STRIDE * tier) + 12'(offset);
  endfunction

  // ==========================================================================
  // RESET
  // ==========================================================================
  // Called in the cycle that follows reset: offer a write, a read and a
  // one-beat input at once. A one-beat spectrum is short and a one-beat
  // frame is a runt, so either is dropped and leaves the sequence state alone.
  task automatic first_cycle_access();
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    logic [31:0] id;
    fork
      u_harness.u_axil.write(REG_FE_DST_PORT, FIRST_ACCESS_PORT, write_resp);
      u_harness.u_axil.read(REG_ID, id, read_resp);
      send_input_beat(
          '{idle: 0, last: 1'b1, user: '0, keep: 8'hFF, data: {$urandom(), $urandom()}});
    join
    if (write_resp !== RESP_OKAY)
      fail($sformatf("first write after reset: response %0d", write_resp));
    if (read_resp !== RESP_OKAY || id !== ID_VALUE)
      fail($sformatf("first read after reset: ID 0x%08h, response %0d", id, read_resp));
    u_harness.u_src.wait_cycles(2 * NCHAN);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask);
    logic [31:0] data;
    logic [ 1:0] resp;
    u_harness.u_axil.read(addr, data, resp);
    if (resp !== RESP_OKAY) fail($sformatf("read 0x%03h: response %0d", addr, resp));
    else if ((data & mask) !== (value & mask))
      fail($sformatf(
           "read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value, mask));
  endtask

  // Every register with a reset value, after first_cycle_access
  task automatic check_reset_values();
    expect_reg(REG_ID, ID_VALUE, '1);
    expect_reg(REG_BUILD, {16'(NDM_MAX), 16'(NCHAN) | 16'((BEAMS - 1) << BUILD_BEAMS_LSB) |
                                             16'((TIERS - 1) << BUILD_TIERS_LSB)}, '1);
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
    expect_reg(REG_PLAN_SNR, 32'h0604_0800, '1);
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
      expect_reg(REG_CNT_BASE + 12'(4 * index), first_access_counts(index) ? 1 : 0, '1);
    end
    if (TIERS > 1) begin
      expect_reg(REG_PLAN_TIERS, 1, '1);
      expect_reg(REG_TIER_BASE + 12'(TIER_DM0), 0, '1);
      expect_reg(REG_TIER_BASE + 12'(TIER_REGION), DEPTH, '1);
      expect_reg(REG_TIER_BASE + 12'(TIER_MAX_DELAY), 0, '1);
      for (int tier = 1; tier < TIERS; tier++)
        for (int word = 0; word < TIER_STRIDE; word += 4)
          expect_reg(tier_addr(tier, word), 0, '1);
    end
    if (BEAMS > 1) begin
      expect_reg(REG_IRQ_BEAM, 0, '1);
      expect_reg(REG_BEAM_SEL, 0, '1);
      for (int beam = 0; beam < BEAMS; beam++)
        for (int index = 0; index < 32; index++)
          expect_reg(beam_counter_addr(beam, index),
                     first_access_beam_counts(beam, index) ? 1 : 0, '1);
    end
  endtask

  // Undo what first_cycle_access left behind
  task automatic restore_after_first_access();
    u_harness.u_axil.write_ok(REG_FE_DST_PORT, 0);
    u_harness.u_axil.write_ok(REG_CTRL, 32'(1 << CTRL_CNT_CLEAR));
    for (int index = 0; index < NCNT; index++)
      if (first_access_counts(index)) expect_reg(REG_CNT_BASE + 12'(4 * index), 0, '1);
    for (int beam = 0; beam < BEAMS && BEAMS > 1; beam++)
      for (int index = 0; index < 32; index++)
        if (first_access_beam_counts(beam, index)) expect_reg(beam_counter_addr(beam, index), 0, '1);
  endtask

  // ==========================================================================
  // CASE REPLAY
  // ==========================================================================
  // A first-beat counter more than 8 below the highest one so far starts a
  // new numbering, because the front end drops smaller steps back as late.
  // Each beam has a numbering of its own, and a bit in the result.
  function automatic logic [3:0] numbering_restarts();
    bit first_beat;
    bit have_count[4];
    logic [47:0] count;
    logic [47:0] highest[4];
    logic [3:0] restarts;
    int beam;
    first_beat = 1;
    restarts   = '0;
    for (beam = 0; beam < 4; beam++) begin
      have_count[beam] = 0;
      highest[beam]    = 0;
    end
    foreach (beats[i]) begin
      if (first_beat && input_count(i, count, beam) && beam < 4) begin
        if (have_count[beam] && count + 48'd8 < highest[beam]) restarts[beam] = 1'b1;
        if (!have_count[beam] || count > highest[beam]) highest[beam] = count;
        have_count[beam] = 1;
      end
      first_beat = beats[i].last;
    end
    return restarts;
  endfunction

  task automatic load_case();
    longint budget;
    read_meta(case_dir, meta);
    if (meta.nchan != NCHAN || meta.ndm_max != NDM_MAX || meta.variant != VARIANT ||
        meta.beams != BEAMS)
      $fatal(
          1,
          "case %s is for %s %0d/%0d of %0d beams, bench is %s %0d/%0d of %0d beams",
          case_dir,
          meta.variant,
          meta.nchan,
          meta.ndm_max,
          meta.beams,
          VARIANT,
          NCHAN,
          NDM_MAX,
          BEAMS
      );
    if (meta.tiers != TIERS && !(meta.tiers == 1 && TIERS > 1))
      $fatal(1, "case %s is for a build of %0d tiers, bench has %0d", case_dir, meta.tiers, TIERS);
    read_regs(case_dir, reg_ops);

    // A case of the one-tier build of the same size replays on the tiered
    // build with the release plan, where BUILD also reads the tier count.
    if (meta.tiers < TIERS)
      foreach (reg_ops[i])
        if (!reg_ops[i].is_write && reg_ops[i].addr == REG_BUILD &&
            reg_ops[i].data[BUILD_TIERS_LSB+:2] != 2'(TIERS - 1)) begin
          reg_ops[i].data |= reg_ops[i].mask & (32'(TIERS - 1) << BUILD_TIERS_LSB);
          $display("note: one-tier case on a build of %0d tiers", TIERS);
        end
`ifdef IGZ_VARIANT_PKT
    read_frames(case_dir, beats);
`else
    read_input(case_dir, USER_W, beats);
`endif
    read_records(case_dir, records);
    read_triggers(case_dir, triggers);
    have_record_bounds = read_record_bounds(case_dir, record_bounds);
    if (have_record_bounds && record_bounds.size() != records.size())
      $fatal(1, "record_bounds.txt has %0d lines for %0d records", record_bounds.size(),
             records.size());
    read_counters(case_dir, counters);
    read_beam_counters(case_dir, counters);
    foreach (counters[i])
      if (counters[i].beam >= int'(BEAMS) || (BEAMS == 1 && counters[i].beam >= 0))
        $fatal(1, "beam_counters.txt: beam %0d with BEAMS = %0d", counters[i].beam, BEAMS);
    if (meta.unchecked != 0)
      $display("note: records and triggers of beams %b are not checked", meta.unchecked);
    for (int i = 1; i < reg_ops.size(); i++)
      if (reg_ops[i].ord < reg_ops[i-1].ord)
        $fatal(1, "regs.txt: ordinals go backward at line %0d", i + 1);

    // Records may go backward only where the source numbering does
    // A four-beam bundle's restart mark is for the whole input, so the beams
    // are judged from their own numbering where the input shows a restart.
    restarts = numbering_restarts();
    if (BEAMS == 1) restarts = {4{meta.restart | restarts[0]}};
    else if (meta.restart && restarts == 0) restarts = 4'hF;
    meta.restart = (restarts != 0);
    if (BEAMS == 1 && meta.restart) $display("note: source numbering restarts, record order check off");
    if (BEAMS > 1 && meta.restart)
      $display("note: source numbering restarts, record order check off in beams %b", restarts);

    counts_cleared = 0;
    foreach (reg_ops[i])
      if (reg_ops[i].is_write && reg_ops[i].addr == REG_CTRL && reg_ops[i].data[CTRL_CNT_CLEAR])
        counts_cleared = 1;

    if (meta.reset_cycles > 0 && (meta.reset_beat < 0 || meta.reset_beat >= beats.size()))
      $fatal(1, "meta.txt: reset_beat %0d is outside the input", meta.reset_beat);
    budget = meta.drain + meta.stall_cycles + meta.reset_cycles + 64 * reg_ops.size() + 1000;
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
        u_harness.u_axil.write(reg_ops[i].addr, reg_ops[i].data, resp);
        if (resp !== RESP_OKAY)
          fail($sformatf(
               "regs.txt line %0d: write 0x%03h = 0x%08h: response %0d",
               i + 1,
               reg_ops[i].addr,
               reg_ops[i].data,
               resp
               ));
      end else begin
        u_harness.u_axil.read(reg_ops[i].addr, data, resp);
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
          u_harness.u_src.wait_cycles(meta.stall_from > 0 ? meta.stall_from - 1 : 0);
          u_harness.u_sink.stall(meta.stall_cycles);
        end
      join_none
    foreach (beats[i]) begin
      idle = beats[i].idle;
      if (gap_pct > 0 && $urandom_range(99) < gap_pct) idle += $urandom_range(gap_max, 1);
      fork
        u_harness.u_src.wait_cycles(longint'(idle));
        if (spectrum_start) wait (program_ord > spectra_sent);
      join
      // A reset inside the input clears the settings too, and regs.txt makes
      // them again after the first frame that follows it.
      if (meta.reset_cycles > 0 && i == meta.reset_beat) u_harness.apply_reset(meta.reset_cycles);
      send_input_beat(beats[i]);
      spectrum_start = beats[i].last;
      if (beats[i].last) spectra_sent++;
    end
  endtask

  // In the sink-stall case the DUT may drop more records than the model did,
  // and the scoreboard counts those extra drops, in all and per beam.
  task automatic check_counters();
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] highest;
    logic [1:0] resp;
    logic [11:0] addr;
    int drops;
    bit fifo_drop_listed[5];  // global, then each beam
    foreach (fifo_drop_listed[k]) fifo_drop_listed[k] = 0;
    foreach (counters[i])
      if (counters[i].index == (counters[i].beam < 0 ? CNT_CL_FIFO_DROP : BCNT_CL_FIFO_DROP))
        fifo_drop_listed[counters[i].beam+1] = 1;
    if (meta.sink_stall && !fifo_drop_listed[0]) counters.push_back('{-1, CNT_CL_FIFO_DROP, 0, 0});
    for (int beam = 0; beam < BEAMS && BEAMS > 1; beam++)
      if (meta.sink_stall && !fifo_drop_listed[beam+1] && !meta.unchecked[beam])
        counters.push_back('{beam, BCNT_CL_FIFO_DROP, 0, 0});
    foreach (counters[i]) begin
      expected = counters[i].value;
      highest  = counters[i].high;
      drops = counters[i].beam < 0 ? u_sb.records_dropped : u_sb.dropped[counters[i].beam];
      if (meta.sink_stall &&
          counters[i].index == (counters[i].beam < 0 ? CNT_CL_FIFO_DROP : BCNT_CL_FIFO_DROP)) begin
        expected += drops;
        highest += drops;
      end
      if (meta.sink_stall &&
          counters[i].index == (counters[i].beam < 0 ? CNT_CL_RECORDS : BCNT_CL_RECORDS)) begin
        expected -= drops;
        highest -= drops;
      end
      addr = counters[i].beam < 0 ? REG_CNT_BASE + 12'(4 * counters[i].index) :
          beam_counter_addr(counters[i].beam, counters[i].index);
      u_harness.u_axil.read(addr, value, resp);
      if (highest != expected)
        $display("counter %s%0d = 0x%08h, range 0x%08h to 0x%08h",
                 counters[i].beam < 0 ? "" : $sformatf("of beam %0d ", counters[i].beam),
                 counters[i].index, value, expected, highest);
      if (resp !== RESP_OKAY || $isunknown(value) || value < expected || value > highest)
        fail($sformatf(
             "counter %s%0d = 0x%08h (response %0d), expected 0x%08h%s",
             counters[i].beam < 0 ? "" : $sformatf("of beam %0d ", counters[i].beam),
             counters[i].index,
             value,
             resp,
             expected,
             highest == expected ? "" : $sformatf(" to 0x%08h", highest)
             ));
    end
  endtask

  // ==========================================================================
  // CHECKS WITHOUT A MODEL
  // ==========================================================================
  // Plan fields as every APPLY of the case leaves them, gathered into bounds
  function automatic check_plan_t case_plan();
    check_plan_t plan;
    logic [31:0] shadow[logic [11:0]];
    longint dm0;
    bit applied;
    shadow[REG_PLAN_CLUS]  = 32'h0004_0008;
    shadow[REG_PLAN_DECIM] = 1;
    shadow[REG_PLAN_DM0]   = 0;
    shadow[REG_PLAN_TIERS] = 1;
    shadow[REG_FE_TIMEOUT] = 0;
    for (int tier = 1; tier < TIERS_LIMIT; tier++) shadow[tier_addr(tier, TIER_DM0)] = 0;
    plan = '{tiers: 1, w: 0, dmwin: 0, decim: 1, period: meta.period, timeout: 0, default: 0};
    plan.one_layout = 1;
    applied = 0;
    for (int tier = 0; tier < TIERS_LIMIT; tier++) plan.low[tier] = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (reg_ops[i]) begin
      if (!reg_ops[i].is_write) continue;
      shadow[reg_ops[i].addr] = reg_ops[i].data;
      if (reg_ops[i].addr != REG_CTRL || !reg_ops[i].data[CTRL_APPLY]) continue;
      plan.tiers = TIERS > 1 ? max_int(plan.tiers, int'(shadow[REG_PLAN_TIERS][2:0])) : 1;
      plan.w = max_int(plan.w, int'(shadow[REG_PLAN_CLUS][7:0]));
      plan.dmwin = max_int(plan.dmwin, int'(shadow[REG_PLAN_CLUS][25:16]));
      plan.decim = max_int(plan.decim, int'(shadow[REG_PLAN_DECIM][3:0]));
      plan.timeout = shadow[REG_FE_TIMEOUT][23:0] > plan.timeout ?
          shadow[REG_FE_TIMEOUT][23:0] : plan.timeout;
      plan.low[0] = 0;
      for (int tier = 0; tier < TIERS_LIMIT; tier++) begin
        dm0 = longint'(shadow[tier == 0 ? REG_PLAN_DM0 : tier_addr(tier, TIER_DM0)][15:0]);
        if (applied && dm0 != plan.dm0[tier]) plan.one_layout = 0;
        plan.dm0[tier] = dm0;
      end
      applied = 1;
      for (int tier = 1; tier < TIERS_LIMIT; tier++) begin
        dm0 = (longint'(shadow[tier_addr(tier, TIER_DM0)][15:0]) << tier) -
            longint'(shadow[REG_PLAN_DM0][15:0]);
        if (dm0 < plan.low[tier]) plan.low[tier] = dm0;
      end
    end
    if (plan.tiers > TIERS_LIMIT) plan.tiers = TIERS_LIMIT;
    return plan;
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  task automatic arm_cluster_checks();
    logic [47:0] counts[$];
    bit valid[$];
    logic [47:0] count;
    int beam;
    bit first_beat;
    first_beat = 1;
    foreach (beats[i]) begin
      if (first_beat) begin
        valid.push_back(input_count(i, count, beam));
        counts.push_back(count);
      end
      first_beat = beats[i].last;
    end
    u_sb.set_input(counts, valid, case_plan());
    if (have_record_bounds) u_sb.set_record_bounds(record_bounds);
    else $display("note: the case gives no record bounds, trigger latency judged from the records");
  endtask

  task automatic read_counter(input int index, output longint count);
    logic [31:0] value;
    logic [ 1:0] resp;
    u_harness.u_axil.read(REG_CNT_BASE + 12'(4 * index), value, resp);
    if (resp !== RESP_OKAY || $isunknown(value))
      fail($sformatf("counter %0d reads 0x%08h, response %0d", index, value, resp));
    count = longint'(value);
  endtask

  // One trigger per cluster. A record dropped by the release queue or the
  // candidate FIFO still had its trigger, unless it was a storm record.
  task automatic check_cluster_counts();
    longint triggers;
    longint records;
    longint free_records;
    longint queue_drops;
    longint fifo_drops;
    longint drops;
    longint storms;
    if (counts_cleared || meta.reset_cycles > 0) begin
      $display("note: the case clears or resets the counters, cluster counts not checked");
      return;
    end
    read_counter(CNT_CL_TRIGGERS, triggers);
    read_counter(CNT_CL_RECORDS, records);
    read_counter(CNT_CL_QUEUE_DROP, queue_drops);
    read_counter(CNT_CL_FIFO_DROP, fifo_drops);
    read_counter(CNT_CL_STORMS, storms);
    drops = queue_drops + fifo_drops;
    free_records = u_sb.records_seen - u_sb.storm_records;
    if (triggers != u_sb.triggers_seen)
      fail($sformatf("CL_TRIGGERS reads %0d, %0d pulses seen", triggers, u_sb.triggers_seen));
    if (records != u_sb.records_seen)
      fail($sformatf("CL_RECORDS reads %0d, %0d records seen", records, u_sb.records_seen));
    if (u_sb.triggers_seen > free_records + drops ||
        u_sb.triggers_seen < free_records + drops - (storms - u_sb.storm_records))
      fail($sformatf("%0d triggers for %0d records, %0d dropped and %0d storms", u_sb.triggers_seen,
                     free_records, drops, storms));
  endtask

  task automatic run_case();
    u_sb.clear();
    u_sb.load(records, triggers, meta.sink_stall, ~restarts, meta.unchecked);
    if (cluster_checks) arm_cluster_checks();
    u_sb.arm();
    spectra_sent = 0;
    program_ord  = reg_ops.size() > 0 ? reg_ops[0].ord : NO_ORD;
    fork
      run_program();
      run_input();
    join
    u_harness.u_src.wait_cycles(meta.drain);
    u_sb.final_check();
    check_counters();
    if (cluster_checks) check_cluster_counts();
    $display("case %s: cycle %0d, %0d spectra, %0d records seen, %0d dropped, %0d triggers",
             case_dir, cycle, spectra_sent, u_sb.records_seen, u_sb.records_dropped,
             u_sb.triggers_seen);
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
    @(negedge u_harness.clk);
    u_harness.u_src.quiet();
    u_harness.u_axil.quiet();
    u_harness.u_sink.resume();
    u_sb.clear();
    u_harness.apply_reset(reset_len);
    first_cycle_access();
    check_reset_values();
    restore_after_first_access();
    run_case();
  endtask

  `include "igz_reg_tests.svh"
  `include "igz_plan_limits.svh"
  `include "igz_tier_regs.svh"

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int sink_pct;
    int resp_delay;
    int checks_on;
    int stall_exact;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "case";
    if (!$value$plusargs("CASE=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("RESET_LEN=%d", reset_len)) reset_len = 3;
    if (!$value$plusargs("SINK_READY=%d", sink_pct)) sink_pct = 100;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("GAP_MAX=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("AXIL_DELAY=%d", resp_delay)) resp_delay = 0;
    if (!$value$plusargs("CLUSTER_CHECKS=%d", checks_on)) checks_on = TIERS > 1;
    cluster_checks = checks_on != 0;
    if (BEAMS > 1) cluster_checks = 0;
    if (!$value$plusargs("STALL_EXACT=%d", stall_exact)) stall_exact = 0;
    u_sb.stall_exact = stall_exact != 0;
    void'($urandom(seed));
    if (gap_max < 1) gap_pct = 0;
    u_harness.u_sink.set_ready(sink_pct, int'(seed) ^ 32'h5EED);
    u_harness.u_axil.set_resp_delay(resp_delay);
    $display("test %s, case '%s', seed %0d, sink ready %0d%%, gaps %0d%% up to %0d, AXI delay %0d",
             test_name, case_dir, seed, sink_pct, gap_pct, gap_max, resp_delay);

    case (test_name)
      "case": begin
        if (case_dir == "") $fatal(1, "+CASE=DIR is required");
        load_case();
        u_harness.apply_reset(RESET_CYCLES);
        if (reset_at > 0) run_case_with_reset();
        else run_case();
      end
      "regs": begin
        cycle_limit = 400_000;
        u_harness.apply_reset(RESET_CYCLES);
        run_reg_tests();
      end
      "plan_limits": begin
        cycle_limit = 3_000_000;
        u_harness.apply_reset(RESET_CYCLES);
        run_plan_limits();
      end
      "coef_reset": begin
        u_harness.apply_reset(RESET_CYCLES);
        run_coef_reset();
      end
      "tier_first_reads": begin
        u_harness.apply_reset(RESET_CYCLES);
        run_tier_first_reads();
      end
      "tier_validation_time": begin
        u_harness.apply_reset(RESET_CYCLES);
        run_tier_validation_time();
      end
      "tier_block_absent": begin
        u_harness.apply_reset(RESET_CYCLES);
        run_tier_block_absent();
      end
      "rw_race": begin
        u_harness.apply_reset(RESET_CYCLES);
        run_read_write_race();
        run_strobes_and_offsets();
        run_channel_timing();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(posedge u_harness.clk);
    errors += u_sb.errors + u_harness.u_axil.errors + u_harness.u_checks.errors;
    if (u_harness.u_checks.trig_pulses != u_sb.triggers_seen && test_name == "case" &&
        reset_at == 0)
      fail($sformatf(
           "%0d trigger pulses at the port, %0d counted",
           u_harness.u_checks.trig_pulses,
           u_sb.triggers_seen
           ));
    if (errors > 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
