module fv_skid #(
    parameter int unsigned WIDTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick
);

  logic             ready;
  logic             valid;
  logic [WIDTH-1:0] data;
  logic             push;
  logic             pop;

  igz_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data)
  );

  assign push = i_valid && ready;
  assign pop  = valid && i_ready;

  // OCCUPANCY MODEL
  logic       started_r = 1'b0;
  logic [1:0] count_r;
  logic       live_r;  // the ready gate: low in reset and one cycle after

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    live_r    <= i_rst_n;
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    assume property (started_r || !i_rst_n);
  end

  // TRACKED ENTRY
  logic             tracked_r;
  logic [1:0]       ahead_r;
  logic [WIDTH-1:0] tracked_data_r;
  logic             tracked_out;

  assign tracked_out = tracked_r && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
    end else if (tracked_r) begin
      if (tracked_out) begin
        tracked_r <= 1'b0;
      end else if (pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end else if (push && i_pick) begin
      tracked_r      <= 1'b1;
      ahead_r        <= count_r - 2'(pop);
      tracked_data_r <= i_data;
    end
  end

  // HELD OUTPUT
  logic             stalled_r;
  logic [WIDTH-1:0] stalled_data_r;

  always_ff @(posedge i_clk) begin
    stalled_r      <= i_rst_n && valid && !i_ready;
    stalled_data_r <= data;
  end

  // PROPERTIES
  // The ready check compares o_ready with registered state alone, so it also
  // shows that o_ready never follows i_ready, i_valid or the reset.
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      a_bound : assert property (count_r <= 2'd2);
      a_ready : assert property (ready == (live_r && (count_r != 2'd2)));
      a_valid : assert property (valid == (count_r != '0));
      a_tracked_inside : assert property (!tracked_r || (ahead_r < count_r));
      a_order : assert property (!tracked_out || (data == tracked_data_r));
      a_hold : assert property (!stalled_r || (valid && (data == stalled_data_r)));
    end
  end

endmodule
