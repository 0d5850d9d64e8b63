module fv_regs_cnt_check #(
    parameter  int unsigned            NCNT    = 4,
    parameter  int unsigned            CNT_W   = 4,
    parameter  logic        [NCNT-1:0] USED    = '1,
    parameter  int unsigned            INC_W   = 1,
    localparam int unsigned            INDEX_W = $clog2(NCNT)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [   NCNT-1:0][INC_W-1:0] i_inc,
    input logic                          i_clear,
    input logic                          i_rd_en,
    input logic [INDEX_W-1:0]            i_rd_index
);

  logic [CNT_W-1:0] rd_data;

  igz_regs_cnt #(
      .NCNT (NCNT),
      .CNT_W(CNT_W),
      .USED (USED),
      .INC_W(INC_W)
  ) u_cnt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_inc     (i_inc),
      .i_clear   (i_clear),
      .i_rd_en   (i_rd_en),
      .i_rd_index(i_rd_index),
      .o_rd_data (rd_data)
  );

  // PREVIOUS CYCLE
  // No reset is assumed, so the counters and the read register start from
  // any value and reset may come at any time.
  logic                        started_r = 1'b0;
  logic                        rst_n_r;
  logic [ NCNT-1:0][INC_W-1:0] inc_r;
  logic                        clear_r;
  logic                        rd_en_r;
  logic [CNT_W-1:0]            rd_count_r;  // counter addressed by the read
  logic [ NCNT-1:0][CNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    rst_n_r    <= i_rst_n;
    inc_r      <= i_inc;
    clear_r    <= i_clear;
    rd_en_r    <= i_rd_en;
    rd_count_r <= u_cnt.count[i_rd_index];
    for (int index = 0; index < NCNT; index++) begin
      count_r[index] <= u_cnt.count[index];
    end
  end

  // COUNTER PROPERTIES
  for (genvar index = 0; index < NCNT; index++) begin : g_check
    if (USED[index]) begin : g_used
      logic [CNT_W-1:0] count;
      logic [CNT_W-1:0] previous;
      logic [INC_W-1:0] amount_r;  // increment of the previous cycle
      logic             event_r;
      logic [  CNT_W:0] total;
      logic             over;
      logic             run_r;

      assign count    = u_cnt.count[index];
      assign previous = count_r[index];
      assign amount_r = inc_r[index];
      assign event_r  = (amount_r != '0);
      assign total    = {1'b0, previous} + (CNT_W + 1)'(amount_r);
      assign over     = total[CNT_W];
      assign run_r    = started_r && rst_n_r;

      always_ff @(posedge i_clk) begin
        if (started_r) begin
          a_reset : assert property (rst_n_r || event_r || (count == '0));
          a_reset_increment : assert property (rst_n_r || !event_r || (count == '0));
          a_hold : assert property (!run_r || clear_r || event_r || (count == previous));
          a_increment :
          assert property (!run_r || clear_r || !event_r || over || (count == total[CNT_W-1:0]));
          a_saturate : assert property (!run_r || clear_r || !event_r || !over || (&count));
          a_clear : assert property (!run_r || !clear_r || event_r || (count == '0));
          a_clear_increment :
          assert property (!run_r || !clear_r || !event_r || (count == CNT_W'(amount_r)));
        end
      end

`ifndef FORMAL
      fv_regs_cnt_sva #(
          .CNT_W(CNT_W),
          .INC_W(INC_W)
      ) u_sva (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_inc  (i_inc[index]),
          .i_clear(i_clear),
          .i_count(count)
      );
`endif
    end
  end

  // READ PROPERTY
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      a_read : assert property (!rst_n_r || !rd_en_r || (rd_data == rd_count_r));
    end
  end

`ifndef FORMAL
  logic [CNT_W-1:0] rd_count;

  assign rd_count = u_cnt.count[i_rd_index];

  // verilog_format: off
  a_read_sva :
  assert property (@(posedge i_clk) i_rst_n && i_rd_en |=> rd_data == $past(rd_count))
  else $error("fv_regs_cnt: a read did not return the value before the increment or clear");
  // verilog_format: on
`endif

endmodule

`ifndef FORMAL
module fv_regs_cnt_sva #(
    parameter int unsigned CNT_W = 4,
    parameter int unsigned INC_W = 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [INC_W-1:0] i_inc,
    input logic             i_clear,
    input logic [CNT_W-1:0] i_count
);

  logic           run;
  logic           full;
  logic [CNT_W:0] total;

  assign run   = i_rst_n && !i_clear;
  assign total = {1'b0, i_count} + (CNT_W + 1)'(i_inc);
  assign full  = total[CNT_W];

  // verilog_format: off
  a_reset_sva :
  assert property (@(posedge i_clk) !i_rst_n && (i_inc == '0) |=> i_count == '0)
  else $error("fv_regs_cnt: reset left a counter nonzero");
  a_reset_increment_sva :
  assert property (@(posedge i_clk) !i_rst_n && (i_inc != '0) |=> i_count == '0)
  else $error("fv_regs_cnt: an event in reset was counted");
  a_hold_sva :
  assert property (@(posedge i_clk) run && (i_inc == '0) |=> i_count == $past(i_count))
  else $error("fv_regs_cnt: a counter moved without an event");
  a_increment_sva :
  assert property (@(posedge i_clk) run && (i_inc != '0) && !full |=>
      i_count == $past(total[CNT_W-1:0]))
  else $error("fv_regs_cnt: an increment below saturation was not added");
  a_saturate_sva :
  assert property (@(posedge i_clk) run && (i_inc != '0) && full |=> &i_count)
  else $error("fv_regs_cnt: a saturated counter wrapped");
  a_clear_sva :
  assert property (@(posedge i_clk) i_rst_n && i_clear && (i_inc == '0) |=> i_count == '0)
  else $error("fv_regs_cnt: a clear left a counter nonzero");
  a_clear_increment_sva :
  assert property (@(posedge i_clk) i_rst_n && i_clear && (i_inc != '0) |=>
      i_count == CNT_W'($past(i_inc)))
  else $error("fv_regs_cnt: a clear meeting an increment did not leave it");
  // verilog_format: on

endmodule
`endif

module fv_regs_cnt (
    input logic       i_clk,
    input logic [2:0] i_rst_n,
    input logic [3:0] i_inc_small,
    input logic [1:0] i_inc_full,
    input logic [5:0] i_inc_wide,
    input logic [2:0] i_clear,
    input logic [2:0] i_rd_en,
    input logic [1:0] i_rd_index_small,
    input logic       i_rd_index_full,
    input logic       i_rd_index_wide
);

  // Index 2 holds no counter
  fv_regs_cnt_check #(
      .NCNT (4),
      .CNT_W(4),
      .USED (4'b1011)
  ) u_small (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n[0]),
      .i_inc     (i_inc_small),
      .i_clear   (i_clear[0]),
      .i_rd_en   (i_rd_en[0]),
      .i_rd_index(i_rd_index_small)
  );

  fv_regs_cnt_check #(
      .NCNT (2),
      .CNT_W(32),
      .USED (2'b11)
  ) u_full (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n[1]),
      .i_inc     (i_inc_full),
      .i_clear   (i_clear[1]),
      .i_rd_en   (i_rd_en[1]),
      .i_rd_index(i_rd_index_full)
  );

  // Increments of up to seven in a cycle, the events of several beams
  fv_regs_cnt_check #(
      .NCNT (2),
      .CNT_W(6),
      .USED (2'b11),
      .INC_W(3)
  ) u_wide (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n[2]),
      .i_inc     (i_inc_wide),
      .i_clear   (i_clear[2]),
      .i_rd_en   (i_rd_en[2]),
      .i_rd_index(i_rd_index_wide)
  );

endmodule
