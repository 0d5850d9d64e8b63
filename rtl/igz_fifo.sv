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

  assign o_ready = i_rst_n && (level_r != LEVEL_W'(DEPTH));
  assign o_valid = (level_r != '0);
  assign o_data = mem_r[rd_ptr_r];
  assign o_level = level_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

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
