module fv_clus_trig
  import igz_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_hit_valid,
    input hit_t        i_hit,
    input logic        i_batch_valid,
    input batch_ev_t   i_batch,
    input plan_t       i_plan,
    input logic        i_cand_tready,
    input logic [ 4:0] i_fire_num
);

  localparam int unsigned TRIG_ROOM = 255;  // pending firings the 8-bit counter holds

  logic        cand_tvalid;
  logic [63:0] cand_tdata;
  logic        cand_tlast;
  logic        trig;
  logic        trig_pending;
  logic        plan_done;
  logic        storm;
  clus_ev_t    ev;

  igz_clus u_clus (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hit_valid   (i_hit_valid),
      .i_hit         (i_hit),
      .i_batch_valid (i_batch_valid),
      .i_batch       (i_batch),
      .i_plan        (i_plan),
      .o_cand_tvalid (cand_tvalid),
      .i_cand_tready (i_cand_tready),
      .o_cand_tdata  (cand_tdata),
      .o_cand_tlast  (cand_tlast),
      .o_trig        (trig),
      .o_trig_pending(trig_pending),
      .o_plan_done   (plan_done),
      .o_storm       (storm),
      .o_ev          (ev)
  );

  // FIRING MODEL
  logic       started_r = 1'b0;
  logic [8:0] pending_r;  // firings not yet seen on o_trig
  logic       trig_last_r;
  logic       owed_r;
  logic       reset_last_r;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    trig_last_r  <= trig;
    owed_r       <= i_rst_n && !trig && (pending_r != '0);
    reset_last_r <= !i_rst_n;
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + 9'(i_fire_num) - 9'(trig);
    end
  end

  // ENVIRONMENT
  // The firings held at once never exceed the counter, which the unit
  // itself asserts. The table's firing rate is left to simulation.
  always_ff @(posedge i_clk) begin
    assume property (started_r || !i_rst_n);
    assume property (!i_rst_n || (pending_r + 9'(i_fire_num) <= 9'(TRIG_ROOM)));
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      a_no_spare : assert property (!trig || (pending_r != '0));
      a_spaced : assert property (!(trig_last_r && trig));
      a_progress : assert property (!owed_r || trig);
      a_reset : assert property (!reset_last_r || !trig);
      a_event : assert property (ev.trigger == trig);
    end
  end

endmodule
