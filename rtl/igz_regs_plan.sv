// Plan validation: largest coefficient, largest delay and the refusal cause.
module igz_regs_plan
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned NDM_MAX = 1024,
    parameter int unsigned BEAMS = 1,
    localparam int unsigned RAM_ADDR_W = (NCHAN > 1) ? $clog2(NCHAN) : 1,
    localparam int unsigned MULT_W = DM0_W + 1,  // DM0 + NDM - 1
    localparam int unsigned PROD_W = COEF_W + MULT_W,
    localparam int unsigned DELAY_FULL_W = PROD_W - COEF_FRAC
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  plan_t                     i_plan,
    // COEF SCAN
    output logic                      o_scan_req,
    output logic   [  RAM_ADDR_W-1:0] o_scan_addr,
    input  logic                      i_scan_grant,
    input  coef_t                     i_ram_q,       // registered RAM output
    // RESULT
    output logic                      o_busy,
    output logic                      o_done,
    output cause_e                    o_cause,
    output logic   [DELAY_FULL_W-1:0] o_delay
);

  localparam int unsigned STEP_W = $clog2(MULT_W + 1);
  localparam logic [PROD_W-1:0] ROUND_HALF = PROD_W'(1) << (COEF_FRAC - 1);
  localparam int unsigned DELAY_LIMIT = DEPTH / BEAMS - DELAY_MARGIN;  // a beam's share of the line
  localparam int unsigned BEAM_NDM = NDM_MAX / BEAMS;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCAN,
    ST_DRAIN,
    ST_MULT,
    ST_ROUND,
    ST_CHECK
  } state_e;

  state_e                    state_r;
  state_e                    state_nxt;
  logic   [  RAM_ADDR_W-1:0] scan_addr_r;
  logic                      scan_q1_r;
  logic                      scan_q2_r;
  coef_t                     coef_max_r;
  logic   [      MULT_W-1:0] mult_r;
  logic   [      STEP_W-1:0] step_r;
  logic   [      PROD_W-1:0] prod_r;
  logic   [DELAY_FULL_W-1:0] delay_r;
  logic   [      MULT_W-1:0] last_dm;
  logic                      scan_take;
  logic                      scan_last;

  assign o_scan_req  = (state_r == ST_SCAN);
  assign o_scan_addr = scan_addr_r;
  assign scan_take   = o_scan_req && i_scan_grant;
  assign scan_last   = (scan_addr_r == RAM_ADDR_W'(NCHAN - 1));

  // Last trial of the plan. A plan with DM0 + NDM of zero is refused for its
  // NDM anyway, and the multiplier is held at zero so MAX_DELAY reads 0
  // rather than a wrapped value.
  always_comb begin
    logic [MULT_W-1:0] trials;
    trials  = MULT_W'(i_plan.dm0) + MULT_W'(i_plan.ndm);
    last_dm = (trials == '0) ? '0 : trials - 1'b1;
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_SCAN;
        end
      end
      ST_SCAN: begin
        if (scan_take && scan_last) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (!scan_q1_r && !scan_q2_r) begin
          state_nxt = ST_MULT;
        end
      end
      ST_MULT: begin
        if (step_r == '0) begin
          state_nxt = ST_ROUND;
        end
      end
      ST_ROUND: state_nxt = ST_CHECK;
      ST_CHECK: state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      scan_q1_r <= 1'b0;
      scan_q2_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      scan_q1_r <= scan_take;
      scan_q2_r <= scan_q1_r;
    end
  end

  // ==========================================================================
  // LARGEST COEFFICIENT
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      scan_addr_r <= '0;
      coef_max_r  <= '0;
    end else begin
      if (scan_take && !scan_last) begin
        scan_addr_r <= scan_addr_r + 1'b1;
      end
      if (scan_q2_r && (i_ram_q > coef_max_r)) begin
        coef_max_r <= i_ram_q;
      end
    end
  end

  // ==========================================================================
  // LARGEST DELAY
  // ==========================================================================
  // Shift-and-add from the top multiplier bit, one bit per cycle
  always_ff @(posedge i_clk) begin
    unique case (state_r)
      ST_DRAIN: begin
        mult_r <= last_dm;
        step_r <= STEP_W'(MULT_W - 1);
        prod_r <= '0;
      end
      ST_MULT: begin
        prod_r <= {prod_r[PROD_W-2:0], 1'b0} + (mult_r[MULT_W-1] ? PROD_W'(coef_max_r) : '0);
        mult_r <= {mult_r[MULT_W-2:0], 1'b0};
        step_r <= step_r - 1'b1;
      end
      ST_ROUND: begin
        delay_r <= DELAY_FULL_W'((prod_r + ROUND_HALF) >> COEF_FRAC);
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // CAUSE
  // ==========================================================================
  always_comb begin
    o_cause = CAUSE_NONE;
    if ((i_plan.decim < 4'd1) || (i_plan.decim > 4'(DECIM_MAX))) begin
      o_cause = CAUSE_DECIM;
    end else if ((i_plan.ndm[3:0] != '0) || (i_plan.ndm < NDM_W'(DM_PER_GROUP)) ||
                 (i_plan.ndm > NDM_W'(BEAM_NDM))) begin
      o_cause = CAUSE_NDM;
    end else if ((i_plan.norm_shift < 4'd1) || (i_plan.norm_shift > 4'd12)) begin
      o_cause = CAUSE_NORM;
    end else if ((i_plan.sk_log2m < 4'd4) || (i_plan.sk_log2m > 4'd8) ||
                 (i_plan.sk_lo > i_plan.sk_hi)) begin
      o_cause = CAUSE_SK;
    end else if ((i_plan.span_max == '0) || (i_plan.span_max < 16'(i_plan.clus_w)) ||
                 (i_plan.storm_batches == '0)) begin
      o_cause = CAUSE_WINDOW;
    end else if ((i_plan.snr_rate < 4'd6) || (i_plan.snr_rate > 4'd10)) begin
      o_cause = CAUSE_RATE;
    end else if (delay_r > DELAY_FULL_W'(DELAY_LIMIT)) begin
      o_cause = CAUSE_DELAY;
    end
  end

  assign o_busy  = (state_r != ST_IDLE);
  assign o_done  = (state_r == ST_CHECK);
  assign o_delay = delay_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_scan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scan_req |-> 32'(scan_addr_r) < NCHAN);
  a_plan_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE |=> state_r == ST_IDLE || $stable(i_plan));
  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_MULT |-> step_r < STEP_W'(MULT_W));
  // verilog_format: on
`endif

endmodule
