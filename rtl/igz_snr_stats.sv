// Noise entries of every width and DM group, held in the stats RAM and updated once per group.
module igz_snr_stats
  import igz_pkg::*;
#(
    parameter  int unsigned NDM_MAX = 1024,
    parameter  int unsigned BEAMS   = 1,
    parameter  int unsigned TIERS   = 1,
    parameter  int unsigned MEAN_W  = 22,
    parameter  int unsigned DEV_W   = 22,
    parameter  int unsigned THRS_W  = 23,
    parameter  int unsigned RECIP_W = 16,
    parameter  int unsigned SHIFT_W = 5,
    parameter  int unsigned SUM_W   = 30,
    parameter  int unsigned ABS_W   = 29,
    parameter  int unsigned OVER_W  = 7,
    parameter  int unsigned AGE_W   = 11,
    parameter  int unsigned SLOT_W  = 3,
    localparam int unsigned NGROUP  = NDM_MAX / DM_PER_GROUP,
    localparam int unsigned GROUP_W = (NGROUP > 1) ? $clog2(NGROUP) : 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // BEATS
    input  logic                                   i_box_valid,
    input  logic                                   i_first_dm,
    input  logic                                   i_last_dm,
    input  logic                                   i_group_first,  // of the arriving beat
    input  logic                                   i_group_last,
    input  logic        [GROUP_W-1:0]              i_group_in,
    /* verilator lint_off UNUSEDSIGNAL */
    input  beam_t                                  i_beam,         // of the arriving beat
    input  logic        [GROUP_W-1:0]              i_tier_first,   // groups of its tier, TIERS > 1
    input  logic        [GROUP_W-1:0]              i_tier_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [GROUP_W-1:0]              i_group,        // of the last beat taken
    input  logic        [ SLOT_W-1:0]              i_slot,         // cycles since that beat
    // PLAN
    input  logic                                   i_clear,        // restart with this sweep start
    input  logic        [  SNR_W-1:0]              i_thr,
    input  logic        [       15:0]              i_floor,
    input  logic        [        3:0]              i_rate,
    // SUMS OF THE GROUP'S WIDTH-1 VALUES
    input  logic                                   i_update,       // the sums are complete
    input  logic signed [  SUM_W-1:0]              i_sum,
    input  logic        [  ABS_W-1:0]              i_abs,
    input  logic        [ OVER_W-1:0]              i_cut,
    input  logic        [ OVER_W-1:0]              i_far,
    // ENTRIES OF THE GROUP BEING SCORED
    output logic        [  AGE_W-1:0]              o_age,
    output logic        [ WIDTHS-1:0][ MEAN_W-1:0] o_mean,
    output logic        [ WIDTHS-1:0][  DEV_W-1:0] o_dev,
    output logic        [ WIDTHS-1:0][ THRS_W-1:0] o_thr_sigma,
    output logic        [ WIDTHS-1:0][RECIP_W-1:0] o_recip,
    output logic        [ WIDTHS-1:0][SHIFT_W-1:0] o_shift,
    output logic                                   o_ready
);

  // ==========================================================================
  // PARAMETERS AND TYPES
  // ==========================================================================
  localparam int unsigned LOW_W = 10;  // width-1 mean and deviation bits below Q.6
  localparam int unsigned ROW_W = MEAN_W + DEV_W + THRS_W + RECIP_W + SHIFT_W + 2 * LOW_W;
  localparam int unsigned STAT_ADDR_W = WIDTH_CODE_W + GROUP_W;
  localparam int unsigned GROUP_VALUES = DM_PER_GROUP * LANES;
  localparam int unsigned RUN_W = 2;  // held updates in a row
  localparam int unsigned WIDTH_LAST = WIDTHS - 1;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [RUN_W-1:0] run_t;

  // Rows of width codes 1 to 4 leave the two fraction fields at zero
  typedef struct packed {
    logic [LOW_W-1:0]         dev_low;
    logic [LOW_W-1:0]         mean_low;
    logic [SHIFT_W-1:0]       shift;
    logic [RECIP_W-1:0]       recip;
    logic [THRS_W-1:0]        thr_sigma;
    logic [DEV_W-1:0]         dev;
    logic signed [MEAN_W-1:0] mean;
  } entry_t;

  logic sweep_start;
  logic group_read;

  assign sweep_start = i_box_valid && i_first_dm;
  assign group_read  = i_box_valid && i_group_first;

  // ==========================================================================
  // GROUP STATES
  // ==========================================================================
  localparam int unsigned BEAM_NGROUP = NGROUP / BEAMS;

  age_t              group_age_r                                        [NGROUP];
  run_t              group_run_r                                        [NGROUP];
  age_t              age_cur_r;  // state of the group being scored
  run_t              run_cur_r;
  age_t              age_upd;
  run_t              run_upd;
  logic [NGROUP-1:0] group_clear;  // groups of the sweep's beam or tier

  // A restart clears only the groups of the beam or tier it belongs to
  always_comb begin
    for (int unsigned g = 0; g < NGROUP; g++) begin
      if (TIERS > 1) begin
        group_clear[g] = sweep_start && i_clear && (g >= 32'(i_tier_first)) &&
                         (g <= 32'(i_tier_last));
      end else begin
        group_clear[g] = sweep_start && i_clear && ((BEAMS == 1) || (g / BEAM_NGROUP == 32'(i_beam)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned g = 0; g < NGROUP; g++) begin
        group_age_r[g] <= '0;
        group_run_r[g] <= '0;
      end
    end else if (sweep_start && i_clear) begin
      for (int unsigned g = 0; g < NGROUP; g++) begin
        if (group_clear[g]) begin
          group_age_r[g] <= '0;
          group_run_r[g] <= '0;
        end
      end
    end else if (i_update) begin
      group_age_r[i_group] <= age_upd;
      group_run_r[i_group] <= run_upd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_cur_r <= '0;
      run_cur_r <= '0;
    end else if (group_read) begin
      age_cur_r <= (sweep_start && i_clear) ? '0 : group_age_r[i_group_in];
      run_cur_r <= (sweep_start && i_clear) ? '0 : group_run_r[i_group_in];
    end
  end

  assign o_age = age_cur_r;

  // ==========================================================================
  // STATS RAM
  // ==========================================================================
  logic                      rd_pending_r;  // reads of widths 1..4 still to issue
  logic                      rd_valid_r;
  logic   [WIDTH_CODE_W-1:0] rd_width_r;
  logic                      rd_en;
  logic   [WIDTH_CODE_W-1:0] rd_width;
  logic   [      WIDTHS-1:0] wb_pending_r;
  logic   [WIDTH_CODE_W-1:0] wb_width;
  logic                      wb_en;
  group_t                    wb_group_r;
  entry_t                    wb_entry                                             [WIDTHS];
  logic                      ram_en;
  logic   [ STAT_ADDR_W-1:0] ram_addr;
  entry_t                    ram_wdata;
  logic   [       ROW_W-1:0] ram_rdata;
  entry_t                    entry_r                                              [WIDTHS];

  // Width 0 is read on arrival, widths 1..4 in the next four cycles
  always_comb begin
    rd_en    = 1'b0;
    rd_width = '0;
    if (group_read) begin
      rd_en = 1'b1;
    end else if (rd_pending_r) begin
      rd_en    = 1'b1;
      rd_width = WIDTH_CODE_W'(i_slot);
    end
  end

  // Write-back takes the cycles the reads leave free, widest code last
  always_comb begin
    wb_width  = '0;
    ram_wdata = wb_entry[0];
    for (int w = WIDTHS - 1; w >= 0; w--) begin
      if (wb_pending_r[w]) begin
        wb_width  = WIDTH_CODE_W'(w);
        ram_wdata = wb_entry[w];
      end
    end
  end
  assign wb_en = (wb_pending_r != '0) && !rd_en;

  always_comb begin
    ram_en = rd_en || wb_en;
    if (rd_en) begin
      ram_addr = {rd_width, (i_box_valid ? i_group_in : i_group)};
    end else begin
      ram_addr = {wb_width, wb_group_r};
    end
  end

  igz_ram_1p #(
      .DEPTH((1 << WIDTH_CODE_W) * NGROUP),
      .WIDTH(ROW_W)
  ) u_stats_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (!rd_en),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask({ROW_W{1'b1}}),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      rd_valid_r   <= 1'b0;
    end else begin
      if (group_read) begin
        rd_pending_r <= 1'b1;
      end else if (i_slot == SLOT_W'(WIDTH_LAST)) begin
        rd_pending_r <= 1'b0;
      end
      rd_valid_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_width_r <= rd_width;
    if (rd_valid_r) begin
      entry_r[rd_width_r] <= ram_rdata;
    end
  end

  for (genvar w = 0; w < WIDTHS; w++) begin : g_entry
    assign o_mean[w]      = entry_r[w].mean;
    assign o_dev[w]       = entry_r[w].dev;
    assign o_thr_sigma[w] = entry_r[w].thr_sigma;
    assign o_recip[w]     = entry_r[w].recip;
    assign o_shift[w]     = entry_r[w].shift;
  end

  // ==========================================================================
  // CENSORED MAGNITUDE
  // ==========================================================================
  // A censored value adds (13073 * dev + 2^13) >> 14, sqrt(2 / pi) of the width-1
  // deviation, to the absolute sum. The entry is read 16 beats before the
  // update needs it, so the product has two free-running stages.
  localparam int unsigned CUT_PROD_W = DEV_W + 14;

  logic [CUT_PROD_W-1:0] cut_hi_r;
  logic [CUT_PROD_W-1:0] cut_lo_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CUT_PROD_W-1:0] cut_round;  // under 2^22 because 13073 < 2^14
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     DEV_W-1:0] cut_mag_r;

  always_ff @(posedge i_clk) begin
    cut_hi_r <= (CUT_PROD_W'(entry_r[0].dev) << 13) + (CUT_PROD_W'(entry_r[0].dev) << 12) +
                (CUT_PROD_W'(entry_r[0].dev) << 9);
    cut_lo_r <= (CUT_PROD_W'(entry_r[0].dev) << 8) + (CUT_PROD_W'(entry_r[0].dev) << 4) +
                CUT_PROD_W'(entry_r[0].dev);
  end

  assign cut_round = (cut_hi_r + cut_lo_r + CUT_PROD_W'(1 << 13)) >> 14;

  always_ff @(posedge i_clk) begin
    cut_mag_r <= DEV_W'(cut_round);
  end

  // ==========================================================================
  // GROUP UPDATE
  // ==========================================================================
  logic                            stats_busy;
  logic                            stats_done;
  logic   [WIDTHS-1:0][MEAN_W-1:0] upd_ref;
  logic   [WIDTHS-1:0][ DEV_W-1:0] upd_dev;
  logic   [ LOW_W-1:0]             upd_mean_low;
  logic   [ LOW_W-1:0]             upd_dev_low;
  logic   [WIDTHS-1:0]             scale_busy;
  logic   [WIDTHS-1:0]             upd_done;
  logic                            upd_busy;
  group_t                          upd_group_r;

  always_ff @(posedge i_clk) begin
    if (i_update) begin
      upd_group_r <= i_group;
    end
  end

  igz_snr_upd #(
      .SUM_W  (SUM_W),
      .ABS_W  (ABS_W),
      .MEAN_W (MEAN_W),
      .DEV_W  (DEV_W),
      .LOW_W  (LOW_W),
      .AGE_W  (AGE_W),
      .RUN_W  (RUN_W),
      .OVER_W (OVER_W),
      .FAR_MAX(GROUP_VALUES / 2)
  ) u_upd (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_update),
      .i_age     (age_cur_r),
      .i_run     (run_cur_r),
      .i_rate    (i_rate),
      .i_floor   (i_floor),
      .i_mean    (entry_r[0].mean),
      .i_mean_low(entry_r[0].mean_low),
      .i_dev     (entry_r[0].dev),
      .i_dev_low (entry_r[0].dev_low),
      .i_cut_mag (cut_mag_r),
      .i_sum     (i_sum),
      .i_abs     (i_abs),
      .i_cut     (i_cut),
      .i_far     (i_far),
      .o_age     (age_upd),
      .o_run     (run_upd),
      .o_busy    (stats_busy),
      .o_done    (stats_done),
      .o_mean_low(upd_mean_low),
      .o_dev_low (upd_dev_low),
      .o_ref     (upd_ref),
      .o_dev     (upd_dev)
  );

  for (genvar w = 0; w < WIDTHS; w++) begin : g_scale
    igz_snr_scale #(
        .DEV_W  (DEV_W),
        .THRS_W (THRS_W),
        .RECIP_W(RECIP_W),
        .SHIFT_W(SHIFT_W)
    ) u_scale (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (stats_done),
        .i_dev      (upd_dev[w]),
        .i_thr      (i_thr),
        .o_busy     (scale_busy[w]),
        .o_done     (upd_done[w]),
        .o_thr_sigma(wb_entry[w].thr_sigma),
        .o_recip    (wb_entry[w].recip),
        .o_shift    (wb_entry[w].shift)
    );

    assign wb_entry[w].mean     = upd_ref[w];
    assign wb_entry[w].dev      = upd_dev[w];
    assign wb_entry[w].mean_low = (w == 0) ? upd_mean_low : '0;
    assign wb_entry[w].dev_low  = (w == 0) ? upd_dev_low : '0;
  end

  assign upd_busy = stats_busy || (scale_busy != '0);

  // ==========================================================================
  // WRITE-BACK
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_pending_r <= '0;
    end else begin
      for (int w = 0; w < WIDTHS; w++) begin
        if (upd_done[w]) begin
          wb_pending_r[w] <= 1'b1;
        end else if (wb_en && wb_width == WIDTH_CODE_W'(w)) begin
          wb_pending_r[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd_done[0]) begin
      wb_group_r <= upd_group_r;
    end
  end

  // ==========================================================================
  // READY
  // ==========================================================================
  // Ready is low from the first beat of a sweep until its last group is
  // written back. Falling at the first beat, not the last, lets the sequencer
  // sample it as soon as its own last read has gone, whatever the latency of
  // the pipeline between them.
  logic ready_r;
  logic update_open_r;
  logic sweep_open_r;
  logic sweep_close;
  logic wb_finish;

  assign wb_finish   = wb_en && ((wb_pending_r & ~(WIDTHS'(1) << wb_width)) == '0);
  assign sweep_close = i_box_valid && i_last_dm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_open_r <= 1'b0;
      sweep_open_r  <= 1'b0;
      ready_r       <= 1'b0;
    end else begin
      if (i_box_valid && i_group_last) begin
        update_open_r <= 1'b1;
      end else if (wb_finish) begin
        update_open_r <= 1'b0;
      end
      if (sweep_close) begin
        sweep_open_r <= 1'b0;
      end else if (sweep_start) begin
        sweep_open_r <= 1'b1;
      end
      ready_r <= !(i_box_valid && (i_group_last || i_first_dm))
                 && !(sweep_open_r && !sweep_close)
                 && !(update_open_r && !wb_finish);
    end
  end

  assign o_ready = ready_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_sweep_waits_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_start |-> o_ready)
  else $error("igz_snr_stats: sweep started while a group update is in progress");

  a_no_read_before_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_read |->
      !(((wb_pending_r != '0) || upd_busy || (upd_done != '0)) && (i_group_in == upd_group_r)))
  else $error("igz_snr_stats: group %0d read before its write-back", i_group_in);

  a_writeback_40 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_box_valid && i_group_last) |-> ##[1:40] !update_open_r)
  else $error("igz_snr_stats: group write-back took over 40 cycles");

  a_ready_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_close |-> ##[1:41] o_ready)
  else $error("igz_snr_stats: ready not back within 41 cycles of a sweep's last beat");

  // The five widths of a group finish together, so one group register serves them
  a_scales_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upd_done == '0) || (upd_done == '1));

  a_no_restart_in_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sweep_start && i_clear) |-> (!upd_busy && (wb_pending_r == '0)));
`endif

endmodule
