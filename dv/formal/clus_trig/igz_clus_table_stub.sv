module igz_clus_table
  import igz_pkg::*;
#(
    parameter int unsigned BEAMS = 1,
    parameter int unsigned TIERS = 1,
    localparam int unsigned POS_W = (TIERS > 1) ? TRIAL_POS_W : DM_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic  [     7:0] i_w,
    input  logic  [DM_W-1:0] i_dmwin,
    input  logic  [    15:0] i_span_max,
    input  logic  [TIERS-1:0] i_bounded,
    input  logic  [TIERS-1:0][POS_W+1:0] i_reach,
    output logic             o_ready,
    input  logic             i_hit_valid,
    input  hit_t             i_hit,
    input  logic [POS_W-1:0] i_hit_pos,
    input  logic             i_end_valid,
    input  time_t [TIERS-1:0] i_end_time,
    output logic             o_idle,
    input  logic             i_swap_valid,
    input  beam_t            i_swap_beam,
    input  beam_t            i_swap_bank,
    output logic             o_close_valid,
    output rec_t             o_close_rec,
    output time_t            o_close_time,
    output logic [POS_W-1:0] o_close_pos,
    output logic             o_open,
    output logic  [     4:0] o_fire_num,
    output logic [BEAMS-1:0] o_unfired,
    output logic             o_min_valid,
    output time_t            o_min_first,
    output logic             o_settled
);

  // The harness drives the firings itself, because a hierarchical read of an
  // undriven net gets a free value of its own in the proof.
  assign o_fire_num = fv_clus_trig.i_fire_num;

endmodule
