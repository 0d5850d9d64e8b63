// Storm detector of the clusterer, one state per beam.
module igz_clus_storm
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // LIMITS
    input  logic   [     15:0] i_storm_hits,
    input  logic   [      7:0] i_storm_batches,
    // SWEEP
    input  beam_t              i_beam,           // beam being swept
    input  logic               i_start,          // batch start taken
    input  logic               i_hit,            // hit taken
    input  logic               i_step,           // batch end, once the table is idle
    input  time_t              i_batch_time,
    input  count_t             i_batch_count,
    input  logic               i_batch_epoch,
    /* verilator lint_off UNUSEDSIGNAL */  // not recorded at one tier
    input  tier_t              i_batch_tier,
    /* verilator lint_on UNUSEDSIGNAL */
    // SWEPT BEAM
    output logic               o_storm,
    output time_t              o_storm_t,        // first sample of the running storm
    output logic               o_begins,
    output logic               o_dropped,        // hit taken by the storm
    output logic               o_end,
    output rec_t               o_rec,
    // EVERY BEAM
    output logic   [BEAMS-1:0] o_storm_beams
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  localparam int unsigned HITS_W = 17;  // hits per batch, saturating above any STORM_HITS
  localparam int unsigned RUN_W = 8;
  localparam int unsigned LENGTH_W = 16;

  beam_t                 beam_now;
  logic   [  HITS_W-1:0] hits_r;
  logic   [  HITS_W-1:0] hits_inc;
  logic   [   RUN_W-1:0] run_r             [BEAMS];
  logic   [   RUN_W-1:0] quiet_r           [BEAMS];
  logic   [LENGTH_W-1:0] length_r          [BEAMS];
  logic   [   BEAMS-1:0] storm_r;
  time_t                 storm_t_r         [BEAMS];
  count_t                storm_count_r     [BEAMS];
  logic   [   BEAMS-1:0] storm_epoch_r;
  tier_t                 storm_tier_r;

  logic   [   RUN_W-1:0] run_now;
  logic   [   RUN_W-1:0] quiet_now;
  logic   [LENGTH_W-1:0] length_now;
  logic                  storm_now;
  time_t                 storm_t_now;
  count_t                storm_count_now;
  logic                  storm_epoch_now;
  logic                  storm_begins;
  logic                  storm_end_now;
  logic                  storm_quiet_batch;
  logic   [   RUN_W-1:0] quiet_inc;
  logic   [   RUN_W-1:0] quiet_nxt;
  logic   [LENGTH_W-1:0] length_inc;

  assign beam_now = i_beam;

  always_comb begin
    run_now = run_r[0];
    quiet_now = quiet_r[0];
    length_now = length_r[0];
    storm_now = storm_r[0];
    storm_t_now = storm_t_r[0];
    storm_count_now = storm_count_r[0];
    storm_epoch_now = storm_epoch_r[0];
    for (int b = 1; b < BEAMS; b++) begin
      if (beam_now == beam_t'(b)) begin
        run_now = run_r[b];
        quiet_now = quiet_r[b];
        length_now = length_r[b];
        storm_now = storm_r[b];
        storm_t_now = storm_t_r[b];
        storm_count_now = storm_count_r[b];
        storm_epoch_now = storm_epoch_r[b];
      end
    end
  end

  // ==========================================================================
  // START AND END
  // ==========================================================================
  assign hits_inc = (&hits_r) ? hits_r : hits_r + 1'b1;
  assign storm_begins = i_hit && !storm_now && (hits_inc > HITS_W'(i_storm_hits)) &&
      ({1'b0, run_now} + 1'b1 >= {1'b0, i_storm_batches});

  assign storm_quiet_batch = (hits_r <= HITS_W'(i_storm_hits));
  assign quiet_inc = (&quiet_now) ? quiet_now : quiet_now + 1'b1;
  assign quiet_nxt = storm_quiet_batch ? quiet_inc : '0;
  assign length_inc = (&length_now) ? length_now : length_now + 1'b1;
  assign storm_end_now = i_step && storm_now && (quiet_nxt >= i_storm_batches);

  always_comb begin
    o_rec = '0;
    o_rec.count = storm_count_now;
    o_rec.size = length_inc;
    o_rec.flags.storm = 1'b1;
    o_rec.flags.epoch = storm_epoch_now;
    o_rec.beam = (TIERS > 1) ? storm_tier_r : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r <= '0;
    end else if (i_start) begin
      hits_r <= '0;
    end else if (i_hit) begin
      hits_r <= hits_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        run_r[b] <= '0;
        quiet_r[b] <= '0;
        length_r[b] <= '0;
      end
      storm_r <= '0;
    end else begin
      for (int b = 0; b < BEAMS; b++) begin
        if (beam_now == beam_t'(b)) begin
          if (storm_begins) begin
            storm_r[b] <= 1'b1;
            quiet_r[b] <= '0;
            length_r[b] <= '0;
            run_r[b] <= '0;
          end

          if (i_step) begin
            if (storm_r[b]) begin
              length_r[b] <= length_inc;
              quiet_r[b]  <= quiet_nxt;
              if (storm_end_now) begin
                storm_r[b] <= 1'b0;
                run_r[b]   <= '0;
              end
            end else if (!storm_quiet_batch) begin
              run_r[b] <= (&run_r[b]) ? run_r[b] : run_r[b] + 1'b1;
            end else begin
              run_r[b] <= '0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (storm_begins) begin
      storm_tier_r <= i_batch_tier;
    end
    for (int b = 0; b < BEAMS; b++) begin
      if (storm_begins && (beam_now == beam_t'(b))) begin
        storm_t_r[b] <= i_batch_time;
        storm_count_r[b] <= i_batch_count;
        storm_epoch_r[b] <= i_batch_epoch;
      end
    end
  end

  assign o_storm = storm_now;
  assign o_storm_t = storm_t_now;
  assign o_begins = storm_begins;
  assign o_dropped = i_hit && (storm_now || storm_begins);
  assign o_end = storm_end_now;
  assign o_storm_beams = storm_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [3:0] control;
  assign control = {o_storm, o_begins, o_dropped, o_end};

  a_begin_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_begins |-> !o_storm);
  a_end_in_storm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end |-> o_storm && i_step);
  a_drop_on_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropped |-> i_hit);
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      control
  ) && !$isunknown(
      o_storm_beams
  ));
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_storm |-> !$isunknown(o_storm_t));
  a_rec_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end |-> !$isunknown(o_rec));

  // A beam's storm starts and stops only while that beam is swept
  for (genvar b = 0; b < BEAMS; b++) begin : g_beam_check
    a_set_by_begin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        storm_r[b]
    ) |-> $past(
        storm_begins && (beam_now == beam_t'(b))
    ));
    a_cleared_by_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        storm_r[b]
    ) |-> $past(
        storm_end_now && (beam_now == beam_t'(b))
    ));
  end
`endif

endmodule
