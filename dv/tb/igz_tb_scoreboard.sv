// Passive checker of the candidate stream and the trigger against a case.
module igz_tb_scoreboard
  import igz_tb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_spec_tvalid,
    input logic        i_spec_tready,
    input logic        i_spec_tlast,
    input logic        i_cand_tvalid,
    input logic        i_cand_tready,
    input logic [63:0] i_cand_tdata,
    input logic        i_cand_tlast,
    input logic        i_trig
);

  localparam int unsigned OVERFLOW_BIT = 34;

  // ==========================================================================
  // STATE
  // ==========================================================================
  record_q_t expected_records;
  trigger_q_t expected_triggers;
  longint spectrum_end_cycle[$];  // cycle of the last beat of each spectrum

  longint cycle = 0;
  bit armed = 0;  // a case is running and its spectra are counted
  bit stall_mode = 0;  // records may be dropped by the candidate FIFO
  bit monotonic = 1;  // spectrum counters of records must not go backward
  int next_record = 0;  // index into expected_records
  int records_seen = 0;
  int records_dropped = 0;
  int triggers_seen = 0;
  int late_reported = 0;  // triggers already reported past their bound
  int errors = 0;
  bit have_last_count = 0;
  logic [47:0] last_count;
  logic [63:0] beat0;
  bit beat0_held = 0;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  function automatic void clear();
    expected_records.delete();
    expected_triggers.delete();
    spectrum_end_cycle.delete();
    armed           = 0;
    next_record     = 0;
    records_seen    = 0;
    records_dropped = 0;
    triggers_seen   = 0;
    late_reported   = 0;
    have_last_count = 0;
    beat0_held      = 0;
  endfunction

  function automatic void load(ref record_q_t want_records, ref trigger_q_t want_triggers,
                               input bit stall, input bit check_order);
    expected_records  = want_records;
    expected_triggers = want_triggers;
    stall_mode        = stall;
    monotonic         = check_order;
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

  // Everything expected must have arrived by the end of the drain
  function automatic void final_check();
    if (stall_mode) begin
      records_dropped += expected_records.size() - next_record;
      if (records_seen == 0 && expected_records.size() > 0)
        fail("sink stall case received no record at all");
    end else if (next_record != expected_records.size()) begin
      fail($sformatf("%0d of %0d expected records received", next_record, expected_records.size()));
    end
    if (triggers_seen != expected_triggers.size())
      fail($sformatf("%0d trigger pulses, expected %0d", triggers_seen, expected_triggers.size()));
    if (beat0_held) fail("record cut after its first beat");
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
    bit gap;
    record_t want;
    records_seen++;
    if (!armed || spectrum_end_cycle.size() == 0) begin
      fail($sformatf("record %016h %016h before any input of the case", seen.beat0, seen.beat1));
      return;
    end

    if (monotonic) begin
      if (have_last_count && seen.beat0[47:0] < last_count)
        fail($sformatf(
             "record counter %012h after %012h goes backward", seen.beat0[47:0], last_count));
      last_count      = seen.beat0[47:0];
      have_last_count = 1;
    end

    if (!stall_mode) begin
      if (next_record >= expected_records.size()) begin
        fail($sformatf("extra record %016h %016h", seen.beat0, seen.beat1));
        return;
      end
      want = expected_records[next_record];
      if (!same_record(seen, want, 0))
        fail($sformatf(
             "record %0d is %016h %016h, expected %016h %016h",
             next_record,
             seen.beat0,
             seen.beat1,
             want.beat0,
             want.beat1
             ));
      next_record++;
      return;
    end

    // Stall case: find the record further on, those skipped were dropped
    skip = 0;
    while (next_record + skip < expected_records.size() && !same_record(
        seen, expected_records[next_record+skip], 1
    ))
    skip++;
    if (next_record + skip >= expected_records.size()) begin
      fail($sformatf(
           "record %016h %016h matches no expected record from %0d on",
           seen.beat0,
           seen.beat1,
           next_record
           ));
      return;
    end
    want = expected_records[next_record+skip];
    gap  = (skip > 0);
    if (seen.beat1[OVERFLOW_BIT] !== (gap | want.beat1[OVERFLOW_BIT]))
      fail($sformatf(
           "record %0d has OVERFLOW %b after %0d dropped",
           next_record + skip,
           seen.beat1[OVERFLOW_BIT],
           skip
           ));
    records_dropped += skip;
    next_record += skip + 1;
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

        if (i_trig === 1'b1) take_trigger();
        check_trigger_deadline();
      end
      cycle++;
    end

  // ==========================================================================
  // TRIGGERS
  // ==========================================================================
  function automatic void take_trigger();
    trigger_t want;
    if (!armed || spectrum_end_cycle.size() == 0) begin
      fail("trigger before any input of the case");
      return;
    end
    if (triggers_seen >= expected_triggers.size()) begin
      fail($sformatf("extra trigger pulse %0d", triggers_seen));
      triggers_seen++;
      return;
    end
    want = expected_triggers[triggers_seen];
    if (want.ord < spectrum_end_cycle.size() &&
        cycle > spectrum_end_cycle[want.ord] + want.bound && late_reported <= triggers_seen)
      fail($sformatf(
           "trigger %0d came %0d cycles after spectrum %0d, bound %0d",
           triggers_seen,
           cycle - spectrum_end_cycle[want.ord],
           want.ord,
           want.bound
           ));
    triggers_seen++;
  endfunction

  function automatic void check_trigger_deadline();
    trigger_t want;
    if (triggers_seen >= expected_triggers.size() || late_reported > triggers_seen) return;
    want = expected_triggers[triggers_seen];
    if (want.ord < spectrum_end_cycle.size() && cycle > spectrum_end_cycle[want.ord] + want.bound)
    begin
      fail($sformatf(
           "trigger %0d missing %0d cycles after spectrum %0d", triggers_seen, want.bound, want.ord
           ));
      late_reported = triggers_seen + 1;
    end
  endfunction

endmodule
