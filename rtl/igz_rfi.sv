// RFI excision: static mask, SK flags, zero-DM subtraction and impulse blanking.
module igz_rfi
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned BEAMS = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // FROM NORMALIZATION
    input  logic                           i_samp_valid,
    output logic                           o_samp_ready,
    input  samp_t                          i_samp,
    // PLAN
    /* verilator lint_off UNUSEDSIGNAL */  // only the RFI fields are used
    input  plan_t                          i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [NCHAN-1:0]            i_mask,
    input  logic    [BEAMS-1:0][NCHAN-1:0] i_dead,
    // TO THE DELAY-LINE BUFFER
    output logic                           o_samp_valid,
    input  logic                           i_samp_ready,
    output samp_t                          o_samp,
    // STATUS
    output logic    [BEAMS-1:0][NCHAN-1:0] o_sk_flags,
    output rfi_ev_t                        o_ev
);

  localparam int unsigned CHAN_BITS = $clog2(NCHAN);
  localparam int unsigned BANKS = 2;
  localparam int unsigned SUM_W = CHAN_BITS + Q_W;  // -8 NCHAN .. 7 NCHAN
  localparam int unsigned NUM_W = CHAN_BITS + 1;  // 0 .. NCHAN
  localparam int unsigned INDEX_W = 9;  // reciprocal table index
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned RECIP_SHIFT = 12;  // table scale 2^16 over the 4 mean fraction bits
  localparam int unsigned PROD_W = SUM_W + RECIP_W + 1;
  localparam int unsigned MEAN_W = 8;  // signed 4.4
  localparam int unsigned MEAN_FRAC = 4;
  localparam int unsigned OFFSET_W = 5;  // per-spectrum integer added to q
  localparam int unsigned BLOCK_W = 9;  // accumulated spectra in an SK block, up to 256
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam logic signed [PROD_W-1:0] MEAN_ROUND = PROD_W'(1 << (RECIP_SHIFT - 1));
  localparam logic signed [MEAN_W:0] HALF_SAMPLE = (MEAN_W + 1)'(1 << (MEAN_FRAC - 1));
  localparam int unsigned BEAM_IDX_W = (BEAMS > 1) ? $clog2(BEAMS) : 1;

  typedef logic [BEAM_IDX_W-1:0] beam_idx_t;

  // Beam as an index of the per-beam state, zero with one beam
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beam_idx_t beam_index(beam_t beam);
    beam_index = (BEAMS > 1) ? beam[BEAM_IDX_W-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic    excluded;
    q_t      q;
    dpower_t power;
  } word_t;

  typedef struct packed {
    logic   fill;
    logic   restart;
    logic   epoch;
    beam_t  beam;
    count_t count;
    time_t  t;
  } header_t;

  // Spectrum state handed from the mean pipeline to the reader
  typedef struct packed {
    header_t                    header;
    logic                       blank;
    logic signed [OFFSET_W-1:0] offset;
    logic                       accumulate;
    logic                       block_first;
    logic                       block_last;
  } attr_t;

  // ACTIVE PLAN
  logic plan_seen_r;
  logic epoch_r;
  logic [BEAMS-1:0] beam_seen_r;
  logic [BEAMS-1:0] beam_epoch_r;  // epoch of the beam's last spectrum
  logic zerodm_en_r;
  logic impulse_en_r;
  logic [7:0] impulse_thresh_r;
  logic sk_en_r;
  logic [3:0] sk_log2m_r;
  logic [15:0] sk_lo_r;
  logic [15:0] sk_hi_r;
  logic [NCHAN-1:0] mask_r;

  // WRITER
  logic in_accept;
  logic live_r;
  logic in_first;
  logic in_last;
  logic plan_switch;
  logic beam_switch;
  logic new_block;
  beam_idx_t in_beam;
  beam_idx_t pend_beam;
  logic [BEAMS-1:0][NCHAN-1:0] sk_flags;
  logic [BEAMS-1:0][NCHAN-1:0] dead_prev_r;  // dead after the beam's previous spectrum
  logic [NCHAN-1:0] excluded_first;
  logic [NCHAN-2:0] excluded_vec_r;  // channels after the current one
  logic excluded_now;
  logic write_blocked;
  logic end_ahead;
  logic beam_held;
  logic switch_held;
  logic start_allowed;
  logic wr_bank_r;
  logic [CHAN_BITS-1:0] wr_chan_r;
  header_t header_in_r;
  logic new_block_in_r;
  logic signed [SUM_W-1:0] sum_r;
  logic signed [SUM_W-1:0] sum_nxt;
  logic [NUM_W-1:0] num_r;
  logic [NUM_W-1:0] num_nxt;

  // SPECTRUM BUFFER
  logic buf_wr_en;
  logic [CHAN_BITS:0] buf_wr_addr;
  word_t buf_wr_data;
  logic buf_rd_en;
  logic [CHAN_BITS:0] buf_rd_addr;
  word_t buf_rd_data;
  logic [BANKS-1:0] full_r;
  logic [BANKS-1:0] resolved_r;
  attr_t attr_r[BANKS];

  // MEAN PIPELINE
  logic mean1_valid_r;
  logic mean2_valid_r;
  logic mean3_valid_r;
  logic mean_busy;
  logic mean_bank_r;
  logic signed [SUM_W-1:0] mean1_sum_r;
  logic [NUM_W-1:0] mean1_num_r;
  logic signed [SUM_W-1:0] mean2_sum_r;
  logic [RECIP_W-1:0] mean2_recip_r;
  logic [RECIP_W-1:0] recip;
  logic signed [PROD_W-1:0] mean3_prod_r;
  header_t header_pend_r;
  logic pend_new_block_r;
  logic pend_zerodm_en_r;
  logic pend_impulse_en_r;
  logic [7:0] pend_thresh_r;
  logic [3:0] pend_log2m_r;
  logic may_end_r;
  logic signed [PROD_W-1:0] mean_wide;
  logic signed [MEAN_W-1:0] mean;
  logic [MEAN_W-1:0] mean_abs;
  logic signed [OFFSET_W-1:0] offset;
  logic blank;
  logic accumulate;
  logic [BLOCK_W-1:0] block_base;
  logic [BLOCK_W-1:0] block_next;
  logic block_end;
  logic [BLOCK_W-1:0] block_count_r[BEAMS];
  logic [BLOCK_W-1:0] last_block_base;

  // SK TEST PER BEAM
  logic [BEAMS-1:0] test_pending_r;
  logic test_done;
  beam_t test_done_beam;
  beam_idx_t done_beam;
  logic flag_ev;
  logic impulse_ev_r;

  // READER
  logic rd_active_r;
  logic rd_bank_r;
  logic [CHAN_BITS-1:0] rd_chan_r;
  logic rd_go;
  logic rd_issue;
  logic rd_last;
  logic rd1_valid_r;
  logic rd1_bank_r;
  logic [CHAN_BITS-1:0] rd1_chan_r;
  logic rd2_valid_r;
  logic rd2_bank_r;
  logic [CHAN_BITS-1:0] rd2_chan_r;
  word_t word_r;
  attr_t rd2_attr;
  logic signed [5:0] q_shifted;
  q_t q_clean;
  samp_t out_samp;
  logic out_push_ready;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic credit_ok;

  // ==========================================================================
  // PLAN SWITCH
  // ==========================================================================
  assign in_accept = i_samp_valid && o_samp_ready;
  assign in_first = (wr_chan_r == '0);
  assign in_last = (wr_chan_r == CHAN_BITS'(NCHAN - 1));
  // The plan is copied at the first spectrum of a new epoch of any beam, and
  // each beam starts a new SK block at its own first spectrum of that epoch.
  assign in_beam = beam_index(i_samp.beam);
  assign plan_switch = !plan_seen_r || (i_samp.epoch != epoch_r);
  assign beam_switch = !beam_seen_r[in_beam] || (i_samp.epoch != beam_epoch_r[in_beam]);
  assign new_block = beam_switch || i_samp.restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_seen_r <= 1'b0;
      epoch_r <= 1'b0;
      beam_seen_r <= '0;
      beam_epoch_r <= '0;
    end else if (in_accept && in_first) begin
      plan_seen_r <= 1'b1;
      epoch_r <= i_samp.epoch;
      beam_seen_r[in_beam] <= 1'b1;
      beam_epoch_r[in_beam] <= i_samp.epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_accept && in_first && plan_switch) begin
      zerodm_en_r <= i_plan.zerodm_en;
      impulse_en_r <= i_plan.impulse_en;
      impulse_thresh_r <= i_plan.impulse_thresh;
      sk_en_r <= i_plan.sk_en;
      sk_log2m_r <= i_plan.sk_log2m;
      sk_lo_r <= i_plan.sk_lo;
      sk_hi_r <= i_plan.sk_hi;
      mask_r <= i_mask;
    end
  end

  // ==========================================================================
  // WRITER
  // ==========================================================================
  // Ready comes from this register, never from the reset pin, to keep the
  // reset net off every output path. It is low in reset and in the first cycle
  // after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // A half still being read may be refilled one channel behind the reader.
  assign write_blocked = full_r[wr_bank_r] &&
      !(rd_active_r && (rd_bank_r == wr_bank_r) && (wr_chan_r < rd_chan_r));

  // A new spectrum waits while a spectrum of its own beam ahead may end an SK
  // block, so it is always excluded with the flags of its own block. A plan
  // switch waits for every beam, because the test reads the active plan. The
  // hold reads the offered beam and epoch, so it applies only to a sample on offer.
  assign end_ahead = mean_busy && may_end_r;
  assign beam_held = test_pending_r[in_beam] || (end_ahead && (pend_beam == in_beam));
  assign switch_held = plan_switch && ((|test_pending_r) || end_ahead);
  assign start_allowed = !i_samp_valid || !(beam_held || switch_held);

  assign o_samp_ready = live_r && !write_blocked && (!in_first || start_allowed);

  // Normalization updates bit c of i_dead as it sends channel c, so the bit
  // is taken with channel c and used for the next spectrum. Reading the whole
  // vector at a first sample would depend on how far normalization has run ahead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_prev_r <= '0;
    end else begin
      for (int unsigned beam = 0; beam < BEAMS; beam++) begin
        for (int unsigned chan = 0; chan < NCHAN; chan++) begin
          if (in_accept && (in_beam == beam_idx_t'(beam)) && (wr_chan_r == CHAN_BITS'(chan))) begin
            dead_prev_r[beam][chan] <= i_dead[beam][chan];
          end
        end
      end
    end
  end

  // Exclusion of the whole spectrum is fixed at its first sample
  assign excluded_first = (plan_switch ? i_mask : mask_r) | (new_block ? '0 : sk_flags[in_beam]) |
      dead_prev_r[in_beam] | {NCHAN{i_samp.fill}};
  assign excluded_now = in_first ? excluded_first[0] : excluded_vec_r[0];

  always_ff @(posedge i_clk) begin
    if (in_accept) begin
      excluded_vec_r <= in_first ? excluded_first[NCHAN-1:1] : (excluded_vec_r >> 1);
    end
  end

  // Zero-DM sum and count
  assign sum_nxt = (in_first ? '0 : sum_r) + (excluded_now ? '0 : SUM_W'($signed(i_samp.q)));
  assign num_nxt = (in_first ? '0 : num_r) + NUM_W'(!excluded_now);

  always_ff @(posedge i_clk) begin
    if (in_accept) begin
      sum_r <= sum_nxt;
      num_r <= num_nxt;
    end
    if (in_accept && in_first) begin
      header_in_r.fill <= i_samp.fill;
      header_in_r.restart <= i_samp.restart;
      header_in_r.epoch <= i_samp.epoch;
      header_in_r.beam <= (BEAMS > 1) ? i_samp.beam : '0;
      header_in_r.count <= i_samp.count;
      header_in_r.t <= i_samp.t;
      new_block_in_r <= new_block;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r <= 1'b0;
      wr_chan_r <= '0;
    end else if (in_accept) begin
      if (in_last) begin
        wr_bank_r <= !wr_bank_r;
        wr_chan_r <= '0;
      end else begin
        wr_chan_r <= wr_chan_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // SPECTRUM BUFFER
  // ==========================================================================
  assign buf_wr_en   = in_accept;
  assign buf_wr_addr = {wr_bank_r, wr_chan_r};
  assign buf_wr_data = '{excluded: excluded_now, q: i_samp.q, power: i_samp.power};

  igz_ram_2p #(
      .DEPTH(BANKS * NCHAN),
      .WIDTH($bits(word_t))
  ) u_buffer_ram (
      .i_clk    (i_clk),
      .i_wr_en  (buf_wr_en),
      .i_wr_addr(buf_wr_addr),
      .i_wr_data(buf_wr_data),
      .i_wr_mask({$bits(word_t) {1'b1}}),
      .i_rd_en  (buf_rd_en),
      .i_rd_addr(buf_rd_addr),
      .o_rd_data(buf_rd_data)
  );

  // Ownership of the two halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      resolved_r <= '0;
    end else begin
      if (rd_issue && rd_last) begin
        full_r[rd_bank_r] <= 1'b0;
        resolved_r[rd_bank_r] <= 1'b0;
      end
      if (in_accept && in_last) begin
        full_r[wr_bank_r] <= 1'b1;
      end
      if (mean3_valid_r) begin
        resolved_r[mean_bank_r] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // MEAN PIPELINE
  // ==========================================================================
  assign mean_busy = mean1_valid_r || mean2_valid_r || mean3_valid_r;
  assign last_block_base = new_block_in_r ? '0 : block_count_r[beam_index(header_in_r.beam)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean1_valid_r <= 1'b0;
      mean2_valid_r <= 1'b0;
      mean3_valid_r <= 1'b0;
      may_end_r <= 1'b0;
    end else begin
      mean1_valid_r <= in_accept && in_last;
      mean2_valid_r <= mean1_valid_r;
      mean3_valid_r <= mean2_valid_r;
      if (in_accept && in_last) begin
        may_end_r <= !header_in_r.fill && ((last_block_base + 1'b1) == (BLOCK_W'(1) << sk_log2m_r));
      end
    end
  end

  // Everything the decision needs is copied at the last sample, because the
  // next spectrum may start in the following cycle and change the plan.
  always_ff @(posedge i_clk) begin
    if (in_accept && in_last) begin
      mean_bank_r <= wr_bank_r;
      mean1_sum_r <= sum_nxt;
      mean1_num_r <= num_nxt;
      header_pend_r <= header_in_r;
      pend_new_block_r <= new_block_in_r;
      pend_zerodm_en_r <= zerodm_en_r;
      pend_impulse_en_r <= impulse_en_r;
      pend_thresh_r <= impulse_thresh_r;
      pend_log2m_r <= sk_log2m_r;
    end
  end

  igz_recip_table u_recip_table (
      .i_count(INDEX_W'(mean1_num_r)),
      .o_recip(recip)
  );

  always_ff @(posedge i_clk) begin
    mean2_sum_r   <= mean1_sum_r;
    mean2_recip_r <= recip;
    mean3_prod_r  <= PROD_W'(mean2_sum_r) * $signed({1'b0, mean2_recip_r});
  end

  // Mean in 4.4, rounded half up
  assign mean_wide = (mean3_prod_r + MEAN_ROUND) >>> RECIP_SHIFT;
  assign mean = mean_wide[MEAN_W-1:0];
  assign mean_abs = mean[MEAN_W-1] ? MEAN_W'(-mean) : MEAN_W'(mean);
  assign blank = pend_impulse_en_r && (mean_abs > pend_thresh_r);

  // Subtracting the mean and rounding half up adds this integer to q
  assign offset = OFFSET_W'((HALF_SAMPLE - (MEAN_W + 1)'(mean)) >>> MEAN_FRAC);

  // SK block position
  assign accumulate = !header_pend_r.fill && !blank;
  assign pend_beam = beam_index(header_pend_r.beam);
  assign block_base = pend_new_block_r ? '0 : block_count_r[beam_index(header_pend_r.beam)];
  assign block_next = block_base + 1'b1;
  assign block_end = accumulate && (block_next == (BLOCK_W'(1) << pend_log2m_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned beam = 0; beam < BEAMS; beam++) begin
        block_count_r[beam] <= '0;
      end
    end else if (mean3_valid_r) begin
      if (block_end) begin
        block_count_r[pend_beam] <= '0;
      end else if (accumulate) begin
        block_count_r[pend_beam] <= block_next;
      end else begin
        block_count_r[pend_beam] <= block_base;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mean3_valid_r) begin
      attr_r[mean_bank_r].header <= header_pend_r;
      attr_r[mean_bank_r].blank <= blank;
      attr_r[mean_bank_r].offset <= pend_zerodm_en_r ? offset : '0;
      attr_r[mean_bank_r].accumulate <= accumulate;
      attr_r[mean_bank_r].block_first <= (block_base == '0);
      attr_r[mean_bank_r].block_last <= block_end;
    end
  end

  // ==========================================================================
  // SPECTRAL KURTOSIS
  // ==========================================================================
  // A beam's test is pending from its block end until its last flag is stored
  assign done_beam = beam_index(test_done_beam);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_pending_r <= '0;
    end else begin
      for (int unsigned beam = 0; beam < BEAMS; beam++) begin
        if (mean3_valid_r && block_end && (pend_beam == beam_idx_t'(beam))) begin
          test_pending_r[beam] <= 1'b1;
        end else if (test_done && (done_beam == beam_idx_t'(beam))) begin
          test_pending_r[beam] <= 1'b0;
        end
      end
    end
  end

  igz_rfi_sk #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_sk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_acc_valid  (rd2_valid_r && rd2_attr.accumulate),
      .i_acc_chan   (rd2_chan_r),
      .i_acc_beam   (rd2_attr.header.beam),
      .i_acc_power  (word_r.power),
      .i_acc_first  (rd2_attr.block_first),
      .i_acc_last   (rd2_attr.block_last),
      .i_sk_en      (sk_en_r),
      .i_sk_log2m   (sk_log2m_r),
      .i_sk_lo      (sk_lo_r),
      .i_sk_hi      (sk_hi_r),
      .o_test_done  (test_done),
      .o_done_beam  (test_done_beam),
      .i_flags_clear(in_accept && in_first && new_block),
      .i_clear_beam (i_samp.beam),
      .o_flags      (sk_flags),
      .o_flag_ev    (flag_ev)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      impulse_ev_r <= 1'b0;
    end else begin
      impulse_ev_r <= mean3_valid_r && blank;
    end
  end

  assign o_sk_flags = sk_flags;

  assign o_ev.sk_flag = flag_ev;
  assign o_ev.impulse = impulse_ev_r;

  // ==========================================================================
  // READER
  // ==========================================================================
  // Reads are issued only with room in the output FIFO for every read in flight
  assign credit_ok = (32'(out_level) + 32'(rd1_valid_r) + 32'(rd2_valid_r)) < OUT_DEPTH;
  assign rd_go = rd_active_r || resolved_r[rd_bank_r];
  assign rd_issue = rd_go && credit_ok;
  assign rd_last = (rd_chan_r == CHAN_BITS'(NCHAN - 1));
  assign buf_rd_en = rd_issue;
  assign buf_rd_addr = {rd_bank_r, rd_chan_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_bank_r   <= 1'b0;
      rd_chan_r   <= '0;
      rd1_valid_r <= 1'b0;
      rd2_valid_r <= 1'b0;
    end else begin
      rd1_valid_r <= rd_issue;
      rd2_valid_r <= rd1_valid_r;
      if (rd_issue) begin
        if (rd_last) begin
          rd_active_r <= 1'b0;
          rd_bank_r   <= !rd_bank_r;
          rd_chan_r   <= '0;
        end else begin
          rd_active_r <= 1'b1;
          rd_chan_r   <= rd_chan_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd1_bank_r <= rd_bank_r;
    rd1_chan_r <= rd_chan_r;
    rd2_bank_r <= rd1_bank_r;
    rd2_chan_r <= rd1_chan_r;
  end

  // Macro output goes straight into this register, with no enable in front
  always_ff @(posedge i_clk) begin
    word_r <= buf_rd_data;
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  assign rd2_attr  = attr_r[rd2_bank_r];
  assign q_shifted = 6'($signed(word_r.q)) + 6'(rd2_attr.offset);

  always_comb begin
    if (word_r.excluded || rd2_attr.blank) begin
      q_clean = '0;
    end else if (q_shifted > 6'sd7) begin
      q_clean = 4'sd7;
    end else if (q_shifted < -6'sd8) begin
      q_clean = -4'sd8;
    end else begin
      q_clean = Q_W'(q_shifted);
    end
  end

  always_comb begin
    out_samp.q = q_clean;
    out_samp.power = word_r.power;
    out_samp.first = (rd2_chan_r == '0);
    out_samp.last = (rd2_chan_r == CHAN_BITS'(NCHAN - 1));
    out_samp.fill = rd2_attr.header.fill;
    out_samp.restart = rd2_attr.header.restart;
    out_samp.epoch = rd2_attr.header.epoch;
    out_samp.count = rd2_attr.header.count;
    out_samp.t = rd2_attr.header.t;
    out_samp.beam = rd2_attr.header.beam;
    out_samp.tier = '0;
  end

  igz_fifo #(
      .WIDTH($bits(samp_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd2_valid_r),
      .o_ready(out_push_ready),
      .i_data (out_samp),
      .o_valid(o_samp_valid),
      .i_ready(i_samp_ready),
      .o_data (o_samp),
      .o_level(out_level)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The sampled reset also sits in these antecedents, because a reset
  // released at an edge no longer disables the attempt that edge starts.
  logic in_held;
  logic out_held;
  assign in_held  = i_rst_n && i_samp_valid && !o_samp_ready;
  assign out_held = i_rst_n && o_samp_valid && !i_samp_ready;

  logic [3:0] handshake;
  assign handshake = {i_samp_valid, o_samp_ready, o_samp_valid, i_samp_ready};

  a_in_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_held |=> i_samp_valid);
  a_in_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_held |=> $stable(i_samp));
  a_in_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept |-> (i_samp.first == in_first));
  a_in_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_accept |-> (i_samp.last == in_last));
  a_in_beam_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept && !in_first |-> (i_samp.beam == header_in_r.beam));
  a_in_beam_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept |-> (32'(i_samp.beam) < BEAMS));
  a_out_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_held |=> o_samp_valid);
  a_out_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_held |=> $stable(o_samp));
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_samp_valid |-> !$isunknown(o_samp));
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && rd2_valid_r |-> out_push_ready);
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buf_wr_en && full_r[wr_bank_r] |->
      rd_active_r && (rd_bank_r == wr_bank_r) && (wr_chan_r < rd_chan_r))
  else $error("igz_rfi: write to channel %0d of a half not yet read", wr_chan_r);
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buf_rd_en |-> full_r[rd_bank_r] && resolved_r[rd_bank_r]);
  a_commit_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mean3_valid_r |-> !(rd1_valid_r && (rd1_bank_r == mean_bank_r)) &&
      !(rd2_valid_r && (rd2_bank_r == mean_bank_r)) && !resolved_r[mean_bank_r]);
  a_one_mean_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_accept && in_last |-> !mean_busy);
  a_mean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mean3_valid_r |-> (mean_wide >= -128) && (mean_wide <= 112));
  a_start_after_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept && in_first |->
      !test_pending_r[in_beam] && !(end_ahead && (pend_beam == in_beam)));
  a_switch_with_no_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept && in_first && plan_switch |-> (test_pending_r == '0) && !end_ahead);
  a_one_test_per_beam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mean3_valid_r && block_end |-> !test_pending_r[pend_beam]);
  a_done_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_done |-> test_pending_r[done_beam]);
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(handshake));
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_samp_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !in_accept);

  c_block_end_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_samp_valid && !o_samp_ready && in_first && test_pending_r[in_beam]);
  c_refill_behind_reader :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) buf_wr_en && full_r[wr_bank_r]);
  c_nothing_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      in_accept && in_last && !header_in_r.fill && (num_nxt == '0));
  c_impulse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mean3_valid_r && blank);

  if (BEAMS > 1) begin : g_beam_cover
    c_other_beam_in_test :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        in_accept && in_first && (test_pending_r != '0) && !test_pending_r[in_beam]);
  end
`endif

endmodule
