// ==========================================================================
// FULL BUILD OCCUPANCY
// ==========================================================================
// Each beam sends one spectrum per 6,144 cycles, the beams in turn, with
// delays of at most FULL_LIMIT samples, so every batch is checked whole.
// A bench includes this after its own processes, which keep their seeds so.
logic                                     f_samp_valid;
logic                                     f_samp_ready;
samp_t                                    f_samp;
logic                                     f_staged;
tags_t                                    f_stage_tags;
logic                                     f_sweep_start;
logic                                     f_write_done;
logic                                     f_rd_valid;
logic        [FULL_NENG-1:0][DELAY_W-1:0] f_rd_delay;
side_t                                    f_rd_side;
logic                                     f_win_valid;
logic        [FULL_NENG-1:0][       15:0] f_win;
side_t                                    f_win_side;
logic                                     f_stall;
logic        [    BEAMS-1:0]              f_slot_free;
tags_t                                    f_sweep_tags;
plan_t                                    f_plan;
logic                                     f_coef_rd_en;
chan_t                                    f_coef_rd_addr;
coef_t                                    f_coef_rd_data;
coef_t                                    f_coef_p1;
logic                                     f_busy;
logic                                     f_sweep_event;
logic                                     f_dd_valid;
dd_beat_t                                 f_dd;
int unsigned                              f_coef         [FULL_NCHAN];
int unsigned                              f_dm0;

igz_dbuf #(
    .NCHAN(FULL_NCHAN),
    .BEAMS(BEAMS)
) u_full_dbuf (
    .i_clk        (clk),
    .i_rst_n      (full_rst_n),
    .i_samp_valid (f_samp_valid),
    .o_samp_ready (f_samp_ready),
    .i_samp       (f_samp),
    .o_staged     (f_staged),
    .o_stage_tags (f_stage_tags),
    .i_sweep_start(f_sweep_start),
    .o_write_done (f_write_done),
    .i_rd_valid   (f_rd_valid),
    .i_rd_delay   (f_rd_delay),
    .i_rd_side    (f_rd_side),
    .o_win_valid  (f_win_valid),
    .o_win        (f_win),
    .o_win_side   (f_win_side),
    .i_plan       (f_plan),
    .o_stall      (f_stall),
    .o_slot_free  (f_slot_free)
);

igz_dly #(
    .NCHAN  (FULL_NCHAN),
    .NDM_MAX(FULL_NDM),
    .BEAMS  (BEAMS)
) u_full_dly (
    .i_clk         (clk),
    .i_rst_n       (full_rst_n),
    .i_staged      (f_staged),
    .i_stage_tags  (f_stage_tags),
    .o_sweep_start (f_sweep_start),
    .i_write_done  (f_write_done),
    .o_rd_valid    (f_rd_valid),
    .o_rd_delay    (f_rd_delay),
    .o_rd_side     (f_rd_side),
    .o_sweep_tags  (f_sweep_tags),
    .i_snr_ready   (1'b1),
    .i_plan        (f_plan),
    .o_coef_rd_en  (f_coef_rd_en),
    .o_coef_rd_addr(f_coef_rd_addr),
    .i_coef_rd_data(f_coef_rd_data),
    .o_busy        (f_busy),
    .o_sweep       (f_sweep_event)
);

igz_sum #(
    .NCHAN(FULL_NCHAN),
    .BEAMS(BEAMS)
) u_full_sum (
    .i_clk       (clk),
    .i_rst_n     (full_rst_n),
    .i_win_valid (f_win_valid),
    .i_win       (f_win),
    .i_win_side  (f_win_side),
    .i_sweep_tags(f_sweep_tags),
    .o_dd_valid  (f_dd_valid),
    .o_dd        (f_dd)
);

always_comb begin
  f_plan     = '0;
  f_plan.ndm = NDM_W'(FULL_BEAM_NDM);
  f_plan.dm0 = DM0_W'(f_dm0);
end

always @(posedge clk) begin
  f_coef_p1      <= coef_t'(f_coef[f_coef_rd_addr]);
  f_coef_rd_data <= f_coef_p1;
end

bit              full_on = 1'b0;
int              f_gap = 0;
int              f_chan = 0;
int              f_beam = 0;
time_t           f_t[BEAMS];
byte             f_hist_x[BEAMS][$];  // [sample][channel]
int              f_batch_of[BEAMS];  // sweeps seen per beam
int              f_beam_cur = 0;
int              f_trial_index = 0;
int              f_batch_cur = 0;
longint unsigned f_checked = 0;
longint unsigned f_sweeps = 0;
longint unsigned f_beats = 0;
longint unsigned f_busy_cycles = 0;
longint unsigned f_window_start = 0;
longint unsigned f_window_busy = 0;
longint unsigned f_window = 0;
longint unsigned f_window_busy_end = 0;
longint unsigned f_sweep_len = 0;
longint unsigned f_start_busy = 0;

function automatic int full_delay(int c, int d);
  longint product;
  product = longint'(f_coef[c]) * longint'(f_dm0 + d);
  return int'((product + 32768) >> 16);
endfunction

// Coefficients fall linearly to zero across the band, so the plan's largest
// delay is FULL_LIMIT
task automatic full_setup();
  longint top;
  f_dm0 = 200;
  top = ((longint'(FULL_LIMIT) << 16) - 32768) / longint'(f_dm0 + FULL_BEAM_NDM - 1);
  foreach (f_coef[c]) f_coef[c] = (c == FULL_NCHAN - 1) ? 0 : int'((top * longint'(FULL_NCHAN - 1 - c)) / (FULL_NCHAN - 1));
  for (int b = 0; b < BEAMS; b++) begin
    f_t[b] = '0;
    f_batch_of[b] = 0;
  end
  f_samp_valid = 1'b0;
  f_samp = '0;
endtask

// Bit-exact check of the full build. One plan and no reset, so a beam's
// sweep m is its batch m. A single beam sweeps its odd batches down.
always @(posedge clk) begin
  if (full_rst_n && f_dd_valid) begin
    int d;
    if (f_dd.first_dm) begin
      f_beam_cur = int'(f_dd.tags.beam);
      f_batch_cur = f_batch_of[f_beam_cur];
      f_batch_of[f_beam_cur]++;
      f_trial_index = 0;
    end
    d = (BEAMS == 1 && f_batch_cur % 2 == 1) ? int'(FULL_BEAM_NDM) - 1 - f_trial_index : f_trial_index;
    if ((int'(f_dd.dm) != d) || (f_dd.last_dm != (f_trial_index == int'(FULL_BEAM_NDM) - 1)))
      fail($sformatf("full build beam %0d batch %0d trial %0d has DM %0d", f_beam_cur, f_batch_cur,
                     f_trial_index, f_dd.dm));
    if (f_dd.tags.t != time_t'(4 * f_batch_cur))
      fail($sformatf("full build beam %0d batch %0d tags time %0d", f_beam_cur, f_batch_cur, f_dd.tags.t));
    for (int k = 0; k < LANES; k++) begin
      int total;
      bit defined;
      total   = 0;
      defined = 1'b1;
      for (int c = 0; c < FULL_NCHAN; c++) begin
        int j;
        j = 4 * f_batch_cur + k - full_delay(c, d);
        if (j < 0) defined = 1'b0;
        else total += int'(f_hist_x[f_beam_cur][j*FULL_NCHAN+c]);
      end
      if (defined) begin
        f_checked++;
        if (int'(dd_t'(f_dd.sample[k])) != total)
          fail($sformatf("full build beam %0d batch %0d DM %0d lane %0d: got %0d, expected %0d",
                         f_beam_cur, f_batch_cur, d, k, dd_t'(f_dd.sample[k]), total));
      end
    end
    f_trial_index++;
  end
end

// One channel every FULL_SAMPLE_GAP cycles, the beams' spectra in turn
always @(posedge clk) begin
  if (!full_rst_n || !full_on) begin
    f_samp_valid <= 1'b0;
    f_gap = 0;
  end else begin
    if (f_samp_valid && f_samp_ready) begin
      f_samp_valid <= 1'b0;
      f_hist_x[f_beam].push_back(byte'(f_samp.q));
      f_chan = (f_chan + 1) % FULL_NCHAN;
      if (f_chan == 0) begin
        f_t[f_beam]++;
        f_beam = (f_beam + 1) % BEAMS;
      end
    end
    f_gap++;
    if (f_gap == FULL_SAMPLE_GAP) begin
      f_gap = 0;
      if (f_samp_valid && !f_samp_ready) fail("full build staging stalled the source");
      f_samp_valid   <= 1'b1;
      f_samp.q       <= q_t'($urandom);
      f_samp.power   <= '0;
      f_samp.first   <= (f_chan == 0);
      f_samp.last    <= (f_chan == FULL_NCHAN - 1);
      f_samp.fill    <= 1'b0;
      f_samp.restart <= 1'b0;
      f_samp.epoch   <= 1'b1;
      f_samp.beam    <= beam_t'(f_beam);
      f_samp.tier    <= '0;
      f_samp.count   <= count_t'(f_t[f_beam]);
      f_samp.t       <= f_t[f_beam];
    end
  end
end

// Busy cycles per sweep, and over the sweeps from FULL_WINDOW_FIRST to
// FULL_WINDOW_LAST
always @(posedge clk) begin
  if (full_rst_n && full_on) begin
    if (f_busy) f_busy_cycles++;
    if (f_dd_valid) f_beats++;
    if (f_sweep_start) begin
      if (f_sweeps == FULL_WINDOW_FIRST) begin
        f_window_start = cycle;
        f_window_busy  = f_busy_cycles;
      end else if (f_sweeps > FULL_WINDOW_FIRST && f_sweeps <= FULL_WINDOW_LAST) begin
        f_window = cycle - f_window_start;
        f_window_busy_end = f_busy_cycles - f_window_busy;
      end
      if (f_sweeps >= 2) f_sweep_len = f_busy_cycles - f_start_busy;
      f_start_busy = f_busy_cycles;
      f_sweeps++;
    end
  end
end

function automatic real full_occupancy();
  return 100.0 * real'(f_window_busy_end) / real'(f_window);
endfunction

