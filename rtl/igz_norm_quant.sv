// Requantization of the normalizer to signed 4-bit samples, without a divider.
module igz_norm_quant
  import igz_pkg::*;
#(
    localparam int unsigned PARAM_W  = 16,
    localparam int unsigned VAR_W    = 42,
    localparam int unsigned D4_W     = 16,
    localparam int unsigned DITHER_W = 4
) (
    input  logic                       i_clk,
    // STATISTICS AND GAIN
    input  logic        [   VAR_W-1:0] i_var_s2,    // stored variance
    input  logic        [   VAR_W-1:0] i_var_s3,
    input  logic signed [    D4_W-1:0] i_d4_s4,     // P - mean, 4 fraction bits
    input  logic                       i_d4_up_s4,  // d4 was rounded up
    input  logic        [ PARAM_W-1:0] i_gain_s4,   // tag field, a stage before its use
    // DITHER PATTERN
    input  logic        [DITHER_W-1:0] i_time_s4,   // sample time, low bits
    input  logic        [DITHER_W-1:0] i_chan_s4,   // channel in its beam, low bits
    // SAMPLE, STAGE 12
    output q_t                         o_q_s12,
    output logic                       o_clip_s12
);

  localparam int unsigned OFFSET_W = DITHER_W + 1;
  localparam int signed DITHER_BIAS = 7;
  localparam int unsigned DITHER_MSB_MIN = 20;  // variance of one input unit squared
  localparam int unsigned MSB_W = 6;
  localparam int unsigned TABLE_FRAC = 7;
  localparam int unsigned INDEX_W = TABLE_FRAC + 1;
  localparam int unsigned RSQRT_W = 16;
  localparam int unsigned GFULL_W = PARAM_W + RSQRT_W;
  localparam int unsigned GAIN_DROP = 14;
  localparam int unsigned G_W = 18;
  localparam int unsigned Y_W = D4_W + G_W + 1;
  localparam int unsigned SLICE_W = 4;  // products are summed from 4-bit slices
  localparam int unsigned G_PARTS = (RSQRT_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned Y_PARTS = (G_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned SH_W = 5;
  localparam int unsigned SH_BASE = 8;
  localparam int signed Q_MAX = 7;
  localparam int signed Q_MIN = -8;

  // ==========================================================================
  // STAGES 2 TO 12: REQUANTIZATION
  // ==========================================================================
  // Values that ride along until they are replaced
  logic signed [D4_W-1:0] e_r[6:7];  // dithered difference
  logic [SH_W-1:0] sh_r[4:10];

  // Working values, by stage
  logic [MSB_W-1:0] s3_msb_r;
  logic [INDEX_W-1:0] s4_index_r;
  logic s4_dither_off_r;
  logic signed [D4_W-1:0] s5_d4_r;
  logic signed [OFFSET_W-1:0] s5_offset_r;  // r - 7 - d[11], -8 to 8
  logic [RSQRT_W-1:0] s5_rsqrt_r;
  logic [PARAM_W-1:0] s5_gain_r;
  logic [GFULL_W-1:0] s6_gain_part_r[G_PARTS];
  logic [G_W-1:0] s7_g_r;
  logic signed [Y_W-1:0] s8_y_part_r[Y_PARTS];
  logic signed [Y_W-1:0] s9_y_r;
  logic [Y_W-1:0] s9_round_r;  // 2^(sh-1)
  logic signed [Y_W-1:0] s10_y_round_r;
  logic signed [Y_W-1:0] s11_qr_r;
  q_t s12_q_r;
  logic s12_clip_r;

  // Stage logic
  logic [MSB_W-1:0] s2_msb;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bits below the leading one index the table
  logic [VAR_W-1:0] s3_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RSQRT_W-1:0] s4_rsqrt;
  logic [DITHER_W-1:0] s4_chan_reversed;
  logic [DITHER_W-1:0] s4_dither;
  logic [GFULL_W-1:0] s6_gain_full;
  logic signed [Y_W-1:0] s8_y;
  logic signed [Y_W-1:0] s10_qr;
  logic s11_high;
  logic s11_low;

  // Stage 2: variance exponent
  always_comb begin
    s2_msb = '0;
    for (int unsigned b = 0; b < VAR_W; b++) begin
      if (i_var_s2[b]) begin
        s2_msb = MSB_W'(b);
      end
    end
  end

  // Stage 3: table index
  assign s3_norm = i_var_s3 << (MSB_W'(VAR_W - 1) - s3_msb_r);

  // Stage 4: table
  igz_rsqrt_table u_rsqrt_table (
      .i_index(s4_index_r),
      .o_value(s4_rsqrt)
  );

  // Stage 4: dither, 5 t plus the bit-reversed channel, modulo 16
  always_comb begin
    for (int unsigned k = 0; k < DITHER_W; k++) begin
      s4_chan_reversed[k] = i_chan_s4[DITHER_W-1-k];
    end
  end

  // Channels of variance under one input unit squared get the bias alone,
  // because their large gain would turn the dither into full-scale noise.
  assign s4_dither = s4_dither_off_r ? DITHER_W'(DITHER_BIAS) :
      (i_time_s4 << 2) + i_time_s4 + s4_chan_reversed;

  // Stages 6 and 8: the products are formed from slices a stage earlier
  always_comb begin
    s6_gain_full = GFULL_W'(2 ** (GAIN_DROP - 1));
    for (int unsigned k = 0; k < G_PARTS; k++) begin
      s6_gain_full += s6_gain_part_r[k] << (SLICE_W * k);
    end
    s8_y = '0;
    for (int unsigned k = 0; k < Y_PARTS; k++) begin
      s8_y += s8_y_part_r[k] <<< (SLICE_W * k);
    end
  end

  // Stage 10: shift of q
  assign s10_qr   = s10_y_round_r >>> sh_r[10];

  // Stage 11: clip
  assign s11_high = (s11_qr_r > Y_W'(Q_MAX));
  assign s11_low  = (s11_qr_r < Y_W'(Q_MIN));
  always_ff @(posedge i_clk) begin
    // Ride-along values and tag fields
    e_r[7] <= e_r[6];
    for (int unsigned k = 5; k <= 10; k++) begin
      sh_r[k] <= sh_r[k-1];
    end
    s5_gain_r <= i_gain_s4;

    // Stage 2 to 3
    s3_msb_r <= s2_msb;

    // Stage 3 to 4
    s4_index_r <= {s3_msb_r[0], s3_norm[VAR_W-2-:TABLE_FRAC]};
    sh_r[4] <= SH_W'(SH_BASE) + SH_W'(s3_msb_r >> 1);
    s4_dither_off_r <= (s3_msb_r < MSB_W'(DITHER_MSB_MIN));

    // Stage 4 to 5
    s5_rsqrt_r <= s4_rsqrt;
    s5_d4_r <= i_d4_s4;
    s5_offset_r <= OFFSET_W'(s4_dither) - OFFSET_W'(DITHER_BIAS) - OFFSET_W'(i_d4_up_s4);

    // Stage 5 to 6
    e_r[6] <= s5_d4_r + D4_W'(s5_offset_r);
    for (int unsigned k = 0; k < G_PARTS; k++) begin
      s6_gain_part_r[k] <= s5_gain_r * SLICE_W'(s5_rsqrt_r >> (SLICE_W * k));
    end

    // Stage 6 to 7
    s7_g_r <= G_W'(s6_gain_full >> GAIN_DROP);

    // Stage 7 to 8
    for (int unsigned k = 0; k < Y_PARTS; k++) begin
      s8_y_part_r[k] <= Y_W'(e_r[7] * $signed({1'b0, SLICE_W'(s7_g_r >> (SLICE_W * k))}));
    end

    // Stage 8 to 9
    s9_y_r <= s8_y;
    s9_round_r <= Y_W'(1) << (sh_r[8] - 1'b1);

    // Stage 9 to 10
    s10_y_round_r <= s9_y_r + $signed(s9_round_r);

    // Stage 10 to 11
    s11_qr_r <= s10_qr;

    // Stage 11 to 12
    s12_q_r <= s11_high ? Q_W'(Q_MAX) : s11_low ? Q_W'(Q_MIN) : Q_W'(s11_qr_r);
    s12_clip_r <= s11_high || s11_low;
  end

  assign o_q_s12 = s12_q_r;
  assign o_clip_s12 = s12_clip_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The stages have neither a valid nor a reset, and a random start state
  // can leave any value in them, so the checks look at the values entering
  // stage 5, which hold from the first cycle on
  logic signed [OFFSET_W-1:0] check_s4_offset;
  assign check_s4_offset = OFFSET_W'(s4_dither) - OFFSET_W'(DITHER_BIAS) - OFFSET_W'(i_d4_up_s4);

  a_offset_range :
  assert property (@(posedge i_clk) !$isunknown(
      check_s4_offset
  ) |-> (check_s4_offset >= -OFFSET_W'(DITHER_BIAS + 1)) &&
      (check_s4_offset <= OFFSET_W'(2 ** DITHER_W - 1 - DITHER_BIAS)));
  a_dither_off :
  assert property (@(posedge i_clk) !$isunknown(
      s4_dither_off_r
  ) && s4_dither_off_r |-> (s4_dither == DITHER_W'(DITHER_BIAS)));
`endif

endmodule
