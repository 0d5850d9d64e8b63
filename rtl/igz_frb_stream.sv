// Stream-input variant of the burst search: the stream front end and the search core.
module igz_frb_stream
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = FULL_NCHAN,
    parameter int unsigned NDM_MAX = FULL_NDM,
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // HOST
    input  logic               i_axil_awvalid,
    output logic               o_axil_awready,
    input  logic [ ADDR_W-1:0] i_axil_awaddr,
    input  logic [        2:0] i_axil_awprot,
    input  logic               i_axil_wvalid,
    output logic               o_axil_wready,
    input  logic [       31:0] i_axil_wdata,
    input  logic [        3:0] i_axil_wstrb,
    output logic               o_axil_bvalid,
    input  logic               i_axil_bready,
    output logic [        1:0] o_axil_bresp,
    input  logic               i_axil_arvalid,
    output logic               o_axil_arready,
    input  logic [ ADDR_W-1:0] i_axil_araddr,
    input  logic [        2:0] i_axil_arprot,
    output logic               o_axil_rvalid,
    input  logic               i_axil_rready,
    output logic [       31:0] o_axil_rdata,
    output logic [        1:0] o_axil_rresp,
    output logic               o_irq,
    // SPECTRA
    input  logic               i_spec_tvalid,
    output logic               o_spec_tready,
    input  logic [       63:0] i_spec_tdata,
    input  logic               i_spec_tlast,
    input  logic [COUNT_W+((BEAMS>1)?BEAM_W:0)-1:0] i_spec_tuser,
    // CANDIDATES
    output logic               o_cand_tvalid,
    input  logic               i_cand_tready,
    output logic [       63:0] o_cand_tdata,
    output logic               o_cand_tlast,
    output logic [  BEAMS-1:0] o_trig
);

  logic    spec_valid;
  logic    spec_ready;
  spec_t   spec;
  fe_ev_t  [BEAMS-1:0] fe_ev;
  pkt_ev_t pkt_ev;
  fe_cfg_t fe_cfg;
  plan_t   plan;
  logic    plan_active;
  logic    [BEAMS-1:0] trig_pending;
  logic    [BEAMS-1:0] beam_ready;

  // FRONT END
  igz_srx #(
      .NCHAN(NCHAN),
      .BEAMS(BEAMS)
  ) u_srx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_spec_tvalid (i_spec_tvalid),
      .o_spec_tready (o_spec_tready),
      .i_spec_tdata  (i_spec_tdata),
      .i_spec_tlast  (i_spec_tlast),
      .i_spec_tuser  (i_spec_tuser),
      .i_fe_cfg      (fe_cfg),
      .i_plan        (plan),
      .i_plan_active (plan_active),
      .i_trig_pending(trig_pending),
      .i_beam_ready  (beam_ready),
      .o_spec_valid  (spec_valid),
      .i_spec_ready  (spec_ready),
      .o_spec        (spec),
      .o_ev          (fe_ev)
  );

  assign pkt_ev = '0;

  // SEARCH CORE
  igz_core #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
      .BEAMS  (BEAMS),
      .TIERS  (TIERS)
  ) u_core (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq),
      .i_spec_valid  (spec_valid),
      .o_spec_ready  (spec_ready),
      .i_spec        (spec),
      .o_beam_ready  (beam_ready),
      .i_fe_ev       (fe_ev),
      .i_pkt_ev      (pkt_ev),
      .o_fe_cfg      (fe_cfg),
      .o_plan        (plan),
      .o_plan_active (plan_active),
      .o_trig_pending(trig_pending),
      .o_cand_tvalid (o_cand_tvalid),
      .i_cand_tready (i_cand_tready),
      .o_cand_tdata  (o_cand_tdata),
      .o_cand_tlast  (o_cand_tlast),
      .o_trig        (o_trig)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset is synchronous, so the readies fall at the first edge of reset and
  // may still be high in the cycle before it.
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_spec_tready && !o_axil_awready
      && !o_axil_wready && !o_axil_arready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !(i_spec_tvalid && o_spec_tready)
      && !(i_axil_awvalid && o_axil_awready) && !(i_axil_wvalid && o_axil_wready)
      && !(i_axil_arvalid && o_axil_arready));
  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_tvalid && !i_cand_tready |=> o_cand_tvalid && $stable(
      o_cand_tdata
  ) && $stable(
      o_cand_tlast
  ));
  a_spec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_spec_tvalid && !o_spec_tready |=> i_spec_tvalid && $stable(
      i_spec_tdata
  ) && $stable(
      i_spec_tlast
  ) && $stable(
      i_spec_tuser
  ))
  else $error("igz_frb_stream: spectrum beat changed while waiting for tready");
  a_trig_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig[0] |=> !o_trig[0]);
`endif

endmodule
