// Passive checker of the candidate stream and the trigger against a case.
module igz_tb_scoreboard
  import igz_tb_pkg::*;
#(
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_spec_tvalid,
    input logic             i_spec_tready,
    input logic             i_spec_tlast,
    input logic             i_cand_tvalid,
    input logic             i_cand_tready,
    input logic [     63:0] i_cand_tdata,
    input logic             i_cand_tlast,
    input logic [BEAMS-1:0] i_trig
);

  localparam int unsigned STORM_BIT = 32;
  localparam int unsigned OVERFLOW_BIT = 34;
  localparam int unsigned BEAM_LSB = 61;  // record beat 0 [62:61], the tier at TIERS > 1
  localparam int unsigned TIER_LEVELS = igz_pkg::TIERS_LIMIT;

  // ==========================================================================
  // STATE
  // ==========================================================================
  // Records and triggers are kept per beam. Order is checked within a beam,
  // and beams may interleave in any way.
  record_t expected_records[BEAMS][$];
  trigger_t expected_triggers[BEAMS][$];
  longint spectrum_end_cycle[$];  // cycle of the last beat of each spectrum

  longint cycle = 0;
  bit armed = 0;  // a case is running and its spectra are counted
  bit stall_mode = 0;  // records may be dropped by the candidate FIFO
  bit stall_exact = 0;  // only the records the model drops may be missing
  bit monotonic[BEAMS];  // spectrum counters of records must not go backward
  bit unchecked[BEAMS];  // records and triggers of the beam depend on timing the model leaves out
  int next_record[BEAMS];  // index into expected_records
  int dropped[BEAMS];
  int beam_triggers[BEAMS];
  int late_reported[BEAMS];  // triggers already reported past their bound
  bit have_last_count[BEAMS];
  logic [47:0] last_count[BEAMS];
  int records_seen = 0;
  int records_dropped = 0;
  int triggers_seen = 0;
  int errors = 0;
  logic [63:0] beat0;
  bit beat0_held = 0;

  // Checks that need no model: one trigger per cluster and the trigger
  // latency of each tier, judged from the records and the input alone
  bit cluster_checks = 0;
  check_plan_t plan;
  longint input_end[logic [47:0]];  // ordinal of the last input spectrum of each counter
  record_t free_records[$];  // records seen, storm records excluded
  longint trigger_cycle[$];
  int storm_records = 0;
  record_t last_free;  // the record before, storm records excluded
  bit have_last_free = 0;
  record_bound_t record_bounds[$];  // per expected record, where the model gives them
  bit have_record_bounds = 0;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  function automatic void clear();
    for (int beam = 0; beam < BEAMS; beam++) begin
      expected_records[beam].delete();
      expected_triggers[beam].delete();
      next_record[beam]     = 0;
      dropped[beam]         = 0;
      beam_triggers[beam]   = 0;
      late_reported[beam]   = 0;
      have_last_count[beam] = 0;
      monotonic[beam]       = 1;
      unchecked[beam]       = 0;
    end
    spectrum_end_cycle.delete();
    armed           = 0;
    records_seen    = 0;
    records_dropped = 0;
    triggers_seen   = 0;
    beat0_held      = 0;
    storm_records   = 0;
    have_last_free  = 0;
    free_records.delete();
    trigger_cycle.delete();
    input_end.delete();
    record_bounds.delete();
    have_record_bounds = 0;
  endfunction

  // Input counters by ordinal, invalid frames left out
  function automatic void set_input(const ref logic [47:0] counts[$], const ref bit valid[$],
                                    input check_plan_t case_plan);
    cluster_checks = 1;
    plan = case_plan;
    foreach (counts[i]) if (valid[i]) input_end[counts[i]] = i;
  endfunction

  function automatic void set_record_bounds(const ref record_bound_q_t bounds);
    record_bounds = bounds;
    have_record_bounds = 1;
  endfunction

  // check_order and skip_beams have a bit per beam
  function automatic void load(ref record_q_t want_records, ref trigger_q_t want_triggers,
                               input bit stall, input logic [3:0] check_order,
                               input logic [3:0] skip_beams);
    int beam;
    foreach (want_records[i]) begin
      beam = BEAMS > 1 ? int'(want_records[i].beat0[BEAM_LSB+:2]) : 0;
      if (int'(want_records[i].beat0[BEAM_LSB+:2]) >= BEAMS * TIERS || want_records[i].beat0[63])
        $fatal(1, "records.txt line %0d: beam field %0d with BEAMS = %0d", i + 1,
               want_records[i].beat0[63:BEAM_LSB], BEAMS);
      expected_records[beam].push_back(want_records[i]);
    end
    foreach (want_triggers[i]) begin
      if (want_triggers[i].beam >= BEAMS)
        $fatal(1, "triggers.txt line %0d: beam %0d with BEAMS = %0d", i + 1,
               want_triggers[i].beam, BEAMS);
      expected_triggers[want_triggers[i].beam].push_back(want_triggers[i]);
    end
    stall_mode = stall;
    for (beam = 0; beam < BEAMS; beam++) begin
      monotonic[beam] = check_order[beam];
      unchecked[beam] = skip_beams[beam];
    end
  endfunction

  function automatic void arm();
    armed = 1;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("scoreboard: %s", text);
  endfunction

  function automatic int spectra_ended();
    return spectrum_end_cycle.size();
  endfunction

  function automatic string beam_name(int beam);
    return BEAMS > 1 ? $sformatf("beam %0d ", beam) : "";
  endfunction

  // Everything expected must have arrived by the end of the drain
  function automatic void final_check();
    for (int beam = 0; beam < BEAMS; beam++) begin
      if (unchecked[beam]) continue;
      if (stall_mode && !stall_exact) begin
        dropped[beam] += expected_records[beam].size() - next_record[beam];
        records_dropped += expected_records[beam].size() - next_record[beam];
      end else if (next_record[beam] != expected_records[beam].size()) begin
        fail($sformatf("%s%0d of %0d expected records received", beam_name(beam),
                       next_record[beam], expected_records[beam].size()));
      end
      if (beam_triggers[beam] != expected_triggers[beam].size())
        fail($sformatf("%s%0d trigger pulses, expected %0d", beam_name(beam),
                       beam_triggers[beam], expected_triggers[beam].size()));
    end
    if (stall_mode && records_seen == 0 && expected_record_count() > 0)
      fail("sink stall case received no record at all");
    if (beat0_held) fail("record cut after its first beat");
    if (cluster_checks) check_trigger_latency();
    if (cluster_checks && have_record_bounds) check_record_bounds();
  endfunction

  function automatic int expected_record_count();
    int total;
    total = 0;
    for (int beam = 0; beam < BEAMS; beam++) total += expected_records[beam].size();
    return total;
  endfunction

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  function automatic bit same_record(record_t seen, record_t want, bit ignore_overflow);
    logic [63:0] mask1;
    mask1 = ~64'h0;
    if (ignore_overflow) mask1[OVERFLOW_BIT] = 1'b0;
    return seen.beat0 === want.beat0 && (seen.beat1 & mask1) === (want.beat1 & mask1);
  endfunction

  function automatic void take_record(record_t seen);
    int skip;
    int beam;
    int next;
    bit gap;
    record_t want;
    records_seen++;
    if (!armed || spectrum_end_cycle.size() == 0) begin
      fail($sformatf("record %016h %016h before any input of the case", seen.beat0, seen.beat1));
      return;
    end

    // Beam field, or tier field with one beam
    if (seen.beat0[63] !== 1'b0 || $isunknown(seen.beat0[BEAM_LSB+:2]) ||
        int'(seen.beat0[BEAM_LSB+:2]) >= BEAMS * TIERS) begin
      fail($sformatf("record %016h %016h: bits 63:61 read %b with BEAMS = %0d, TIERS = %0d",
                     seen.beat0, seen.beat1, seen.beat0[63:BEAM_LSB], BEAMS, TIERS));
      return;
    end
    beam = BEAMS > 1 ? int'(seen.beat0[BEAM_LSB+:2]) : 0;
    if (seen.beat1[STORM_BIT]) storm_records++;
    else free_records.push_back(seen);
    if (cluster_checks && TIERS > 1 && !seen.beat1[STORM_BIT]) check_tier_fields(seen);
    next = next_record[beam];

    if (monotonic[beam]) begin
      if (have_last_count[beam] && seen.beat0[47:0] < last_count[beam])
        fail($sformatf("%srecord counter %012h after %012h goes backward", beam_name(beam),
                       seen.beat0[47:0], last_count[beam]));
      last_count[beam]      = seen.beat0[47:0];
      have_last_count[beam] = 1;
    end
    if (unchecked[beam]) return;

    if (!stall_mode) begin
      if (next >= expected_records[beam].size()) begin
        fail($sformatf("extra %srecord %016h %016h", beam_name(beam), seen.beat0, seen.beat1));
        return;
      end
      want = expected_records[beam][next];
      if (!same_record(seen, want, 0))
        fail($sformatf(
             "%srecord %0d is %016h %016h, expected %016h %016h",
             beam_name(beam),
             next,
             seen.beat0,
             seen.beat1,
             want.beat0,
             want.beat1
             ));
      next_record[beam]++;
      return;
    end

    // Stall case: find the record further on in its beam, those skipped were
    // dropped by that beam's FIFO
    skip = 0;
    while (next + skip < expected_records[beam].size() && !same_record(
        seen, expected_records[beam][next+skip], 1
    ))
    skip++;
    if (next + skip >= expected_records[beam].size()) begin
      fail($sformatf(
           "%srecord %016h %016h matches no expected record from %0d on",
           beam_name(beam),
           seen.beat0,
           seen.beat1,
           next
           ));
      return;
    end
    if (stall_exact && skip > 0)
      fail($sformatf("%s%0d records dropped before record %0d, which the model keeps", beam_name(beam),
                     skip, next + skip));
    want = expected_records[beam][next+skip];
    gap  = (skip > 0);
    if (seen.beat1[OVERFLOW_BIT] !== (gap | want.beat1[OVERFLOW_BIT]))
      fail($sformatf(
           "%srecord %0d has OVERFLOW %b after %0d dropped",
           beam_name(beam),
           next + skip,
           seen.beat1[OVERFLOW_BIT],
           skip
           ));
    dropped[beam] += skip;
    records_dropped += skip;
    next_record[beam] += skip + 1;
  endfunction

  initial
    forever begin
      @(posedge i_clk);
      if (i_rst_n) begin
        if (i_cand_tvalid && i_cand_tready) begin
          if (!beat0_held) begin
            if (i_cand_tlast !== 1'b0) fail("tlast on the first beat of a record");
            beat0      = i_cand_tdata;
            beat0_held = 1;
          end else begin
            if (i_cand_tlast !== 1'b1) fail("no tlast on the second beat of a record");
            beat0_held = 0;
            take_record('{beat0: beat0, beat1: i_cand_tdata});
          end
        end

        if (armed && i_spec_tvalid && i_spec_tready && i_spec_tlast)
          spectrum_end_cycle.push_back(cycle);

        for (int beam = 0; beam < BEAMS; beam++) begin
          if (i_trig[beam] === 1'b1) take_trigger(beam);
          check_trigger_deadline(beam);
        end
      end
      cycle++;
    end

  // ==========================================================================
  // TRIGGERS
  // ==========================================================================
  function automatic void take_trigger(int beam);
    trigger_t want;
    int index;
    index = beam_triggers[beam];
    if (!armed || spectrum_end_cycle.size() == 0) begin
      fail($sformatf("%strigger before any input of the case", beam_name(beam)));
      return;
    end
    triggers_seen++;
    beam_triggers[beam]++;
    trigger_cycle.push_back(cycle);
    if (unchecked[beam]) return;
    if (index >= expected_triggers[beam].size()) begin
      fail($sformatf("extra %strigger pulse %0d", beam_name(beam), index));
      return;
    end
    want = expected_triggers[beam][index];
    if (want.ord < spectrum_end_cycle.size() &&
        cycle > spectrum_end_cycle[want.ord] + want.bound && late_reported[beam] <= index)
      fail($sformatf(
           "%strigger %0d came %0d cycles after spectrum %0d, bound %0d",
           beam_name(beam),
           index,
           cycle - spectrum_end_cycle[want.ord],
           want.ord,
           want.bound
           ));

    // Margin to the bound, from which the latency in periods is read off
    if (want.ord < spectrum_end_cycle.size())
      $display("%strigger %0d at cycle %0d, %0d cycles before its bound", beam_name(beam), index,
               cycle, spectrum_end_cycle[want.ord] + want.bound - cycle);
  endfunction

  // Tier of a planned tier, positions in order
  function automatic void check_tier_fields(record_t record);
    int tier;
    logic [12:0] low;
    logic [12:0] high;
    longint position;
    longint previous;
    tier = int'(record.beat0[BEAM_LSB+:2]);
    low  = {record.beat1[39:37], record.beat1[49:40]};
    high = {record.beat1[62:60], record.beat1[59:50]};
    if (tier >= plan.tiers)
      fail($sformatf("record %016h %016h from tier %0d, no plan of the case has more than %0d",
                     record.beat0, record.beat1, tier, plan.tiers));
    if (low > high)
      fail($sformatf("record %016h %016h: lowest position %0d above highest %0d", record.beat0,
                     record.beat1, low, high));
    if (!plan.one_layout) return;

    // With one tier layout in the case, the best member's position is known.
    // It lies in the cluster's range, and records of one time leave in
    // ascending position and then tier.
    position = best_position(record);
    if (position < longint'(low) || position > longint'(high))
      fail($sformatf("record %016h %016h: best position %0d outside %0d to %0d", record.beat0,
                     record.beat1, position, low, high));
    // Order by the unclipped positions, because tiers past the record's range
    // clip to the same value
    if (have_last_free && monotonic[0] && last_free.beat0[47:0] == record.beat0[47:0]) begin
      previous = tier_position(last_free);
      position = tier_position(record);
      if (previous > position ||
          (previous == position && last_free.beat0[BEAM_LSB+:2] >= record.beat0[BEAM_LSB+:2]))
        fail($sformatf("records %016h and %016h of one time out of position and tier order",
                       last_free.beat0, record.beat0));
    end
    last_free = record;
    have_last_free = 1;
  endfunction

  // One-tier trial position of the best member
  function automatic longint tier_position(record_t record);
    int tier;
    tier = int'(record.beat0[BEAM_LSB+:2]);
    return ((plan.dm0[tier] + longint'(record.beat0[57:48])) << tier) - plan.dm0[0];
  endfunction

  // The same, clipped as the record clips it
  function automatic longint best_position(record_t record);
    longint position;
    position = tier_position(record);
    if (position < 0) return 0;
    return position > 8191 ? 8191 : position;
  endfunction

  // Tier whose searched time a cluster waits on: the highest tier among its
  // members, or the tier above when the cluster reaches within DMWIN of it
  function automatic int waiting_tier(int tier, longint high);
    int top;
    top = tier;
    for (int k = tier + 1; k < plan.tiers; k++) if (high >= plan.low[k]) top = k;
    if (top + 1 < plan.tiers && high + longint'(plan.dmwin) * (64'd1 << (top + 1)) >=
        plan.low[top+1])
      top++;
    return top;
  endfunction

  // Latest cycle by which the trigger of a record's cluster is due. The
  // record gives the counter of its best member but not where that member
  // sits in its batch, so the batch is taken to end as late as it can. A
  // spectrum that never arrived is allowed a period and FE_TIMEOUT.
  function automatic bit trigger_due(record_t record, output longint due, output int wait_tier);
    int tier;
    longint high;
    longint scale;
    longint missing;
    longint ord;
    logic [47:0] last;
    tier = TIERS > 1 ? int'(record.beat0[BEAM_LSB+:2]) : 0;
    high = TIERS > 1 ? longint'({record.beat1[62:60], record.beat1[59:50]}) :
        longint'(record.beat1[59:50]);
    wait_tier = waiting_tier(tier, high);
    scale = (64'd1 << wait_tier) * plan.decim;
    last = record.beat0[47:0] + 48'(4 * scale - 1);
    for (missing = 0; missing < 4 * scale + 64; missing++)
      if (input_end.exists(last - 48'(missing))) break;
    if (missing == 4 * scale + 64) return 0;
    ord = input_end[last-48'(missing)];
    if (ord >= spectrum_end_cycle.size()) return 0;
    due = spectrum_end_cycle[ord] + missing * (plan.period + plan.timeout) +
        (plan.w + 8) * scale * plan.period;
    return 1;
  endfunction

  // Triggers carry no cluster, so they are matched to the records by time:
  // the n-th trigger must come by the n-th earliest due cycle. Storm records
  // have no trigger, and a dropped record leaves a spare one.
  function automatic void check_trigger_latency();
    longint due[$];
    longint cycle_due;
    int unjudged;
    int bound_tier;
    int judged[TIER_LEVELS];  // by the tier whose sample period sets the bound
    string by_tier;
    if (!monotonic[0]) begin
      $display("note: source numbering restarts, trigger latency per tier not checked");
      return;
    end
    unjudged = 0;
    judged   = '{default: 0};
    foreach (free_records[i])
      if (trigger_due(free_records[i], cycle_due, bound_tier)) begin
        due.push_back(cycle_due);
        judged[bound_tier]++;
      end else begin
        unjudged++;
      end
    due.sort();
    foreach (due[i]) begin
      if (i >= trigger_cycle.size()) begin
        fail($sformatf("%0d triggers for %0d records", trigger_cycle.size(), due.size()));
        break;
      end
      if (trigger_cycle[i] > due[i]) begin
        fail($sformatf("trigger %0d at cycle %0d, the record bound for it is cycle %0d", i,
                       trigger_cycle[i], due[i]));
        break;
      end
    end
    $display("trigger latency per tier: %0d records judged, %0d without input to judge from",
             due.size(), unjudged);
    if (TIERS > 1) begin
      by_tier = "";
      for (int tier = 0; tier < int'(TIERS); tier++)
        by_tier = {by_tier, $sformatf(" %0d", judged[tier])};
      $display("records judged by the bound of tier 0 to %0d:%s", TIERS - 1, by_tier);
    end
  endfunction

  // Each expected record but a storm record had a trigger, due a fixed number
  // of cycles after the last spectrum of the batch that the model names. That
  // spectrum's arrival is taken from the bench, so a hold-up of the input
  // moves the bound with it. Triggers are matched by time as above.
  function automatic void check_record_bounds();
    longint key[$];  // due cycle above the tier in the two low bits
    longint due;
    longint margin;
    int tier;
    int late;
    int judged[TIER_LEVELS];
    longint least[TIER_LEVELS];
    string by_tier;
    if (unchecked[0]) begin
      $display("note: triggers of the case are not checked, record bounds not judged");
      return;
    end
    foreach (record_bounds[i]) begin
      if (!record_bounds[i].valid) continue;
      if (record_bounds[i].ord >= spectrum_end_cycle.size()) begin
        fail($sformatf("record %0d counts its trigger bound from spectrum %0d, %0d spectra ended",
                       i, record_bounds[i].ord, spectrum_end_cycle.size()));
        continue;
      end
      due = spectrum_end_cycle[record_bounds[i].ord] + record_bounds[i].bound;
      key.push_back((due << 2) | longint'(record_bounds[i].tier));
    end
    key.sort();
    late   = 0;
    judged = '{default: 0};
    least  = '{default: 0};
    foreach (key[i]) begin
      due  = key[i] >>> 2;
      tier = int'(key[i] & 3);
      if (i >= trigger_cycle.size()) begin
        fail($sformatf("%0d triggers for %0d records that have one", trigger_cycle.size(),
                       key.size()));
        break;
      end
      margin = due - trigger_cycle[i];
      if (judged[tier] == 0 || margin < least[tier]) least[tier] = margin;
      judged[tier]++;
      if (margin < 0) begin
        late++;
        fail($sformatf("trigger %0d at cycle %0d, %0d cycles past the bound of tier %0d (cycle %0d)",
                       i, trigger_cycle[i], -margin, tier, due));
      end
    end
    by_tier = "";
    for (int k = 0; k < int'(TIERS); k++)
      by_tier = {by_tier, judged[k] > 0 ? $sformatf(" %0d (%0d)", judged[k], least[k]) : " 0 (-)"};
    $display("record bounds: %0d triggers judged, %0d late, by tier 0 to %0d with the least margin in cycles:%s",
             key.size(), late, TIERS - 1, by_tier);
  endfunction

  function automatic void check_trigger_deadline(int beam);
    trigger_t want;
    int index;
    index = beam_triggers[beam];
    if (index >= expected_triggers[beam].size() || late_reported[beam] > index) return;
    want = expected_triggers[beam][index];
    if (want.ord < spectrum_end_cycle.size() && cycle > spectrum_end_cycle[want.ord] + want.bound)
    begin
      fail($sformatf(
           "%strigger %0d missing %0d cycles after spectrum %0d",
           beam_name(beam),
           index,
           want.bound,
           want.ord
           ));
      late_reported[beam] = index + 1;
    end
  endfunction

endmodule
