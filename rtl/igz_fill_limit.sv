// Limit on timeout fills in a row, shared by both front ends.
module igz_fill_limit
  import igz_pkg::*;
#(
    localparam int unsigned GAP_W = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // SETTINGS
    /* verilator lint_off UNUSEDSIGNAL */  // shared struct, this unit reads two fields
    input  plan_t                  i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_plan_active,
    input  logic                   i_trig_pending,
    input  logic  [     GAP_W-1:0] i_gap_max,
    // FILLS
    input  logic                   i_clear,         // a spectrum was sent as data
    input  logic                   i_fill,          // a timeout fill was made
    output logic                   o_may_fill,
    output logic  [FILL_RUN_W-1:0] o_run            // timeout fills since the last data spectrum
);

  localparam int unsigned WD_RUN_W = FILL_RUN_W;
  localparam int unsigned LIMIT_W = 13;

  logic [ LIMIT_W-1:0] limit_r;
  logic [WD_RUN_W-1:0] wd_run_r;
  logic [WD_RUN_W-1:0] wd_run_nxt;

  assign o_may_fill = (wd_run_r < WD_RUN_W'(i_gap_max)) || i_trig_pending ||
      (i_plan_active && (wd_run_r < limit_r));

  // A fill and a clear never come in the same cycle in either front end
  always_comb begin
    wd_run_nxt = wd_run_r;
    if (i_clear) begin
      wd_run_nxt = '0;
    end
    if (i_fill) begin
      if (wd_run_r != '1) begin
        wd_run_nxt = wd_run_r + 1'b1;
      end
    end
  end

  assign o_run = wd_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_run_r <= '0;
    end else begin
      wd_run_r <= wd_run_nxt;
    end
  end

  // Not reset: the product is read only once a first spectrum has started the sequence
  always_ff @(posedge i_clk) begin
    limit_r <= LIMIT_W'(i_plan.decim * (LIMIT_W'(i_plan.clus_w) + LIMIT_W'(DELAY_MARGIN)));
  end

`ifndef SYNTHESIS
  a_fill_not_clear_fv :
  assert property (@(posedge i_clk) !i_rst_n || !(i_fill && i_clear));
`endif

endmodule
