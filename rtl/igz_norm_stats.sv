// Per-channel running mean, variance and under-floor count, and the dead-channel flags.
module igz_norm_stats
  import igz_pkg::*;
#(
    parameter  int unsigned NCHAN   = 256,
    parameter  int unsigned BEAMS   = 1,
    localparam int unsigned STATE_ADDR_W  = $clog2(BEAMS * NCHAN),  // beam above channel
    localparam int unsigned SHIFT_W = 4,
    localparam int unsigned PARAM_W = 16,
    localparam int unsigned VAR_W   = 42,
    localparam int unsigned D4_W    = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    // STATE READ, STAGE 0
    input logic i_rd_en,
    input logic [STATE_ADDR_W-1:0] i_rd_addr,
    input dpower_t i_power,  // decimated power
    // TAG FIELDS, A STAGE BEFORE THEIR USE
    input logic [SHIFT_W-1:0] i_shift_s2,
    input logic i_init_s4,
    input logic [PARAM_W-1:0] i_floor_s9,
    input logic i_any_count_s10,
    input logic [PARAM_W-1:0] i_spectra_m1_s10,
    // TO REQUANTIZATION
    output logic [VAR_W-1:0] o_var_s2,  // stored variance
    output logic [VAR_W-1:0] o_var_s3,
    output logic signed [D4_W-1:0] o_d4_s4,  // P - mean, 4 fraction bits
    output logic o_d4_up_s4,  // d4 was rounded up
    // STATE WRITE, STAGE 12
    input logic i_wr_en,
    input logic [STATE_ADDR_W-1:0] i_wr_addr,
    output dpower_t o_power_s12,
    output logic o_dead_s12,  // channel dead after this sample
    output logic [BEAMS*NCHAN-1:0] o_dead  // bit NCHAN b + c for beam b, channel c
);

  localparam int unsigned STAGES = 12;
  localparam int unsigned SHIFT_MAX = 12;

  // Statistics formats
  localparam int unsigned MEAN_FRAC = 16;
  localparam int unsigned MEAN_W = DPOWER_W + MEAN_FRAC;
  localparam int unsigned VAR_FRAC = 20;
  localparam int unsigned UNDER_W = 16;
  localparam int unsigned STATE_W = UNDER_W + VAR_W + MEAN_W;
  localparam int unsigned DIFF_W = MEAN_W + 2;
  localparam int unsigned D4_DROP = 12;  // d keeps 4 fraction bits
  localparam int unsigned MAG_W = D4_W - 1;
  localparam int unsigned SQ_W = 2 * MAG_W;
  localparam int unsigned SQ_ALIGN = VAR_FRAC - 8;
  localparam int unsigned VDIFF_W = VAR_W + 1;
  localparam int unsigned SLICE_W = 4;  // the square is summed from 4-bit slices
  localparam int unsigned SQ_PARTS = (MAG_W + SLICE_W - 1) / SLICE_W;

  typedef logic [MEAN_W-1:0] mean_t;
  typedef logic [VAR_W-1:0] var_t;
  typedef logic [UNDER_W-1:0] under_t;

  // ==========================================================================
  // STAGES 1 TO 12: STATISTICS
  // ==========================================================================
  // Values that ride along until they are replaced
  dpower_t p_r[1:STAGES];
  mean_t mean_r[2:STAGES];
  var_t var_r[2:STAGES];
  under_t under_r[2:STAGES];

  // Tag fields
  logic [SHIFT_W-1:0] shift_r[3:8];
  logic [SHIFT_MAX-1:0] half_r[3:7];  // 2^(shift-1), the rounding offset
  logic init_r[5:11];
  logic [PARAM_W-1:0] s10_floor_r;
  logic s11_any_count_r;
  logic [PARAM_W-1:0] s11_spectra_m1_r;

  // Working values, by stage
  logic signed [DIFF_W-1:0] s3_diff_r;
  logic signed [D4_W-1:0] s4_d4_r;
  logic s4_d4_up_r;
  logic signed [DIFF_W-1:0] s4_mean_pre_r;
  mean_t s5_mean_step_r;  // modulo 2^MEAN_W, where the updated mean lies
  logic [MAG_W-1:0] s5_mag_r;
  logic [SQ_W-1:0] s6_sq_part_r[SQ_PARTS];
  logic [SQ_W-1:0] s7_sq_r;
  logic signed [VDIFF_W-1:0] s8_vdiff_pre_r;
  var_t s9_var_step_r;  // modulo 2^VAR_W, where the updated variance lies
  logic s11_below_r;
  logic s12_dead_r;

  // Stage logic
  logic [STATE_W-1:0] ram_rd_data;
  logic signed [DIFF_W-1:0] s2_diff;
  logic signed [DIFF_W-1:0] s3_diff_round;
  logic [SQ_W-1:0] s6_sq;
  logic s10_below;
  under_t s11_under_new;
  logic s11_dead;

  // Rounding offset 2^(s-1), zero for s = 0
  function automatic logic [SHIFT_MAX-1:0] half_of(logic [SHIFT_W-1:0] shift);
    half_of = (shift == '0) ? '0 : SHIFT_MAX'(1) << (shift - 1'b1);
  endfunction

  // Stage 2: difference from the mean
  assign s2_diff = $signed({2'b00, p_r[2], MEAN_FRAC'(0)}) - $signed({2'b00, mean_r[2]});

  // Stage 3: rounded difference
  assign s3_diff_round = s3_diff_r + DIFF_W'(2 ** (D4_DROP - 1));

  // Stage 6: the square is formed from slices a stage earlier
  always_comb begin
    s6_sq = '0;
    for (int unsigned k = 0; k < SQ_PARTS; k++) begin
      s6_sq += s6_sq_part_r[k] << (SLICE_W * k);
    end
  end

  // Stage 10: floor compare
  assign s10_below = (var_r[10] < VAR_W'({s10_floor_r, VAR_FRAC'(0)}));

  // Stage 11: under-floor count
  assign s11_under_new = !s11_below_r ? '0 : (under_r[11] == '1) ? under_r[11] : under_r[11] + 1'b1;
  assign s11_dead = !init_r[11] && s11_below_r &&
      (s11_any_count_r || (under_r[11] >= s11_spectra_m1_r));
  always_ff @(posedge i_clk) begin
    // Ride-along values and tag fields
    p_r[1] <= i_power;
    for (int unsigned k = 2; k <= STAGES; k++) begin
      p_r[k] <= p_r[k-1];
    end
    {under_r[2], var_r[2], mean_r[2]} <= ram_rd_data;
    for (int unsigned k = 3; k <= STAGES; k++) begin
      mean_r[k]  <= mean_r[k-1];
      var_r[k]   <= var_r[k-1];
      under_r[k] <= under_r[k-1];
    end
    shift_r[3] <= i_shift_s2;
    half_r[3]  <= half_of(i_shift_s2);
    for (int unsigned k = 4; k <= 7; k++) begin
      half_r[k] <= half_r[k-1];
    end
    for (int unsigned k = 4; k <= 8; k++) begin
      shift_r[k] <= shift_r[k-1];
    end
    init_r[5] <= i_init_s4;
    for (int unsigned k = 6; k <= 11; k++) begin
      init_r[k] <= init_r[k-1];
    end
    s10_floor_r <= i_floor_s9;
    s11_any_count_r <= i_any_count_s10;
    s11_spectra_m1_r <= i_spectra_m1_s10;

    // Stage 2 to 3
    s3_diff_r <= s2_diff;

    // Stage 3 to 4
    s4_d4_r <= D4_W'(s3_diff_round >>> D4_DROP);
    s4_d4_up_r <= s3_diff_r[D4_DROP-1];
    s4_mean_pre_r <= s3_diff_r + $signed(DIFF_W'(half_r[3]));

    // Stage 4 to 5
    s5_mean_step_r <= MEAN_W'(s4_mean_pre_r >>> shift_r[4]);
    s5_mag_r <= (s4_d4_r < 0) ? MAG_W'(-s4_d4_r) : MAG_W'(s4_d4_r);

    // Stage 5 to 6
    mean_r[6] <= init_r[5] ? {p_r[5], MEAN_FRAC'(0)} : mean_r[5] + s5_mean_step_r;
    for (int unsigned k = 0; k < SQ_PARTS; k++) begin
      s6_sq_part_r[k] <= s5_mag_r * SLICE_W'(s5_mag_r >> (SLICE_W * k));
    end

    // Stage 6 to 7
    s7_sq_r <= s6_sq;

    // Stage 7 to 8
    s8_vdiff_pre_r <= $signed(
        {1'b0, s7_sq_r, SQ_ALIGN'(0)}
    ) - $signed(
        {1'b0, var_r[7]}
    ) + $signed(
        VDIFF_W'(half_r[7])
    );

    // Stage 8 to 9
    s9_var_step_r <= VAR_W'(s8_vdiff_pre_r >>> shift_r[8]);

    // Stage 9 to 10
    var_r[10] <= init_r[9] ? '0 : var_r[9] + s9_var_step_r;

    // Stage 10 to 11
    s11_below_r <= s10_below;

    // Stage 11 to 12
    under_r[12] <= init_r[11] ? '0 : s11_under_new;
    s12_dead_r <= s11_dead;
  end

  assign o_var_s2 = var_r[2];
  assign o_var_s3 = var_r[3];
  assign o_d4_s4 = s4_d4_r;
  assign o_d4_up_s4 = s4_d4_up_r;
  assign o_power_s12 = p_r[STAGES];
  assign o_dead_s12 = s12_dead_r;

  // ==========================================================================
  // STATE RAM AND DEAD FLAGS
  // ==========================================================================
  logic [BEAMS*NCHAN-1:0] dead_r;

  igz_ram_2p #(
      .DEPTH(BEAMS * NCHAN),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data({under_r[STAGES], var_r[STAGES], mean_r[STAGES]}),
      .i_wr_mask('1),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= '0;
    end else if (i_wr_en) begin
      dead_r[i_wr_addr] <= s12_dead_r;
    end
  end

  assign o_dead = dead_r;

endmodule
