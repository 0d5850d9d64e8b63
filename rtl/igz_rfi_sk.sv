// Generalized spectral kurtosis sums, block-end test and flags of the RFI excision unit.
module igz_rfi_sk
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned BEAMS = 1,
    localparam int unsigned CHAN_BITS = $clog2(NCHAN)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // ACCUMULATION, ONE CHANNEL PER CYCLE
    input  logic                      i_acc_valid,
    input  logic    [  CHAN_BITS-1:0] i_acc_chan,
    input  beam_t                     i_acc_beam,
    input  dpower_t                   i_acc_power,
    input  logic                      i_acc_first,    // first spectrum of the block
    // BLOCK-END TEST
    input  logic                      i_test_start,
    input  beam_t                     i_test_beam,
    input  logic                      i_sk_en,
    input  logic    [            3:0] i_sk_log2m,
    input  logic    [           15:0] i_sk_lo,        // unsigned 4.12
    input  logic    [           15:0] i_sk_hi,        // unsigned 4.12
    output logic                      o_test_busy,
    output logic                      o_test_done,
    // FLAGS
    input  logic                      i_flags_clear,
    input  beam_t                     i_clear_beam,
    output logic    [BEAMS*NCHAN-1:0] o_flags,        // bit NCHAN b + c for beam b, channel c
    output logic                      o_flag_ev
);

  localparam int unsigned LOG2M_MAX = 8;
  localparam int unsigned BOUND_W = 16;
  localparam int unsigned BOUND_FRAC = 12;
  localparam int unsigned S1_W = DPOWER_W + LOG2M_MAX;
  localparam int unsigned S2_W = 2 * DPOWER_W + LOG2M_MAX;
  localparam int unsigned SUMS_W = S1_W + S2_W;
  localparam int unsigned SQ_W = 2 * S1_W;
  localparam int unsigned PROD_W = SQ_W + BOUND_W;
  localparam int unsigned MS2_W = S2_W + BOUND_FRAC + LOG2M_MAX;
  localparam int unsigned PSQ_W = 2 * DPOWER_W;
  localparam int unsigned HALF_W = S1_W;  // S1^2 is split into two halves for the multiplier
  localparam int unsigned PART_W = HALF_W + BOUND_W;
  localparam int unsigned BEAM_IDX_W = (BEAMS > 1) ? $clog2(BEAMS) : 1;
  localparam int unsigned SUMS_ADDR_W = $clog2(BEAMS * NCHAN);

  // Address of a channel's sums and flag, beam above channel
  /* verilator lint_off UNUSEDSIGNAL */  // one beam leaves the beam field unused
  function automatic logic [SUMS_ADDR_W-1:0] sums_addr(beam_t beam, logic [CHAN_BITS-1:0] chan);
    sums_addr = (BEAMS > 1) ? SUMS_ADDR_W'({beam[BEAM_IDX_W-1:0], chan}) : SUMS_ADDR_W'(chan);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic [S1_W-1:0] s1;
    logic [S2_W-1:0] s2;
  } sums_t;

  // SUMS RAM
  logic                      ram_wr_en;
  logic    [SUMS_ADDR_W-1:0] ram_wr_addr;
  sums_t                     ram_wr_data;
  logic                      ram_rd_en;
  logic    [SUMS_ADDR_W-1:0] ram_rd_addr;
  sums_t                     ram_rd_data;
  sums_t                     sums_r;

  // ACCUMULATION PIPELINE
  logic                      acc1_valid_r;
  logic    [  CHAN_BITS-1:0] acc1_chan_r;
  beam_t                     acc1_beam_r;
  beam_t                     acc2_beam_r;
  beam_t                     acc3_beam_r;
  beam_t                     acc4_beam_r;
  dpower_t                   acc1_power_r;
  logic                      acc1_first_r;
  logic                      acc2_valid_r;
  logic    [  CHAN_BITS-1:0] acc2_chan_r;
  dpower_t                   acc2_power_r;
  logic                      acc2_first_r;
  logic                      acc3_valid_r;
  logic    [  CHAN_BITS-1:0] acc3_chan_r;
  logic    [       S1_W-1:0] acc3_s1_r;
  logic    [       S2_W-1:0] acc3_s2_base_r;
  logic    [      PSQ_W-1:0] acc3_power_sq_r;
  logic                      acc4_valid_r;
  logic    [  CHAN_BITS-1:0] acc4_chan_r;
  sums_t                     acc4_sums_r;
  logic                      acc_busy;

  // TEST SEQUENCER
  logic                      test_pending_r;
  logic                      test_run_r;
  logic                      test_phase_r;
  logic    [  CHAN_BITS-1:0] test_issue_chan_r;
  logic                      test_issue_done_r;
  logic                      test_issue;
  logic                      test_begin;
  logic                      sk_en_r;
  logic    [            3:0] sk_log2m_r;
  logic    [    BOUND_W-1:0] sk_lo_r;
  logic    [    BOUND_W-1:0] sk_hi_r;
  beam_t                     test_beam_r;

  // TEST PIPELINE
  logic                      test1_valid_r;
  logic                      test2_valid_r;
  logic                      test3_valid_r;
  logic                      test4_valid_r;
  logic                      test5_valid_r;
  logic                      test6_valid_r;
  logic    [       SQ_W-1:0] sq_r;
  logic    [      MS2_W-1:0] ms2_r;
  logic    [      MS2_W-1:0] ms2_hold_r;
  logic    [    BOUND_W-1:0] mul_bound_r;
  logic    [     PART_W-1:0] part_high_r;
  logic    [     PART_W-1:0] part_low_r;
  logic    [     PROD_W-1:0] prod_r;
  logic                      lo_ok_r;
  logic                      in_bounds;
  logic                      flag_new;
  logic    [  CHAN_BITS-1:0] flag_chan_r;
  logic                      flag_last;
  logic    [BEAMS*NCHAN-1:0] flags_r;
  logic                      flag_ev_r;

  // ==========================================================================
  // SUMS RAM
  // ==========================================================================
  igz_ram_2p #(
      .DEPTH(BEAMS * NCHAN),
      .WIDTH(SUMS_W)
  ) u_sums_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask({SUMS_W{1'b1}}),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  assign ram_rd_en = i_acc_valid || test_issue;
  assign ram_rd_addr = test_issue ? sums_addr(
      test_beam_r, test_issue_chan_r
  ) : sums_addr(
      i_acc_beam, i_acc_chan
  );
  assign ram_wr_en = acc4_valid_r;
  assign ram_wr_addr = sums_addr(acc4_beam_r, acc4_chan_r);
  assign ram_wr_data = acc4_sums_r;

  // Macro output goes straight into this register, with no enable in front
  always_ff @(posedge i_clk) begin
    sums_r <= ram_rd_data;
  end

  // ==========================================================================
  // ACCUMULATION
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc1_valid_r <= 1'b0;
      acc2_valid_r <= 1'b0;
      acc3_valid_r <= 1'b0;
      acc4_valid_r <= 1'b0;
    end else begin
      acc1_valid_r <= i_acc_valid;
      acc2_valid_r <= acc1_valid_r;
      acc3_valid_r <= acc2_valid_r;
      acc4_valid_r <= acc3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    acc1_chan_r <= i_acc_chan;
    acc1_beam_r <= i_acc_beam;
    acc2_beam_r <= acc1_beam_r;
    acc3_beam_r <= acc2_beam_r;
    acc4_beam_r <= acc3_beam_r;
    acc1_power_r <= i_acc_power;
    acc1_first_r <= i_acc_first;

    acc2_chan_r <= acc1_chan_r;
    acc2_power_r <= acc1_power_r;
    acc2_first_r <= acc1_first_r;

    // The first spectrum of a block starts the sums afresh
    acc3_chan_r <= acc2_chan_r;
    acc3_s1_r <= (acc2_first_r ? '0 : sums_r.s1) + S1_W'(acc2_power_r);
    acc3_s2_base_r <= acc2_first_r ? '0 : sums_r.s2;
    acc3_power_sq_r <= acc2_power_r * acc2_power_r;

    acc4_chan_r <= acc3_chan_r;
    acc4_sums_r.s1 <= acc3_s1_r;
    acc4_sums_r.s2 <= acc3_s2_base_r + S2_W'(acc3_power_sq_r);
  end

  assign acc_busy   = acc1_valid_r || acc2_valid_r || acc3_valid_r || acc4_valid_r;

  // ==========================================================================
  // TEST SEQUENCER
  // ==========================================================================
  // The test waits for the last accumulation of the block to be written back.
  // One multiplier serves both bounds, so a channel is read every other cycle.
  assign test_begin = test_pending_r && !test_run_r && !acc_busy && !i_acc_valid;
  assign test_issue = test_run_r && !test_phase_r && !test_issue_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_pending_r <= 1'b0;
      test_run_r <= 1'b0;
      test_phase_r <= 1'b0;
      test_issue_chan_r <= '0;
      test_issue_done_r <= 1'b0;
    end else begin
      if (i_test_start) begin
        test_pending_r <= 1'b1;
      end else if (test6_valid_r && flag_last) begin
        test_pending_r <= 1'b0;
      end

      if (test_begin) begin
        test_run_r <= 1'b1;
        test_phase_r <= 1'b0;
        test_issue_chan_r <= '0;
        test_issue_done_r <= 1'b0;
      end else if (test_run_r) begin
        test_phase_r <= !test_phase_r;
        if (test_issue) begin
          test_issue_chan_r <= test_issue_chan_r + 1'b1;
          test_issue_done_r <= (test_issue_chan_r == CHAN_BITS'(NCHAN - 1));
        end
        if (test6_valid_r && flag_last) begin
          test_run_r <= 1'b0;
        end
      end
    end
  end

  // Bounds held for the whole test
  always_ff @(posedge i_clk) begin
    if (i_test_start) begin
      sk_en_r <= i_sk_en;
      sk_log2m_r <= i_sk_log2m;
      sk_lo_r <= i_sk_lo;
      sk_hi_r <= i_sk_hi;
      test_beam_r <= i_test_beam;
    end
  end

  // ==========================================================================
  // TEST PIPELINE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test1_valid_r <= 1'b0;
      test2_valid_r <= 1'b0;
      test3_valid_r <= 1'b0;
      test4_valid_r <= 1'b0;
      test5_valid_r <= 1'b0;
      test6_valid_r <= 1'b0;
    end else begin
      test1_valid_r <= test_issue;
      test2_valid_r <= test1_valid_r;
      test3_valid_r <= test2_valid_r;
      test4_valid_r <= test3_valid_r;
      test5_valid_r <= test4_valid_r;
      test6_valid_r <= test5_valid_r;
    end
  end

  // S1^2 and M S2 scaled to the bounds' fraction
  always_ff @(posedge i_clk) begin
    if (test2_valid_r) begin
      sq_r  <= SQ_W'(sums_r.s1) * SQ_W'(sums_r.s1);
      ms2_r <= MS2_W'(sums_r.s2) << (BOUND_FRAC + 32'(sk_log2m_r));
    end
  end

  // One two-stage multiplier forms the lower bound product, then the upper
  always_ff @(posedge i_clk) begin
    if (test2_valid_r) begin
      mul_bound_r <= sk_lo_r;
    end else if (test3_valid_r) begin
      mul_bound_r <= sk_hi_r;
    end
    if (test3_valid_r || test4_valid_r) begin
      part_high_r <= sq_r[SQ_W-1:HALF_W] * mul_bound_r;
      part_low_r  <= sq_r[HALF_W-1:0] * mul_bound_r;
    end
    if (test4_valid_r || test5_valid_r) begin
      prod_r <= {part_high_r, HALF_W'(0)} + PROD_W'(part_low_r);
    end
    if (test4_valid_r) begin
      ms2_hold_r <= ms2_r;
    end
    if (test5_valid_r) begin
      lo_ok_r <= prod_r <= PROD_W'(ms2_hold_r);
    end
  end

  assign in_bounds = lo_ok_r && (PROD_W'(ms2_hold_r) <= prod_r);
  assign flag_new  = sk_en_r && !in_bounds;
  assign flag_last = (flag_chan_r == CHAN_BITS'(NCHAN - 1));

  // ==========================================================================
  // FLAGS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_ev_r <= 1'b0;
    end else begin
      flag_ev_r <= test6_valid_r && flag_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
      flag_chan_r <= '0;
    end else if (i_flags_clear) begin
      flags_r[sums_addr(i_clear_beam, '0)+:NCHAN] <= '0;
    end else begin
      if (test_begin) begin
        flag_chan_r <= '0;
      end else if (test6_valid_r) begin
        flags_r[sums_addr(test_beam_r, flag_chan_r)] <= flag_new;
        flag_chan_r <= flag_chan_r + 1'b1;
      end
    end
  end

  assign o_flags = flags_r;
  assign o_flag_ev = flag_ev_r;
  assign o_test_busy = test_pending_r;
  assign o_test_done = test6_valid_r && flag_last;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(test_issue && i_acc_valid));
  a_no_acc_during_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_run_r |-> !i_acc_valid);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_test_start |-> !test_pending_r);
  a_no_clear_during_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flags_clear |-> !test_pending_r);
  a_bounds_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(test3_valid_r && test4_valid_r));
  a_log2m_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_run_r |-> (sk_log2m_r <= 4'(LOG2M_MAX)));
  a_beam_steady_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_pending_r |=> $stable(test_beam_r));
  a_clear_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flags_clear |-> (32'(i_clear_beam) < BEAMS));
  // A channel's sums are read again only after their write-back
  a_sums_no_rmw_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |->
      !(acc1_valid_r && (sums_addr(
      acc1_beam_r, acc1_chan_r
  ) == ram_rd_addr)) && !(acc2_valid_r && (sums_addr(
      acc2_beam_r, acc2_chan_r
  ) == ram_rd_addr)) && !(acc3_valid_r && (sums_addr(
      acc3_beam_r, acc3_chan_r
  ) == ram_rd_addr)) && !(acc4_valid_r && (sums_addr(
      acc4_beam_r, acc4_chan_r
  ) == ram_rd_addr)));
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_acc_valid, i_test_start, i_flags_clear}
  ));
`endif

endmodule
