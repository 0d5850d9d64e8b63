module fv_clus_trig
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_hit_valid,
    input hit_t            i_hit,
    input logic            i_batch_valid,
    input batch_ev_t       i_batch,
    input plan_t           i_plan,
    input logic            i_cand_tready,
    input logic      [4:0] i_fire_num
);

  localparam int unsigned TRIG_ROOM = 255;  // pending firings the 8-bit counter holds

  logic                 cand_tvalid;
  logic     [     63:0] cand_tdata;
  logic                 cand_tlast;
  logic     [BEAMS-1:0] trig;
  logic     [BEAMS-1:0] trig_pending;
  logic                 plan_done;
  logic     [BEAMS-1:0] storm;
  clus_ev_t [BEAMS-1:0] ev;
  beam_t                fire_beam;

  // Firings belong to the beam being swept
  assign fire_beam = u_clus.beam_now;

  igz_clus #(
      .BEAMS(BEAMS)
  ) u_clus (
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
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    assume property (started_r || !i_rst_n);
  end

  // One model per beam. The firings of a cycle count for the beam being swept.
  for (genvar b = 0; b < BEAMS; b++) begin : g_beam
    logic       fire_here;
    logic [4:0] fire_num;
    logic [8:0] pending_r;  // firings not yet seen on o_trig[b]
    logic       trig_last_r;
    logic       owed_r;
    logic       reset_last_r;

    assign fire_here = (BEAMS == 1) || (fire_beam == beam_t'(b));
    assign fire_num  = fire_here ? i_fire_num : '0;

    always_ff @(posedge i_clk) begin
      trig_last_r  <= trig[b];
      owed_r       <= i_rst_n && !trig[b] && (pending_r != '0);
      reset_last_r <= !i_rst_n;
      if (!i_rst_n) begin
        pending_r <= '0;
      end else begin
        pending_r <= pending_r + 9'(fire_num) - 9'(trig[b]);
      end
    end

    // ENVIRONMENT
    // The firings held at once never exceed the counter, which the unit
    // itself asserts. The table's firing rate is left to simulation.
    always_ff @(posedge i_clk) begin
      assume property (!i_rst_n || (pending_r + 9'(fire_num) <= 9'(TRIG_ROOM)));
    end

    // PROPERTIES
    always_ff @(posedge i_clk) begin
      if (started_r) begin
        a_no_spare : assert property (!trig[b] || (pending_r != '0));
        a_spaced : assert property (!(trig_last_r && trig[b]));
        a_progress : assert property (!owed_r || trig[b]);
        a_reset : assert property (!reset_last_r || !trig[b]);
        a_event : assert property (ev[b].trigger == trig[b]);
        // Each pulse owed is either counted or on o_trig now, which makes
        // the others inductive
        a_owed :
        assert property (!i_rst_n || (pending_r == 9'(u_clus.trig_count_r[b]) + 9'(trig[b])));
      end
    end
  end

endmodule
