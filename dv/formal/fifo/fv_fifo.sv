module fv_fifo_check #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick
);

  logic               ready;
  logic               valid;
  logic [  WIDTH-1:0] data;
  logic [LEVEL_W-1:0] level;
  logic               push;
  logic               pop;

  igz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data),
      .o_level(level)
  );

  assign push = i_valid && ready;
  assign pop  = valid && i_ready;

  // OCCUPANCY MODEL
  logic               started_r = 1'b0;
  logic [LEVEL_W-1:0] count_r;
  logic               live_r;  // the ready gate: low in reset and one cycle after

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    live_r    <= i_rst_n;
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // TRACKED ENTRY
  // One accepted word, chosen by i_pick, is followed to the read side. The
  // count of words ahead of it falls by one per pop, and the pop that finds
  // it at zero must return that word.
  logic               tracked_r;
  logic [LEVEL_W-1:0] ahead_r;
  logic [  WIDTH-1:0] tracked_data_r;
  logic               tracked_out;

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
      ahead_r        <= count_r - LEVEL_W'(pop);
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
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      a_level : assert property (level == count_r);
      a_bound : assert property (count_r <= LEVEL_W'(DEPTH));
      a_ready : assert property (ready == (live_r && (count_r != LEVEL_W'(DEPTH))));
      a_valid : assert property (valid == (count_r != '0));
      a_tracked_inside : assert property (!tracked_r || (ahead_r < count_r));
      a_order : assert property (!tracked_out || (data == tracked_data_r));
      a_hold : assert property (!stalled_r || (valid && (data == stalled_data_r)));
    end
  end

endmodule

module fv_fifo (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_valid,
    input logic [1:0] i_ready,
    input logic [1:0] i_pick,
    input logic [3:0] i_data_short,
    input logic [1:0] i_data_deep
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Reset is asserted in the first cycle and may come again at any time
  always_ff @(posedge i_clk) begin
    assume property (started_r || !i_rst_n);
  end

  fv_fifo_check #(
      .WIDTH(4),
      .DEPTH(2)
  ) u_short (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid[0]),
      .i_data (i_data_short),
      .i_ready(i_ready[0]),
      .i_pick (i_pick[0])
  );

  fv_fifo_check #(
      .WIDTH(2),
      .DEPTH(4)
  ) u_deep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid[1]),
      .i_data (i_data_deep),
      .i_ready(i_ready[1]),
      .i_pick (i_pick[1])
  );

endmodule
