// Register block testbench, run on the test, full, four-beam and tiered builds in turn.
module tb_regs;

  localparam int unsigned CYCLE_LIMIT = 400_000;

  logic clk = 1'b0;
  int   cycles = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $fatal(1, "tb_regs: watchdog, no end after %0d cycles", CYCLE_LIMIT);
    end
  end

  // BUILDS
  logic start_test;
  logic start_full;
  logic done_test;
  logic done_full;
  logic start_beams;
  logic done_beams;
  int   errors_test;
  int   errors_full;
  int   errors_beams;
  logic start_tiers_test;
  logic start_tiers_full;
  logic done_tiers_test;
  logic done_tiers_full;
  int   errors_tiers_test;
  int   errors_tiers_full;

  tb_regs_env #(
      .NCHAN  (32),
      .NDM_MAX(64)
  ) u_test (
      .i_clk   (clk),
      .i_start (start_test),
      .o_done  (done_test),
      .o_errors(errors_test)
  );

  tb_regs_env #(
      .NCHAN  (256),
      .NDM_MAX(1024)
  ) u_full (
      .i_clk   (clk),
      .i_start (start_full),
      .o_done  (done_full),
      .o_errors(errors_full)
  );

  tb_regs_beams u_beams (
      .i_clk   (clk),
      .i_start (start_beams),
      .o_done  (done_beams),
      .o_errors(errors_beams)
  );

  tb_regs_tiers #(
      .NCHAN  (32),
      .NDM_MAX(64)
  ) u_tiers_test (
      .i_clk   (clk),
      .i_start (start_tiers_test),
      .o_done  (done_tiers_test),
      .o_errors(errors_tiers_test)
  );

  tb_regs_tiers #(
      .NCHAN  (256),
      .NDM_MAX(1024)
  ) u_tiers_full (
      .i_clk   (clk),
      .i_start (start_tiers_full),
      .o_done  (done_tiers_full),
      .o_errors(errors_tiers_full)
  );

  // NARROW COUNTERS
  // Four-bit counters of the same RTL reach saturation in a few cycles
  logic       cnt_rst_n;
  logic [3:0] cnt_inc;
  logic       cnt_clear;
  logic       cnt_rd_en;
  logic [1:0] cnt_rd_index;
  logic [3:0] cnt_rd_data;
  int         cnt_errors = 0;

  igz_regs_cnt #(
      .NCNT (4),
      .CNT_W(4),
      .USED (4'b1011)
  ) u_narrow_cnt (
      .i_clk     (clk),
      .i_rst_n   (cnt_rst_n),
      .i_inc     (cnt_inc),
      .i_clear   (cnt_clear),
      .i_rd_en   (cnt_rd_en),
      .i_rd_index(cnt_rd_index),
      .o_rd_data (cnt_rd_data)
  );

  task automatic narrow_read(int index, logic [3:0] expected, string what);
    cnt_rd_en <= 1'b1;
    cnt_rd_index <= 2'(index);
    @(posedge clk);
    cnt_rd_en <= 1'b0;
    @(posedge clk);
    if (cnt_rd_data !== expected) begin
      cnt_errors++;
      $display("ERROR: narrow counter %0d %s: got %0d, expected %0d", index, what, cnt_rd_data,
               expected);
    end
  endtask

  task automatic narrow_counters();
    cnt_inc <= '0;
    cnt_clear <= 1'b0;
    cnt_rd_en <= 1'b0;
    cnt_rd_index <= '0;
    cnt_rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    cnt_rst_n <= 1'b1;
    @(posedge clk);
    for (int index = 0; index < 4; index++) begin
      narrow_read(index, 4'd0, "after reset");
    end

    // Saturation
    cnt_inc <= 4'b1111;
    repeat (20) @(posedge clk);
    cnt_inc <= '0;
    @(posedge clk);
    narrow_read(0, 4'd15, "saturated");
    narrow_read(1, 4'd15, "saturated");
    narrow_read(2, 4'd0, "unused index");
    narrow_read(3, 4'd15, "saturated");

    // Read meeting an increment, then a clear meeting one
    cnt_clear <= 1'b1;
    @(posedge clk);
    cnt_clear <= 1'b0;
    cnt_inc   <= 4'b0001;
    @(posedge clk);
    cnt_inc <= 4'b0001;
    cnt_rd_en <= 1'b1;
    cnt_rd_index <= 2'd0;
    @(posedge clk);
    cnt_inc   <= '0;
    cnt_rd_en <= 1'b0;
    @(posedge clk);
    if (cnt_rd_data !== 4'd1) begin
      cnt_errors++;
      $display("ERROR: narrow counter read meeting an increment: got %0d, expected 1", cnt_rd_data);
    end
    narrow_read(0, 4'd2, "after the increment");
    cnt_clear <= 1'b1;
    cnt_inc   <= 4'b1000;
    @(posedge clk);
    cnt_clear <= 1'b0;
    cnt_inc   <= '0;
    @(posedge clk);
    narrow_read(3, 4'd1, "clear meeting an increment");
    narrow_read(0, 4'd0, "cleared");
  endtask

  initial begin
    start_test  = 1'b0;
    start_full  = 1'b0;
    start_beams = 1'b0;
    start_tiers_test = 1'b0;
    start_tiers_full = 1'b0;
    repeat (2) @(posedge clk);
    start_test <= 1'b1;
    wait (done_test);
    @(posedge clk);
    start_full <= 1'b1;
    wait (done_full);
    @(posedge clk);
    start_beams <= 1'b1;
    wait (done_beams);
    @(posedge clk);
    start_tiers_test <= 1'b1;
    wait (done_tiers_test);
    @(posedge clk);
    start_tiers_full <= 1'b1;
    wait (done_tiers_full);
    @(posedge clk);
    narrow_counters();
    if (errors_test + errors_full + errors_beams + errors_tiers_test + errors_tiers_full +
        cnt_errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(
          1,
          "tb_regs: errors in the test build %0d, full build %0d, four-beam build %0d, tiered test build %0d, tiered full build %0d, narrow counters %0d",
          errors_test, errors_full, errors_beams, errors_tiers_test, errors_tiers_full, cnt_errors);
    end
  end

endmodule
