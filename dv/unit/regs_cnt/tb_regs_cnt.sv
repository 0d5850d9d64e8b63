// Random drive of the counter proof harness, so its concurrent assertions run in simulation.
module tb_regs_cnt;

  localparam int unsigned CYCLES = 40_000;

  logic       clk;
  logic [2:0] rst_n;
  logic [3:0] inc_small;
  logic [1:0] inc_full;
  logic [5:0] inc_wide;
  logic [2:0] clear;
  logic [2:0] rd_en;
  logic [1:0] rd_index_small;
  logic       rd_index_full;
  logic       rd_index_wide;

  fv_regs_cnt u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_inc_small     (inc_small),
      .i_inc_full      (inc_full),
      .i_inc_wide      (inc_wide),
      .i_clear         (clear),
      .i_rd_en         (rd_en),
      .i_rd_index_small(rd_index_small),
      .i_rd_index_full (rd_index_full),
      .i_rd_index_wide (rd_index_wide)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  // Events are dense so the 4-bit counters saturate between clears, and
  // reset and clear are rare enough to let them get there.
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    rst_n          = '0;
    inc_small      = '0;
    inc_full       = '0;
    inc_wide       = '0;
    clear          = '0;
    rd_en          = '0;
    rd_index_small = '0;
    rd_index_full  = 1'b0;
    rd_index_wide  = 1'b0;
    repeat (3) @(posedge clk);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int unsigned i = 0; i < 3; i++) begin
        rst_n[i] = ($urandom_range(999) >= 2);
        clear[i] = ($urandom_range(999) < 10);
        rd_en[i] = ($urandom_range(3) == 0);
      end
      for (int unsigned i = 0; i < 4; i++) begin
        inc_small[i] = ($urandom_range(3) != 0);
      end
      inc_full       = 2'($urandom_range(3));
      rd_index_small = 2'($urandom_range(3));
      rd_index_full  = 1'($urandom_range(1));
      rd_index_wide  = 1'($urandom_range(1));
      // Mostly nothing or one to four, now and then up to seven
      for (int unsigned i = 0; i < 2; i++) begin
        inc_wide[3*i+:3] = ($urandom_range(7) == 0) ?
            3'($urandom_range(7)) : ($urandom_range(1) == 0) ? 3'd0 : 3'($urandom_range(1, 4));
      end
    end

    @(negedge clk);
    $display("PASS");
    $finish;
  end

endmodule
