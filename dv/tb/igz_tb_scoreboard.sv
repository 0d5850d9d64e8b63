// Passive checker of the candidate stream and the trigger against a case.
module igz_tb_scoreboard
  import igz_tb_pkg::*;
#(
    parameter int unsigned BEAMS = 1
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

  localparam int unsigned OVERFLOW_BIT = 34;
  localparam int unsigned BEAM_LSB = 61;  // record beat 0 [62:61]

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
  endfunction

  // check_order and skip_beams have a bit per beam
  function automatic void load(ref record_q_t want_records, ref trigger_q_t want_triggers,
                               input bit stall, input logic [3:0] check_order,
                               input logic [3:0] skip_beams);
    int beam;
    foreach (want_records[i]) begin
      beam = int'(want_records[i].beat0[BEAM_LSB+:2]);
      if (beam >= BEAMS || want_records[i].beat0[63])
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
      if (stall_mode) begin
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

    // Beam field
    if (seen.beat0[63] !== 1'b0 || $isunknown(seen.beat0[BEAM_LSB+:2]) ||
        int'(seen.beat0[BEAM_LSB+:2]) >= BEAMS) begin
      fail($sformatf("record %016h %016h: bits 63:61 read %b with BEAMS = %0d", seen.beat0,
                     seen.beat1, seen.beat0[63:BEAM_LSB], BEAMS));
      return;
    end
    beam = int'(seen.beat0[BEAM_LSB+:2]);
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
