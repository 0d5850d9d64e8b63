// Plan fields, statistics restarts and blanking of the S/N search, taken at each sweep start.
module igz_snr_plan
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_sweep_start,  // first beat of a sweep
    input  beam_t             i_beam,
    input  logic              i_epoch,
    input  logic              i_restart,
    input  time_t             i_time,         // batch time of lane 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t             i_plan,         // only the S/N fields and max_delay are used
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_clear,        // restart the beam's statistics
    output logic              o_sweep_blank,
    output logic  [BEAMS-1:0] o_blank,
    output logic  [SNR_W-1:0] o_thr,
    output logic  [     15:0] o_floor,
    output logic  [      3:0] o_rate
);

  // ==========================================================================
  // TYPES
  // ==========================================================================
  typedef enum logic [1:0] {
    PH_STALE = 2'd0,
    PH_WARM  = 2'd1,
    PH_LIVE  = 2'd2
  } phase_e;

  // ==========================================================================
  // PHASE
  // ==========================================================================
  // A plan switch marks every beam due for a restart, and each beam takes it
  // at its own next sweep, so a beam whose source is idle over a switch still
  // restarts when it comes back.
  localparam int unsigned BEAM_IDX_W = (BEAMS > 1) ? $clog2(BEAMS) : 1;

  logic                    started_r;
  logic                    epoch_r;
  logic   [     BEAMS-1:0] due_r;
  logic   [     BEAMS-1:0] due_nxt;
  phase_e                  phase_r       [BEAMS];
  logic   [           7:0] warm_left_r   [BEAMS];
  time_t                   restart_t_r   [BEAMS];
  phase_e                  phase_cur;
  logic   [           7:0] warm_left_cur;
  time_t                   restart_t_cur;
  phase_e                  phase_nxt;
  logic   [           7:0] warm_left_nxt;
  logic   [BEAM_IDX_W-1:0] beam;
  logic   [     SNR_W-1:0] thr_r;
  logic   [           7:0] warm_r;
  logic   [          15:0] floor_r;
  logic   [           3:0] rate_r;
  logic   [     DELAY_W:0] stale_len_r;
  logic                    new_epoch;
  logic                    restart;
  logic                    stale_done;
  logic                    stats_clear;
  logic                    blanked;
  logic                    sweep_blank_r;
  logic   [     BEAMS-1:0] blank_r;
  time_t                   since_restart;

  assign beam          = (BEAMS > 1) ? BEAM_IDX_W'(i_beam) : '0;
  assign phase_cur     = phase_r[beam];
  assign warm_left_cur = warm_left_r[beam];
  assign restart_t_cur = restart_t_r[beam];

  assign new_epoch     = !started_r || (i_epoch != epoch_r);
  // A single beam is due only before its first sweep, which is a new epoch anyway
  assign restart       = new_epoch || ((BEAMS > 1) && due_r[beam]) || i_restart;
  assign since_restart = i_time - restart_t_cur;
  assign stale_done    = (phase_cur == PH_STALE) && (since_restart >= TIME_W'(stale_len_r));

  always_comb begin
    due_nxt       = new_epoch ? '1 : due_r;
    due_nxt[beam] = 1'b0;
  end

  always_comb begin
    phase_nxt     = phase_cur;
    warm_left_nxt = warm_left_cur;
    stats_clear   = 1'b0;
    if (restart) begin
      phase_nxt   = PH_STALE;
      stats_clear = 1'b1;
    end else if (stale_done) begin
      phase_nxt     = PH_WARM;
      warm_left_nxt = warm_r;
      stats_clear   = 1'b1;
    end
    if (phase_nxt == PH_WARM && warm_left_nxt == '0) begin
      phase_nxt = PH_LIVE;
    end
    blanked = (phase_nxt != PH_LIVE);
    if (phase_nxt == PH_WARM) begin
      warm_left_nxt = warm_left_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r     <= 1'b0;
      epoch_r       <= 1'b0;
      due_r         <= '1;
      sweep_blank_r <= 1'b1;
      blank_r       <= '1;
      for (int b = 0; b < BEAMS; b++) begin
        phase_r[b]     <= PH_STALE;
        warm_left_r[b] <= '0;
      end
    end else if (i_sweep_start) begin
      started_r         <= 1'b1;
      epoch_r           <= i_epoch;
      due_r             <= due_nxt;
      phase_r[beam]     <= phase_nxt;
      warm_left_r[beam] <= warm_left_nxt;
      sweep_blank_r     <= blanked;
      blank_r[beam]     <= blanked;
    end
  end

  // ==========================================================================
  // PLAN FIELDS
  // ==========================================================================
  // Plan fields and the restart time are data, loaded only at a sweep start
  always_ff @(posedge i_clk) begin
    if (i_sweep_start && new_epoch) begin
      thr_r       <= i_plan.snr_thr;
      warm_r      <= i_plan.snr_warm;
      floor_r     <= i_plan.snr_floor;
      rate_r      <= i_plan.snr_rate;
      stale_len_r <= (DELAY_W + 1)'(i_plan.max_delay) + (DELAY_W + 1)'(16);
    end
    if (i_sweep_start && restart) begin
      restart_t_r[beam] <= i_time;
    end
  end

  assign o_clear       = stats_clear;
  assign o_sweep_blank = sweep_blank_r;
  assign o_blank       = blank_r;
  assign o_thr         = thr_r;
  assign o_floor       = floor_r;
  assign o_rate        = rate_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar b = 0; b < BEAMS; b++) begin : g_live
    a_live_not_blanked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r[b] == PH_LIVE) |-> !blank_r[b])
    else $error("igz_snr_plan: live phase of beam %0d with its search blanked", b);
  end

  a_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_start |-> 32'(i_beam) < BEAMS)
  else $error("igz_snr_plan: sweep of beam %0d beyond BEAMS", i_beam);
`endif

endmodule
