// Two-entry skid buffer that registers valid, data and ready.
module igz_skid #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // UPSTREAM
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // DOWNSTREAM
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             accept;
  logic             out_free;
  logic             live_r;

  assign o_valid  = out_valid_r;
  assign o_data   = out_data_r;
  assign o_ready  = live_r && !skid_valid_r;
  assign accept   = i_valid && o_ready;
  assign out_free = !out_valid_r || i_ready;

  // LIVE ENABLE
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

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r  <= skid_valid_r || accept;
      skid_valid_r <= 1'b0;
    end else if (accept) begin
      skid_valid_r <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (accept && !out_free) begin
      skid_data_r <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !accept);
  a_skid_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);
`endif

endmodule
