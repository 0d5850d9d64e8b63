// Saturating statistics counters with a registered read port.
module igz_regs_cnt #(
    parameter int unsigned NCNT = 64,
    parameter int unsigned CNT_W = 32,
    parameter logic [NCNT-1:0] USED = '1,  // indices that hold a counter
    parameter int unsigned INC_W = 1,  // width of one cycle's increment
    localparam int unsigned INDEX_W = $clog2(NCNT)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [   NCNT-1:0][INC_W-1:0] i_inc,
    input  logic                          i_clear,
    input  logic                          i_rd_en,
    input  logic [INDEX_W-1:0]            i_rd_index,
    output logic [  CNT_W-1:0]            o_rd_data
);

  logic [CNT_W-1:0] count[NCNT];
  logic [CNT_W-1:0] rd_data_r;

  // COUNTERS
  for (genvar index = 0; index < NCNT; index++) begin : g_cnt
    if (USED[index]) begin : g_used
      logic [CNT_W-1:0] count_r;
      logic [CNT_W-1:0] count_nxt;

      // A clear meeting an increment keeps the increment
      if (INC_W == 1) begin : g_step
        logic full;

        assign full = &count_r;

        always_comb begin
          if (i_clear) begin
            count_nxt = CNT_W'(i_inc[index]);
          end else if (i_inc[index] && !full) begin
            count_nxt = count_r + 1'b1;
          end else begin
            count_nxt = count_r;
          end
        end
      end else begin : g_add
        logic [        INC_W:0] low_sum;
        logic [CNT_W-INC_W-1:0] high_up;
        logic [      CNT_W-1:0] sum;
        logic                   over;

        // The increment adds to the low bits only, and their carry selects
        // the high bits plus one, formed ahead of it. This keeps the late
        // event inputs off the long carry chain.
        assign low_sum = {1'b0, count_r[INC_W-1:0]} + (INC_W + 1)'(i_inc[index]);
        assign high_up = count_r[CNT_W-1:INC_W] + 1'b1;
        assign sum = {(low_sum[INC_W] ? high_up : count_r[CNT_W-1:INC_W]), low_sum[INC_W-1:0]};
        assign over = low_sum[INC_W] && (&count_r[CNT_W-1:INC_W]);

        always_comb begin
          if (i_clear) begin
            count_nxt = CNT_W'(i_inc[index]);
          end else if (over) begin
            count_nxt = '1;
          end else begin
            count_nxt = sum;
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r <= '0;
        end else begin
          count_r <= count_nxt;
        end
      end

      assign count[index] = count_r;
    end else begin : g_unused
      assign count[index] = '0;
    end
  end

  // READ PORT
  // The read samples the counters ahead of this cycle's increments, so a
  // read meeting an increment returns the old value.
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= count[i_rd_index];
    end
  end

  assign o_rd_data = rd_data_r;

  // Unused indices carry no flops
  logic [NCNT-1:0] inc_unused;
  logic            unused_inc;

  for (genvar index = 0; index < NCNT; index++) begin : g_inc_unused
    assign inc_unused[index] = USED[index] ? 1'b0 : ^i_inc[index];
  end
  assign unused_inc = ^inc_unused;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked over the whole array at module level, because Verilator 5.052
  // mixes up $past inside generate loops.
  logic [NCNT-1:0][CNT_W-1:0] count_all;

  function automatic logic counts_follow(logic [NCNT-1:0][CNT_W-1:0] previous,
                                         logic [NCNT-1:0][CNT_W-1:0] current,
                                         logic [NCNT-1:0][INC_W-1:0] inc, logic clear);
    logic [CNT_W-1:0] expected;
    longint unsigned total;
    counts_follow = 1'b1;
    for (int index = 0; index < NCNT; index++) begin
      total = longint'(previous[index]) + longint'(inc[index]);
      if (!USED[index]) begin
        expected = '0;
      end else if (clear) begin
        expected = CNT_W'(inc[index]);
      end else if (total > longint'({CNT_W{1'b1}})) begin
        expected = '1;
      end else begin
        expected = CNT_W'(total);
      end
      if (current[index] != expected) begin
        counts_follow = 1'b0;
      end
    end
  endfunction

  for (genvar index = 0; index < NCNT; index++) begin : g_count_all
    assign count_all[index] = count[index];
  end

  // verilog_format: off
  a_counts_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> counts_follow($past(count_all), count_all, $past(i_inc), $past(i_clear)))
  else $error("igz_regs_cnt: a counter moved other than by its increment, clear or saturation");
  a_index_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(i_rd_index));
  // verilog_format: on
`endif

endmodule
