// Generalized spectral kurtosis sums, inline block-end test and flags of the RFI excision unit.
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
    input  logic                      i_acc_last,     // last spectrum of the block
    // BLOCK-END TEST, SETTINGS STEADY WHILE A TEST RUNS
    input  logic                      i_sk_en,
    input  logic    [            3:0] i_sk_log2m,
    input  logic    [           15:0] i_sk_lo,        // unsigned 4.12
    input  logic    [           15:0] i_sk_hi,        // unsigned 4.12
    output logic                      o_test_done,
    output beam_t                     o_done_beam,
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
  localparam int unsigned HALF_W = S1_W;  // S1^2 is split into two halves for the multipliers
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
  logic                      acc1_last_r;
  logic                      acc2_valid_r;
  logic    [  CHAN_BITS-1:0] acc2_chan_r;
  dpower_t                   acc2_power_r;
  logic                      acc2_first_r;
  logic                      acc2_last_r;
  logic                      acc3_valid_r;
  logic    [  CHAN_BITS-1:0] acc3_chan_r;
  logic    [       S1_W-1:0] acc3_s1_r;
  logic    [       S2_W-1:0] acc3_s2_base_r;
  logic    [      PSQ_W-1:0] acc3_power_sq_r;
  logic                      acc3_last_r;
  logic                      acc4_valid_r;
  logic    [  CHAN_BITS-1:0] acc4_chan_r;
  sums_t                     acc4_sums_r;
  logic                      acc4_last_r;

  // TEST PIPELINE
  logic                      test_in;
  logic                      test1_valid_r;
  logic                      test2_valid_r;
  logic                      test3_valid_r;
  logic                      test4_valid_r;
  beam_t                     test1_beam_r;
  beam_t                     test2_beam_r;
  beam_t                     test3_beam_r;
  beam_t                     test4_beam_r;
  logic    [  CHAN_BITS-1:0] test1_chan_r;
  logic    [  CHAN_BITS-1:0] test2_chan_r;
  logic    [  CHAN_BITS-1:0] test3_chan_r;
  logic    [  CHAN_BITS-1:0] test4_chan_r;
  logic    [       SQ_W-1:0] sq_r;
  logic    [      MS2_W-1:0] test1_ms2_r;
  logic    [      MS2_W-1:0] test2_ms2_r;
  logic    [      MS2_W-1:0] test3_ms2_r;
  logic    [     PART_W-1:0] lo_high_r;
  logic    [     PART_W-1:0] lo_low_r;
  logic    [     PART_W-1:0] hi_high_r;
  logic    [     PART_W-1:0] hi_low_r;
  logic    [     PROD_W-1:0] prod_lo_r;
  logic    [     PROD_W-1:0] prod_hi_r;
  logic                      lo_ok_r;
  logic                      hi_ok_r;

  // FLAGS
  logic                      flag_new;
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

  assign ram_rd_en   = i_acc_valid;
  assign ram_rd_addr = sums_addr(i_acc_beam, i_acc_chan);
  assign ram_wr_en   = acc4_valid_r;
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
    acc1_last_r <= i_acc_last;

    acc2_chan_r <= acc1_chan_r;
    acc2_power_r <= acc1_power_r;
    acc2_first_r <= acc1_first_r;
    acc2_last_r <= acc1_last_r;

    // The first spectrum of a block starts the sums afresh
    acc3_chan_r <= acc2_chan_r;
    acc3_s1_r <= (acc2_first_r ? '0 : sums_r.s1) + S1_W'(acc2_power_r);
    acc3_s2_base_r <= acc2_first_r ? '0 : sums_r.s2;
    acc3_power_sq_r <= acc2_power_r * acc2_power_r;
    acc3_last_r <= acc2_last_r;

    acc4_chan_r <= acc3_chan_r;
    acc4_sums_r.s1 <= acc3_s1_r;
    acc4_sums_r.s2 <= acc3_s2_base_r + S2_W'(acc3_power_sq_r);
    acc4_last_r <= acc3_last_r;
  end

  // ==========================================================================
  // TEST PIPELINE
  // ==========================================================================
  // The final sums of the block's last spectrum are tested as they are written back
  assign test_in = acc4_valid_r && acc4_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test1_valid_r <= 1'b0;
      test2_valid_r <= 1'b0;
      test3_valid_r <= 1'b0;
      test4_valid_r <= 1'b0;
    end else begin
      test1_valid_r <= test_in;
      test2_valid_r <= test1_valid_r;
      test3_valid_r <= test2_valid_r;
      test4_valid_r <= test3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    test1_beam_r <= acc4_beam_r;
    test2_beam_r <= test1_beam_r;
    test3_beam_r <= test2_beam_r;
    test4_beam_r <= test3_beam_r;
    test1_chan_r <= acc4_chan_r;
    test2_chan_r <= test1_chan_r;
    test3_chan_r <= test2_chan_r;
    test4_chan_r <= test3_chan_r;
  end

  // S1^2 and M S2 scaled to the bounds' fraction
  always_ff @(posedge i_clk) begin
    if (test_in) begin
      sq_r <= SQ_W'(acc4_sums_r.s1) * SQ_W'(acc4_sums_r.s1);
      test1_ms2_r <= MS2_W'(acc4_sums_r.s2) << (BOUND_FRAC + 32'(i_sk_log2m));
    end
  end

  // Both bound products, each from two halves of S1^2
  always_ff @(posedge i_clk) begin
    if (test1_valid_r) begin
      lo_high_r <= sq_r[SQ_W-1:HALF_W] * i_sk_lo;
      lo_low_r <= sq_r[HALF_W-1:0] * i_sk_lo;
      hi_high_r <= sq_r[SQ_W-1:HALF_W] * i_sk_hi;
      hi_low_r <= sq_r[HALF_W-1:0] * i_sk_hi;
      test2_ms2_r <= test1_ms2_r;
    end
    if (test2_valid_r) begin
      prod_lo_r   <= {lo_high_r, HALF_W'(0)} + PROD_W'(lo_low_r);
      prod_hi_r   <= {hi_high_r, HALF_W'(0)} + PROD_W'(hi_low_r);
      test3_ms2_r <= test2_ms2_r;
    end
    if (test3_valid_r) begin
      lo_ok_r <= prod_lo_r <= PROD_W'(test3_ms2_r);
      hi_ok_r <= PROD_W'(test3_ms2_r) <= prod_hi_r;
    end
  end

  assign flag_new  = i_sk_en && !(lo_ok_r && hi_ok_r);
  assign flag_last = (test4_chan_r == CHAN_BITS'(NCHAN - 1));

  // ==========================================================================
  // FLAGS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_ev_r <= 1'b0;
    end else begin
      flag_ev_r <= test4_valid_r && flag_new;
    end
  end

  // A clear of one beam and a flag write of another can meet in one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
    end else begin
      if (test4_valid_r) begin
        flags_r[sums_addr(test4_beam_r, test4_chan_r)] <= flag_new;
      end
      if (i_flags_clear) begin
        flags_r[sums_addr(i_clear_beam, '0)+:NCHAN] <= '0;
      end
    end
  end

  assign o_flags = flags_r;
  assign o_flag_ev = flag_ev_r;
  assign o_test_done = test4_valid_r && flag_last;
  assign o_done_beam = test4_beam_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Beams whose block has been read to its last channel and whose flags are not all stored
  logic [BEAMS-1:0] test_open_r;
  logic             test_busy;
  assign test_busy = test_in || test1_valid_r || test2_valid_r || test3_valid_r || test4_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_open_r <= '0;
    end else begin
      for (int unsigned beam = 0; beam < BEAMS; beam++) begin
        if (i_acc_valid && i_acc_last && (i_acc_chan == CHAN_BITS'(NCHAN - 1)) &&
            (32'(i_acc_beam) == beam)) begin
          test_open_r[beam] <= 1'b1;
        end else if (o_test_done && (32'(o_done_beam) == beam)) begin
          test_open_r[beam] <= 1'b0;
        end
      end
    end
  end

  a_settings_steady_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_busy |=> $stable(
      {i_sk_en, i_sk_log2m, i_sk_lo, i_sk_hi}
  ));
  a_log2m_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_in |-> (i_sk_log2m <= 4'(LOG2M_MAX)));
  a_clear_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flags_clear |-> (32'(i_clear_beam) < BEAMS));
  a_clear_not_tested_beam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flags_clear && test4_valid_r |-> (i_clear_beam != test4_beam_r));
  // A beam's next spectrum is accumulated only once its test has stored every flag
  a_acc_after_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> !test_open_r[BEAM_IDX_W'(i_acc_beam)]);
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
      {i_acc_valid, i_flags_clear}
  ));
`endif

endmodule
