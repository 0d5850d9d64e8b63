// Synchronous FIFO in flops with valid/ready on both sides.
module igz_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // WRITE SIDE
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    // READ SIDE
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    // STATUS
    output logic [LEVEL_W-1:0] o_level
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [LEVEL_W-1:0] level_r;
  logic push;
  logic pop;
  logic live_r;

  assign o_ready = live_r && (level_r != LEVEL_W'(DEPTH));
  assign o_valid = (level_r != '0);
  assign o_data = mem_r[rd_ptr_r];
  assign o_level = level_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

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

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      level_r <= level_r + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_ready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !push);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH));
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_level_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (level_r == LEVEL_W'(DEPTH)) || (level_r == '0) || (wr_ptr_r != rd_ptr_r));
`endif

endmodule
