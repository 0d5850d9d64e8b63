// Top of either variant with its clock, reset, bus models and port checks, shared by the benches.
module igz_tb_harness #(
    parameter int unsigned NCHAN   = 32,
    parameter int unsigned NDM_MAX = 64,
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 1
);

  localparam int HALF_PERIOD = 5;
  localparam int unsigned USER_W = igz_pkg::COUNT_W + ((BEAMS > 1) ? igz_pkg::BEAM_W : 0);

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;
  logic check_en;

`ifdef IGZ_VARIANT_PKT
  logic        frame_tvalid;
  logic        frame_tready;
  logic [63:0] frame_tdata;
  logic [ 7:0] frame_tkeep;
  logic        frame_tlast;
  logic        frame_tuser;
`else
  logic        spec_tvalid;
  logic        spec_tready;
  logic [63:0] spec_tdata;
  logic        spec_tlast;
  logic [USER_W-1:0] spec_tuser;
`endif

  // Input handshake of whichever variant is built
  logic        in_tvalid;
  logic        in_tready;
  logic        in_tlast;

  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  logic        irq;
  logic        cand_tvalid;
  logic        cand_tready;
  logic [63:0] cand_tdata;
  logic        cand_tlast;
  logic [BEAMS-1:0] trig;

  // The clock starts low at its declaration rather than in this process. An
  // X to 0 step at time zero would count as a falling edge for a bench
  // process that happened to run first, and move its reset by a cycle.
  initial begin
    rst_n    = 1'b0;
    check_en = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Reset changes on a falling edge, so the DUT sees it low at exactly
  // the given number of rising edges.
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n    = 1'b0;
    check_en = 1'b1;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

`ifdef IGZ_VARIANT_PKT
  assign in_tvalid = frame_tvalid;
  assign in_tready = frame_tready;
  assign in_tlast  = frame_tlast;

  // The single-beam instance passes no BEAMS or TIERS, so that the
  // gate-level wrappers of the single-beam netlists can stand in for the top.
  if (BEAMS == 1 && TIERS == 1) begin : g_one_beam
    igz_frb_pkt #(
        .NCHAN  (NCHAN),
        .NDM_MAX(NDM_MAX)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_axil_awvalid(awvalid),
        .o_axil_awready(awready),
        .i_axil_awaddr (awaddr),
        .i_axil_awprot (awprot),
        .i_axil_wvalid (wvalid),
        .o_axil_wready (wready),
        .i_axil_wdata  (wdata),
        .i_axil_wstrb  (wstrb),
        .o_axil_bvalid (bvalid),
        .i_axil_bready (bready),
        .o_axil_bresp  (bresp),
        .i_axil_arvalid(arvalid),
        .o_axil_arready(arready),
        .i_axil_araddr (araddr),
        .i_axil_arprot (arprot),
        .o_axil_rvalid (rvalid),
        .i_axil_rready (rready),
        .o_axil_rdata  (rdata),
        .o_axil_rresp  (rresp),
        .o_irq         (irq),
        .i_frame_tvalid(frame_tvalid),
        .o_frame_tready(frame_tready),
        .i_frame_tdata (frame_tdata),
        .i_frame_tkeep (frame_tkeep),
        .i_frame_tlast (frame_tlast),
        .i_frame_tuser (frame_tuser),
        .o_cand_tvalid (cand_tvalid),
        .i_cand_tready (cand_tready),
        .o_cand_tdata  (cand_tdata),
        .o_cand_tlast  (cand_tlast),
        .o_trig        (trig)
    );
  end else if (TIERS > 1) begin : g_tiers
    igz_frb_pkt #(
        .NCHAN  (NCHAN),
        .NDM_MAX(NDM_MAX),
        .TIERS  (TIERS)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_axil_awvalid(awvalid),
        .o_axil_awready(awready),
        .i_axil_awaddr (awaddr),
        .i_axil_awprot (awprot),
        .i_axil_wvalid (wvalid),
        .o_axil_wready (wready),
        .i_axil_wdata  (wdata),
        .i_axil_wstrb  (wstrb),
        .o_axil_bvalid (bvalid),
        .i_axil_bready (bready),
        .o_axil_bresp  (bresp),
        .i_axil_arvalid(arvalid),
        .o_axil_arready(arready),
        .i_axil_araddr (araddr),
        .i_axil_arprot (arprot),
        .o_axil_rvalid (rvalid),
        .i_axil_rready (rready),
        .o_axil_rdata  (rdata),
        .o_axil_rresp  (rresp),
        .o_irq         (irq),
        .i_frame_tvalid(frame_tvalid),
        .o_frame_tready(frame_tready),
        .i_frame_tdata (frame_tdata),
        .i_frame_tkeep (frame_tkeep),
        .i_frame_tlast (frame_tlast),
        .i_frame_tuser (frame_tuser),
        .o_cand_tvalid (cand_tvalid),
        .i_cand_tready (cand_tready),
        .o_cand_tdata  (cand_tdata),
        .o_cand_tlast  (cand_tlast),
        .o_trig        (trig)
    );
  end else begin : g_beams
    igz_frb_pkt #(
        .NCHAN  (NCHAN),
        .NDM_MAX(NDM_MAX),
        .BEAMS  (BEAMS)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_axil_awvalid(awvalid),
        .o_axil_awready(awready),
        .i_axil_awaddr (awaddr),
        .i_axil_awprot (awprot),
        .i_axil_wvalid (wvalid),
        .o_axil_wready (wready),
        .i_axil_wdata  (wdata),
        .i_axil_wstrb  (wstrb),
        .o_axil_bvalid (bvalid),
        .i_axil_bready (bready),
        .o_axil_bresp  (bresp),
        .i_axil_arvalid(arvalid),
        .o_axil_arready(arready),
        .i_axil_araddr (araddr),
        .i_axil_arprot (arprot),
        .o_axil_rvalid (rvalid),
        .i_axil_rready (rready),
        .o_axil_rdata  (rdata),
        .o_axil_rresp  (rresp),
        .o_irq         (irq),
        .i_frame_tvalid(frame_tvalid),
        .o_frame_tready(frame_tready),
        .i_frame_tdata (frame_tdata),
        .i_frame_tkeep (frame_tkeep),
        .i_frame_tlast (frame_tlast),
        .i_frame_tuser (frame_tuser),
        .o_cand_tvalid (cand_tvalid),
        .i_cand_tready (cand_tready),
        .o_cand_tdata  (cand_tdata),
        .o_cand_tlast  (cand_tlast),
        .o_trig        (trig)
    );
  end
`else
  assign in_tvalid = spec_tvalid;
  assign in_tready = spec_tready;
  assign in_tlast  = spec_tlast;

  // The single-beam instance passes no BEAMS or TIERS, so that the
  // gate-level wrappers of the single-beam netlists can stand in for the top.
  if (BEAMS == 1 && TIERS == 1) begin : g_one_beam
    igz_frb_stream #(
        .NCHAN  (NCHAN),
        .NDM_MAX(NDM_MAX)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_axil_awvalid(awvalid),
        .o_axil_awready(awready),
        .i_axil_awaddr (awaddr),
        .i_axil_awprot (awprot),
        .i_axil_wvalid (wvalid),
        .o_axil_wready (wready),
        .i_axil_wdata  (wdata),
        .i_axil_wstrb  (wstrb),
        .o_axil_bvalid (bvalid),
        .i_axil_bready (bready),
        .o_axil_bresp  (bresp),
        .i_axil_arvalid(arvalid),
        .o_axil_arready(arready),
        .i_axil_araddr (araddr),
        .i_axil_arprot (arprot),
        .o_axil_rvalid (rvalid),
        .i_axil_rready (rready),
        .o_axil_rdata  (rdata),
        .o_axil_rresp  (rresp),
        .o_irq         (irq),
        .i_spec_tvalid (spec_tvalid),
        .o_spec_tready (spec_tready),
        .i_spec_tdata  (spec_tdata),
        .i_spec_tlast  (spec_tlast),
        .i_spec_tuser  (spec_tuser),
        .o_cand_tvalid (cand_tvalid),
        .i_cand_tready (cand_tready),
        .o_cand_tdata  (cand_tdata),
        .o_cand_tlast  (cand_tlast),
        .o_trig        (trig)
    );
  end else if (TIERS > 1) begin : g_tiers
    igz_frb_stream #(
        .NCHAN  (NCHAN),
        .NDM_MAX(NDM_MAX),
        .TIERS  (TIERS)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_axil_awvalid(awvalid),
        .o_axil_awready(awready),
        .i_axil_awaddr (awaddr),
        .i_axil_awprot (awprot),
        .i_axil_wvalid (wvalid),
        .o_axil_wready (wready),
        .i_axil_wdata  (wdata),
        .i_axil_wstrb  (wstrb),
        .o_axil_bvalid (bvalid),
        .i_axil_bready (bready),
        .o_axil_bresp  (bresp),
        .i_axil_arvalid(arvalid),
        .o_axil_arready(arready),
        .i_axil_araddr (araddr),
        .i_axil_arprot (arprot),
        .o_axil_rvalid (rvalid),
        .i_axil_rready (rready),
        .o_axil_rdata  (rdata),
        .o_axil_rresp  (rresp),
        .o_irq         (irq),
        .i_spec_tvalid (spec_tvalid),
        .o_spec_tready (spec_tready),
        .i_spec_tdata  (spec_tdata),
        .i_spec_tlast  (spec_tlast),
        .i_spec_tuser  (spec_tuser),
        .o_cand_tvalid (cand_tvalid),
        .i_cand_tready (cand_tready),
        .o_cand_tdata  (cand_tdata),
        .o_cand_tlast  (cand_tlast),
        .o_trig        (trig)
    );
  end else begin : g_beams
    igz_frb_stream #(
        .NCHAN  (NCHAN),
        .NDM_MAX(NDM_MAX),
        .BEAMS  (BEAMS)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_axil_awvalid(awvalid),
        .o_axil_awready(awready),
        .i_axil_awaddr (awaddr),
        .i_axil_awprot (awprot),
        .i_axil_wvalid (wvalid),
        .o_axil_wready (wready),
        .i_axil_wdata  (wdata),
        .i_axil_wstrb  (wstrb),
        .o_axil_bvalid (bvalid),
        .i_axil_bready (bready),
        .o_axil_bresp  (bresp),
        .i_axil_arvalid(arvalid),
        .o_axil_arready(arready),
        .i_axil_araddr (araddr),
        .i_axil_arprot (arprot),
        .o_axil_rvalid (rvalid),
        .i_axil_rready (rready),
        .o_axil_rdata  (rdata),
        .o_axil_rresp  (rresp),
        .o_irq         (irq),
        .i_spec_tvalid (spec_tvalid),
        .o_spec_tready (spec_tready),
        .i_spec_tdata  (spec_tdata),
        .i_spec_tlast  (spec_tlast),
        .i_spec_tuser  (spec_tuser),
        .o_cand_tvalid (cand_tvalid),
        .i_cand_tready (cand_tready),
        .o_cand_tdata  (cand_tdata),
        .o_cand_tlast  (cand_tlast),
        .o_trig        (trig)
    );
  end
`endif

  // ==========================================================================
  // BUS-FUNCTIONAL MODELS AND CHECKERS
  // ==========================================================================
`ifdef IGZ_VARIANT_PKT
  igz_tb_frame_src u_src (
      .i_clk   (clk),
      .o_tvalid(frame_tvalid),
      .i_tready(frame_tready),
      .o_tdata (frame_tdata),
      .o_tkeep (frame_tkeep),
      .o_tlast (frame_tlast),
      .o_tuser (frame_tuser)
  );
`else
  igz_tb_spec_src #(
      .USER_W(USER_W)
  ) u_src (
      .i_clk   (clk),
      .o_tvalid(spec_tvalid),
      .i_tready(spec_tready),
      .o_tdata (spec_tdata),
      .o_tlast (spec_tlast),
      .o_tuser (spec_tuser)
  );
`endif

  igz_tb_axil_master u_axil (
      .i_clk    (clk),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_awprot (awprot),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .o_arprot (arprot),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  igz_tb_cand_sink u_sink (
      .i_clk   (clk),
      .o_tready(cand_tready)
  );

`ifdef IGZ_VARIANT_PKT
  localparam bit FRAME_INPUT = 1'b1;
`else
  localparam bit FRAME_INPUT = 1'b0;
`endif

  igz_tb_port_checks #(
      .FRAME_INPUT(FRAME_INPUT),
      .BEAMS      (BEAMS)
  ) u_checks (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_check_en   (check_en),
      .i_in_tvalid  (in_tvalid),
      .i_in_tready  (in_tready),
      .i_cand_tvalid(cand_tvalid),
      .i_cand_tready(cand_tready),
      .i_cand_tdata (cand_tdata),
      .i_cand_tlast (cand_tlast),
      .i_awready    (awready),
      .i_wready     (wready),
      .i_arready    (arready),
      .i_bvalid     (bvalid),
      .i_bready     (bready),
      .i_bresp      (bresp),
      .i_rvalid     (rvalid),
      .i_rready     (rready),
      .i_rdata      (rdata),
      .i_rresp      (rresp),
      .i_irq        (irq),
      .i_trig       (trig)
  );

endmodule
