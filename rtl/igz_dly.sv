// Sweep sequencer and per-channel delay accumulators of the dedispersion engines.
module igz_dly
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = FULL_NCHAN,
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1,
    parameter int unsigned NDM_MAX = FULL_NDM,
    localparam int unsigned NENG = NCHAN / CHAN_PER_BANK
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // STAGED BATCH
    input  logic                          i_staged,
    input  tags_t                         i_stage_tags,
    output logic                          o_sweep_start,
    input  logic                          i_write_done,
    // SWEEP READS
    output logic                          o_rd_valid,
    output logic  [NENG-1:0][DELAY_W-1:0] o_rd_delay,
    output side_t                         o_rd_side,
    output tags_t                         o_sweep_tags,
    input  logic                          i_snr_ready,
    // PLAN
    /* verilator lint_off UNUSEDSIGNAL */  // only NDM, DM0 and the tiers' are used here
    input  plan_t                         i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_coef_rd_en,
    output chan_t                         o_coef_rd_addr,
    input  coef_t                         i_coef_rd_data,
    // EVENTS
    output logic                          o_busy,
    output logic                          o_sweep
);

  localparam int unsigned BIT_W = $clog2(DM0_W);
  localparam int unsigned BASE_DEPTH = TIERS * ROUNDS;
  localparam int unsigned BASE_ADDR_W = (BASE_DEPTH > 1) ? $clog2(BASE_DEPTH) : 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD_COEF,
    ST_LOAD_MULT,
    ST_WRITE,
    ST_READ
  } state_e;

  // ==========================================================================
  // SEQUENCER
  // ==========================================================================
  state_e               state_r;
  logic                 have_plan_r;
  logic                 epoch_r;
  dm_t                  dm_last_r;  // NDM - 1
  logic   [  DM0_W-1:0] dm0_r;
  logic                 down_r;  // sweep runs from NDM - 1 down to 0
  dm_t                  dm_r;
  round_t               round_r;
  tags_t                sweep_tags_r;
  logic                 sweep_start_r;
  logic                 coef_rd_en_r;
  chan_t                coef_rd_addr_r;
  logic                 coef_p1_r;
  logic                 coef_p2_r;
  chan_t                coef_addr_p1_r;
  chan_t                coef_addr_p2_r;
  round_t               mult_round_r;
  logic   [  BIT_W-1:0] mult_bit_r;
  logic                 need_load;
  logic                 first_dm;
  logic                 last_dm;
  logic                 last_coef;

  // Tiers
  logic                 several_tiers;  // every sweep runs up from the base RAM
  logic                 next_tier;  // the load moves on to the next tier's DM0
  tier_t                mult_tier_r;
  logic   [TIERS_W-1:0] plan_tiers;  // tiers of the plan
  dm_t                  tier_dm_last;  // NDM - 1 of the offered batch's tier

  assign need_load = !have_plan_r || (i_stage_tags.epoch != epoch_r);
  assign first_dm = down_r ? (dm_r == dm_last_r) : (dm_r == '0);
  assign last_dm = down_r ? (dm_r == '0) : (dm_r == dm_last_r);
  assign last_coef = coef_p2_r && (coef_addr_p2_r == chan_t'(NCHAN - 1));
  assign next_tier = (state_r == ST_LOAD_MULT) && (mult_round_r == round_t'(ROUNDS - 1)) &&
      (mult_bit_r == '0) && (32'(mult_tier_r) + 1 < 32'(plan_tiers));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      have_plan_r    <= 1'b0;
      epoch_r        <= 1'b0;
      down_r         <= 1'b0;
      dm_r           <= '0;
      round_r        <= '0;
      sweep_start_r  <= 1'b0;
      coef_rd_en_r   <= 1'b0;
      coef_rd_addr_r <= '0;
      mult_round_r   <= '0;
      mult_bit_r     <= '0;
      mult_tier_r    <= '0;
    end else begin
      sweep_start_r <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (i_staged && need_load) begin
            state_r        <= ST_LOAD_COEF;
            have_plan_r    <= 1'b1;
            epoch_r        <= i_stage_tags.epoch;
            down_r         <= 1'b0;
            dm_r           <= '0;
            coef_rd_en_r   <= 1'b1;
            coef_rd_addr_r <= '0;
            mult_tier_r    <= '0;
          end else if (i_staged && i_snr_ready) begin
            state_r       <= ST_WRITE;
            sweep_start_r <= 1'b1;
            round_r       <= '0;
          end
        end

        ST_LOAD_COEF: begin
          if (coef_rd_en_r) begin
            coef_rd_en_r   <= (coef_rd_addr_r != chan_t'(NCHAN - 1));
            coef_rd_addr_r <= coef_rd_addr_r + 1'b1;
          end
          if (last_coef) begin
            state_r      <= ST_LOAD_MULT;
            mult_round_r <= '0;
            mult_bit_r   <= BIT_W'(DM0_W - 1);
          end
        end

        ST_LOAD_MULT: begin
          mult_round_r <= mult_round_r + 1'b1;
          if (mult_round_r == round_t'(ROUNDS - 1)) begin
            mult_bit_r <= mult_bit_r - 1'b1;
            if (next_tier) begin
              mult_tier_r <= mult_tier_r + 1'b1;
            end else if (mult_bit_r == '0) begin
              state_r <= ST_IDLE;
            end
          end
        end

        ST_WRITE: begin
          if (i_write_done) begin
            state_r <= ST_READ;
          end
        end

        ST_READ: begin
          round_r <= round_r + 1'b1;
          if (round_r == round_t'(ROUNDS - 1)) begin
            if (last_dm) begin
              state_r <= ST_IDLE;
              down_r  <= (BEAMS == 1) && !several_tiers && !down_r;
              if ((BEAMS > 1) || several_tiers) begin
                dm_r <= '0;
              end
            end else begin
              dm_r <= down_r ? dm_r - 1'b1 : dm_r + 1'b1;
            end
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // Plan fields and sweep tags
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_staged && need_load) begin
      dm_last_r <= dm_t'(i_plan.ndm - 1'b1);
      dm0_r     <= i_plan.dm0;
    end
    if ((TIERS > 1) && next_tier) begin
      dm0_r <= i_plan.tier[mult_tier_r+1'b1].dm0;
    end
    if ((state_r == ST_IDLE) && i_staged && !need_load && i_snr_ready) begin
      sweep_tags_r <= i_stage_tags;
      if (TIERS > 1) begin
        dm_last_r <= tier_dm_last;
      end
    end
  end

  // Tier fields
  if (TIERS > 1) begin : g_tier_plan
    dm_t dm_last_of_r[TIERS];
    logic several_tiers_r;
    logic [TIERS_W-1:0] tiers_r;

    assign plan_tiers = tiers_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tiers_r         <= TIERS_W'(1);
        several_tiers_r <= 1'b0;
      end else if ((state_r == ST_IDLE) && i_staged && need_load) begin
        tiers_r         <= i_plan.tiers;
        several_tiers_r <= (i_plan.tiers > TIERS_W'(1));
      end
    end

    always_ff @(posedge i_clk) begin
      if ((state_r == ST_IDLE) && i_staged && need_load) begin
        for (int k = 0; k < TIERS; k++) begin
          dm_last_of_r[k] <= dm_t'(i_plan.tier[k].ndm - 1'b1);
        end
      end
    end

    assign tier_dm_last  = dm_last_of_r[i_stage_tags.tier];
    assign several_tiers = several_tiers_r;
  end else begin : g_one_tier
    assign plan_tiers    = TIERS_W'(1);
    assign tier_dm_last  = dm_last_r;
    assign several_tiers = 1'b0;
  end

  // COEF read pipeline, data in the second cycle after the enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_p1_r <= 1'b0;
      coef_p2_r <= 1'b0;
    end else begin
      coef_p1_r <= coef_rd_en_r;
      coef_p2_r <= coef_p1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    coef_addr_p1_r <= coef_rd_addr_r;
    coef_addr_p2_r <= coef_addr_p1_r;
  end

  assign o_sweep_start = sweep_start_r;
  assign o_sweep = sweep_start_r;
  assign o_sweep_tags = sweep_tags_r;
  assign o_coef_rd_en = coef_rd_en_r;
  assign o_coef_rd_addr = coef_rd_addr_r;

  // ==========================================================================
  // ACCUMULATOR AND COEF FILES
  // ==========================================================================
  // A plan of one tier on one beam sweeps in serpentine order and never
  // reloads the accumulators. With several beams every sweep runs up, and a
  // base file of COEF * DM0, formed by the plan load, is copied into the
  // accumulators at the sweep start, in the write phase. Plans of several
  // tiers also run up and reload from a base RAM of COEF * DM0_k, one word
  // per round and tier, read in the write phase.
  logic   mult_mode;
  logic   read_mode;
  round_t file_round;

  assign mult_mode  = (state_r == ST_LOAD_MULT);
  assign read_mode  = (state_r == ST_READ);
  assign file_round = mult_mode ? mult_round_r : round_r;

  logic   [NENG-1:0][DELAY_W-1:0] rd_delay_r;
  acc_t   [NENG-1:0]              acc_use;
  coef_t  [NENG-1:0]              coef_use;
  /* verilator lint_off UNUSEDSIGNAL */  // the base RAM's data, at TIERS > 1 only
  acc_t   [NENG-1:0]              acc_step;  // next accumulator of every lane
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           base_load;  // base RAM read of the sweep's tier
  logic                           base_p1;
  logic                           base_p2;
  round_t                         base_round_p2;
  acc_t   [NENG-1:0]              base_word;

  for (genvar e = 0; e < NENG; e++) begin : g_lane
    coef_t               coef_file_r[ROUNDS];
    acc_t                acc_file_r [ROUNDS];
    acc_t                base_file_r[ROUNDS];
    acc_t                acc_cur;
    coef_t               coef_cur;
    acc_t                operand_a;
    acc_t                operand_b;
    logic                carry_in;
    acc_t                acc_nxt;
    logic  [DELAY_W-1:0] rounded;

    assign acc_cur  = acc_file_r[file_round];
    assign coef_cur = coef_file_r[file_round];

    // One adder per lane serves both the load (Horner over DM0, MSB first)
    // and the trial step
    always_comb begin
      if (mult_mode) begin
        operand_a = (mult_bit_r == BIT_W'(DM0_W - 1)) ? '0 : {acc_cur[ACC_W-2:0], 1'b0};
        operand_b = dm0_r[mult_bit_r] ? acc_t'(coef_cur) : '0;
        carry_in  = 1'b0;
      end else begin
        operand_a = acc_cur;
        operand_b = down_r ? ~acc_t'(coef_cur) : acc_t'(coef_cur);
        carry_in  = down_r;
      end
    end

    assign acc_nxt = operand_a + operand_b + acc_t'(carry_in);
    assign rounded = acc_cur[COEF_FRAC+:DELAY_W] + DELAY_W'(acc_cur[COEF_FRAC-1]);

    // The step after the sweep's last trial is skipped, so the next sweep,
    // which runs the other way, starts on the value it needs
    always_ff @(posedge i_clk) begin
      if (mult_mode || (read_mode && !last_dm)) begin
        acc_file_r[file_round] <= acc_nxt;
      end
      if ((BEAMS > 1) && sweep_start_r) begin
        acc_file_r <= base_file_r;
      end
      if ((TIERS > 1) && base_p2) begin
        acc_file_r[base_round_p2] <= base_word[e];
      end
      if (coef_p2_r && (coef_addr_p2_r[CHAN_W-1:ROUND_W] == (CHAN_W - ROUND_W)'(e))) begin
        coef_file_r[coef_addr_p2_r[ROUND_W-1:0]] <= i_coef_rd_data;
      end
      if (read_mode) begin
        rd_delay_r[e] <= rounded;
      end
    end

    if (BEAMS > 1) begin : g_base
      always_ff @(posedge i_clk) begin
        if (mult_mode && (mult_bit_r == '0)) begin
          base_file_r[mult_round_r] <= acc_nxt;
        end
      end
    end else begin : g_no_base
      // No base file at one beam
      always_comb begin
        for (int r = 0; r < ROUNDS; r++) begin
          base_file_r[r] = '0;
        end
      end
    end

    assign acc_use[e]  = acc_cur;
    assign coef_use[e] = coef_cur;
    assign acc_step[e] = acc_nxt;
  end

  // ==========================================================================
  // TIER BASE RAM
  // ==========================================================================
  // The last bit of each tier's load writes the products of a round, and
  // every sweep of a plan with several tiers reads its tier's 16 words back
  // in its write phase, which is longer than the 19 cycles this takes.
  if (TIERS > 1) begin : g_base_ram
    logic                                ram_we;
    logic                                ram_en;
    logic   [BASE_ADDR_W-1:0]            ram_addr;
    logic   [       NENG-1:0][ACC_W-1:0] ram_rdata;
    round_t                              base_round_r;
    round_t                              base_round_p1_r;
    logic                                base_load_r;
    logic                                base_p1_r;
    logic                                base_p2_r;
    round_t                              base_round_p2_r;
    acc_t   [       NENG-1:0]            base_word_r;

    assign base_load     = base_load_r;
    assign base_p1       = base_p1_r;
    assign base_p2       = base_p2_r;
    assign base_round_p2 = base_round_p2_r;
    assign base_word     = base_word_r;

    assign ram_we        = mult_mode && (mult_bit_r == '0);
    assign ram_en        = ram_we || base_load_r;
    assign ram_addr      = ram_we ? {mult_tier_r, mult_round_r} : {sweep_tags_r.tier, base_round_r};

    igz_ram_1p #(
        .DEPTH(BASE_DEPTH),
        .WIDTH(NENG * ACC_W)
    ) u_base_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(acc_step),
        .i_wmask('1),
        .o_rdata(ram_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        base_load_r  <= 1'b0;
        base_round_r <= '0;
        base_p1_r    <= 1'b0;
        base_p2_r    <= 1'b0;
      end else begin
        if (sweep_start_r && several_tiers) begin
          base_load_r  <= 1'b1;
          base_round_r <= '0;
        end else if (base_load_r) begin
          base_load_r  <= (base_round_r != round_t'(ROUNDS - 1));
          base_round_r <= base_round_r + 1'b1;
        end
        base_p1_r <= base_load_r;
        base_p2_r <= base_p1_r;
      end
    end

    // RAM output straight into this register
    always_ff @(posedge i_clk) begin
      base_round_p1_r <= base_round_r;
      base_round_p2_r <= base_round_p1_r;
      if (base_p1_r) begin
        base_word_r <= ram_rdata;
      end
    end
  end else begin : g_no_base_ram
    assign base_load     = 1'b0;
    assign base_p1       = 1'b0;
    assign base_p2       = 1'b0;
    assign base_round_p2 = '0;
    assign base_word     = '0;
  end

  // ==========================================================================
  // READ REQUESTS
  // ==========================================================================
  logic  rd_valid_r;
  side_t rd_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= read_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_mode) begin
      rd_side_r.dm       <= dm_r;
      rd_side_r.round    <= round_r;
      rd_side_r.first_dm <= first_dm;
      rd_side_r.last_dm  <= last_dm;
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_delay = rd_delay_r;
  assign o_rd_side = rd_side_r;
  assign o_busy = (state_r != ST_IDLE) || rd_valid_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The load takes one step per DM0 bit, from DM0_W - 1 down to 0
  if ((DM0_W < 2) || (2 ** BIT_W < DM0_W)) begin : g_bad_dm0_width
    $error("igz_dly: the DM0 bit counter does not reach DM0_W - 1 (DM0_W = %0d)", DM0_W);
  end

`ifndef FORMAL
  // DM0 and region of every tier as loaded, for the checks
  logic        [DM0_W-1:0] check_dm0_r   [TIERS_LIMIT];
  int unsigned             check_region_r[TIERS_LIMIT];
  logic        [DM0_W-1:0] sweep_dm0;
  int unsigned             sweep_room;

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_staged && need_load) begin
      for (int k = 0; k < TIERS_LIMIT; k++) begin
        check_dm0_r[k]    <= (k == 0) ? i_plan.dm0 : i_plan.tier[k].dm0;
        check_region_r[k] <= (TIERS > 1) ? 32'(i_plan.tier[k].region) : DEPTH / BEAMS;
      end
    end
  end

  assign sweep_dm0  = several_tiers ? check_dm0_r[sweep_tags_r.tier] : dm0_r;
  assign sweep_room = check_region_r[(TIERS>1)?sweep_tags_r.tier : tier_t'(0)];

  // Simulation-only reference product, no multiplier in the design
  for (genvar e = 0; e < NENG; e++) begin : g_assert_lane
    a_acc_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_mode |->
        (acc_use[e] == acc_t'(64'(coef_use[e]) * (64'(sweep_dm0) + 64'(dm_r)))))
    else $error("igz_dly: lane %0d round %0d dm %0d accumulator %0h", e, round_r, dm_r, acc_use[e]);

    a_delay_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_mode |->
        (32'(acc_use[e][ACC_W-1:COEF_FRAC]) + 32'(acc_use[e][COEF_FRAC-1]) + DELAY_MARGIN <=
         sweep_room))
    else $error("igz_dly: lane %0d delay beyond the buffer", e);
  end

  a_base_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_mode |-> !(base_load || base_p1 || base_p2));

  // The base RAM has one port and a write would win over the read
  if (TIERS > 1) begin : g_base_ram_check
    a_base_write_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(g_base_ram.ram_we && g_base_ram.base_load_r));
  end

  a_several_tiers_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) several_tiers |-> !down_r);

  a_sweep_needs_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_start_r |-> $past(
      i_staged && i_snr_ready
  ));

  a_write_done_in_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_done |-> (state_r == ST_WRITE));

  a_no_read_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_valid_r && sweep_start_r));

  a_plan_ndm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_LOAD_COEF) |->
      (32'(dm_last_r) + 1 <= NDM_MAX / BEAMS) && (dm_last_r[3:0] == 4'hF))
  else $error("igz_dly: plan NDM %0d outside the build", 32'(dm_last_r) + 1);

  a_plan_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_LOAD_COEF) || (state_r == ST_LOAD_MULT) |->
      (((TIERS > 1) ? i_plan.tier[mult_tier_r].dm0 : i_plan.dm0) == dm0_r) &&
      (dm_t'(i_plan.ndm - 1'b1) == dm_last_r));

  a_coef_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coef_p2_r |-> !$isunknown(
      i_coef_rd_data
  ));

  a_sweep_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid_r && rd_side_r.last_dm && (rd_side_r.round == round_t'(ROUNDS - 1)) |=> !rd_valid_r);
`endif
`endif

endmodule
