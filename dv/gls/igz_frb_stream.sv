// Stream top over its synthesized netlist, for the gate-level benches.
module igz_frb_stream
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = TEST_NCHAN,
    parameter int unsigned NDM_MAX = TEST_NDM,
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

  // The netlist is synthesized at the test build of its beam and tier counts
  // (test, test4 or testt), and its parameters are fixed.
  localparam int unsigned NDM_BUILT = (BEAMS > 1) ? TEST4_NDM : TEST_NDM;
`ifdef IGZ_TIERS4
  localparam int unsigned TIERS_BUILT = 4;
`else
  localparam int unsigned TIERS_BUILT = 1;
`endif

  initial
    if (NCHAN != TEST_NCHAN || NDM_MAX != NDM_BUILT || TIERS != TIERS_BUILT)
      $fatal(
          1,
          "netlist is the %0d/%0d build at %0d tiers, bench asks for %0d/%0d at %0d tiers",
          TEST_NCHAN,
          NDM_BUILT,
          TIERS_BUILT,
          NCHAN,
          NDM_MAX,
          TIERS
      );

  igz_frb_stream_gates u_gates (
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
      .i_spec_tvalid (i_spec_tvalid),
      .o_spec_tready (o_spec_tready),
      .i_spec_tdata  (i_spec_tdata),
      .i_spec_tlast  (i_spec_tlast),
      .i_spec_tuser  (i_spec_tuser),
      .o_cand_tvalid (o_cand_tvalid),
      .i_cand_tready (i_cand_tready),
      .o_cand_tdata  (o_cand_tdata),
      .o_cand_tlast  (o_cand_tlast),
      .o_trig        (o_trig)
  );

endmodule
