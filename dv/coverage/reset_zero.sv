// Clears the coverage counts once the first reset edge has been taken.
module igz_cov_reset_zero (
    input logic i_clk,
    input logic i_rst_n
);

  import "DPI-C" function void igz_coverage_zero();

  // Random register contents at time zero send combinational logic down arms
  // that no reset state reaches, so a run from a random start counts from the
  // first reset edge on. The later cycles of that reset count the reset arms
  // again.
  initial begin
    if ($test$plusargs("COVERAGE_FROM_RESET")) begin
      @(posedge i_clk iff !i_rst_n);
      @(negedge i_clk);
      igz_coverage_zero();
    end
  end

endmodule

bind igz_tb_harness igz_cov_reset_zero u_cov_reset_zero (
    .i_clk  (clk),
    .i_rst_n(rst_n)
);
