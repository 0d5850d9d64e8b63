// Packet front end: frame parser and reorder window behind the spectrum stream.
module igz_prx
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN = 256,
    parameter int unsigned BEAMS = 1
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // FRAME INPUT
    input  logic           i_frame_tvalid,
    output logic           o_frame_tready,
    input  logic    [63:0] i_frame_tdata,
    input  logic    [ 7:0] i_frame_tkeep,
    input  logic           i_frame_tlast,
    input  logic           i_frame_tuser,
    // SETTINGS
    input  fe_cfg_t        i_fe_cfg,
    input  plan_t          i_plan,
    input  logic           i_plan_active,
    input  logic    [BEAMS-1:0] i_trig_pending,
    /* verilator lint_off UNUSEDSIGNAL */  // credits of norm, constant at BEAMS = 1
    input  logic    [BEAMS-1:0] i_beam_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // SPECTRUM STREAM
    output logic           o_spec_valid,
    input  logic           i_spec_ready,
    output spec_t          o_spec,
    // EVENTS
    output fe_ev_t [BEAMS-1:0] o_fe_ev,
    output pkt_ev_t        o_pkt_ev
);

  localparam int unsigned SLOTS = 16;  // payload slots of each beam
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SLOT_WORDS = NCHAN / 8;
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_WORDS);

  logic                      free_valid;
  logic    [     SLOT_W-1:0] free_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // zero at BEAMS = 1
  beam_t                     beam;
  beam_t                     done_beam;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      claim;
  logic                      wr_valid;
  logic    [SLOT_WORD_W-1:0] wr_word;
  logic    [           63:0] wr_data;
  logic                      done;
  logic                      done_ok;
  logic                      done_claimed;
  count_t                    done_seq;
  pkt_ev_t                   parse_ev;
  logic                      full;

  // PARSER
  igz_prx_parse #(
      .NCHAN(NCHAN),
      .SLOTS(SLOTS),
      .BEAMS(BEAMS)
  ) u_parse (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_tvalid(i_frame_tvalid),
      .o_frame_tready(o_frame_tready),
      .i_frame_tdata (i_frame_tdata),
      .i_frame_tkeep (i_frame_tkeep),
      .i_frame_tlast (i_frame_tlast),
      .i_frame_tuser (i_frame_tuser),
      .i_fe_cfg      (i_fe_cfg),
      .i_free_valid  (free_valid),
      .i_free_slot   (free_slot),
      .o_beam        (beam),
      .o_claim       (claim),
      .o_wr_valid    (wr_valid),
      .o_wr_word     (wr_word),
      .o_wr_data     (wr_data),
      .o_done        (done),
      .o_done_ok     (done_ok),
      .o_done_claimed(done_claimed),
      .o_done_seq    (done_seq),
      .o_done_beam   (done_beam),
      .o_ev          (parse_ev)
  );

  // REORDER WINDOW
  if (BEAMS == 1) begin : g_one_beam
    prx_cfg_t win_cfg;

    igz_prx_settings u_settings (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_fe_cfg(i_fe_cfg),
        .o_cfg   (win_cfg)
    );

    igz_prx_win #(
        .NCHAN(NCHAN),
        .SLOTS(SLOTS)
    ) u_win (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .o_free_valid  (free_valid),
        .o_free_slot   (free_slot),
        .i_claim       (claim),
        .i_wr_valid    (wr_valid),
        .i_wr_word     (wr_word),
        .i_wr_data     (wr_data),
        .i_done        (done),
        .i_done_ok     (done_ok),
        .i_done_claimed(done_claimed),
        .i_done_seq    (done_seq),
        .i_cfg         (win_cfg),
        .i_plan        (i_plan),
        .i_plan_active (i_plan_active),
        .i_trig_pending(i_trig_pending[0]),
        .i_start_ok    (1'b1),
        /* verilator lint_off PINCONNECTEMPTY */  // no arbiter with one beam
        .o_can_start   (),
        .o_start       (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_spec_valid  (o_spec_valid),
        .i_spec_ready  (i_spec_ready),
        .o_spec        (o_spec),
        .o_fe_ev       (o_fe_ev[0]),
        .o_pkt_full    (full)
    );
  end else begin : g_beams
    igz_prx_beams #(
        .NCHAN(NCHAN),
        .BEAMS(BEAMS),
        .SLOTS(SLOTS)
    ) u_beams (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_beam        (beam),
        .o_free_valid  (free_valid),
        .o_free_slot   (free_slot),
        .i_claim       (claim),
        .i_wr_valid    (wr_valid),
        .i_wr_word     (wr_word),
        .i_wr_data     (wr_data),
        .i_done        (done),
        .i_done_ok     (done_ok),
        .i_done_claimed(done_claimed),
        .i_done_seq    (done_seq),
        .i_done_beam   (done_beam),
        .i_fe_cfg      (i_fe_cfg),
        .i_plan        (i_plan),
        .i_plan_active (i_plan_active),
        .i_trig_pending(i_trig_pending),
        .i_beam_ready  (i_beam_ready),
        .o_spec_valid  (o_spec_valid),
        .i_spec_ready  (i_spec_ready),
        .o_spec        (o_spec),
        .o_fe_ev       (o_fe_ev),
        .o_pkt_full    (full)
    );
  end

  // EVENTS
  pkt_ev_t win_ev;

  always_comb begin
    win_ev = '0;
    win_ev.full = full;
  end

  assign o_pkt_ev = parse_ev | win_ev;

endmodule
