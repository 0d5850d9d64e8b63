// ==========================================================================
// EXPECTED MAP, FROM THE INTERFACE SPECIFICATION
// ==========================================================================
localparam logic [1:0] OKAY = 2'b00;
localparam logic [1:0] SLVERR = 2'b10;
localparam logic [1:0] DECERR = 2'b11;

localparam logic [11:0] A_ID = 12'h000;
localparam logic [11:0] A_BUILD = 12'h004;
localparam logic [11:0] A_CTRL = 12'h008;
localparam logic [11:0] A_STATUS = 12'h00C;
localparam logic [11:0] A_IRQ_STATUS = 12'h010;
localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
localparam logic [11:0] A_MAX_DELAY = 12'h018;
localparam logic [11:0] A_IRQ_BEAM = 12'h01C;
localparam logic [11:0] A_BEAM_SEL = 12'h020;
localparam logic [11:0] A_NDM = 12'h040;
localparam logic [11:0] A_DM0 = 12'h044;
localparam logic [11:0] A_DECIM = 12'h048;
localparam logic [11:0] A_NORM = 12'h04C;
localparam logic [11:0] A_DEAD_PLAN = 12'h050;
localparam logic [11:0] A_SK = 12'h054;
localparam logic [11:0] A_SK_BOUNDS = 12'h058;
localparam logic [11:0] A_RFI = 12'h05C;
localparam logic [11:0] A_SNR = 12'h060;
localparam logic [11:0] A_SNR_FLOOR = 12'h064;
localparam logic [11:0] A_CLUS = 12'h068;
localparam logic [11:0] A_SPAN = 12'h06C;
localparam logic [11:0] A_STORM = 12'h070;
localparam logic [11:0] A_MASK = 12'h080;
localparam logic [11:0] A_FE_GAP = 12'h0A0;
localparam logic [11:0] A_FE_PERIOD = 12'h0A4;
localparam logic [11:0] A_FE_TIMEOUT = 12'h0A8;
localparam logic [11:0] A_FE_DST_IP = 12'h0AC;
localparam logic [11:0] A_FE_DST_PORT = 12'h0B0;
localparam logic [11:0] A_DEAD = 12'h0C0;
localparam logic [11:0] A_SKFLAG = 12'h0E0;
localparam logic [11:0] A_CNT = 12'h100;
localparam logic [11:0] A_BEAM_CNT = 12'h200;
localparam logic [11:0] A_COEF = 12'h400;
localparam logic [11:0] A_PLAN_TIERS = 12'h800;  // TIERS > 1 only, as the rest of the tier block

// A legal plan's words after NDM and DM0: the reset values
localparam int unsigned NPLAN_WORDS = 8;
localparam logic [11:0] PLAN_ADDR[NPLAN_WORDS] = '{A_DECIM, A_NORM, A_SK, A_SK_BOUNDS, A_CLUS, A_SPAN, A_STORM, A_SNR};
localparam logic [31:0] PLAN_DATA[NPLAN_WORDS] = '{
    32'd1, 32'h3000_0006, 32'h0000_0008, 32'hFFFF_0000, 32'h0004_0008, 32'd256, 32'h0004_0040, 32'h0604_0800
};

// ==========================================================================
// BUS
// ==========================================================================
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

// ==========================================================================
// REGISTER BLOCK
// ==========================================================================
// The including bench declares fe_ev, clus_ev, dead and sk_flags, whose
// types differ with the beams
logic                   rst_n;
logic                   irq;
plan_t                  plan;
logic       [NCHAN-1:0] mask;
fe_cfg_t                fe_cfg;
logic                   plan_pending;
logic                   plan_active;
logic                   plan_taken;
logic                   plan_done;
logic                   coef_rd_en;
chan_t                  coef_rd_addr;
coef_t                  coef_rd_data;
pkt_ev_t                pkt_ev;
norm_ev_t               norm_ev;
rfi_ev_t                rfi_ev;
dd_ev_t                 dd_ev;
snr_ev_t                snr_ev;
logic       [BEAMS-1:0] storm;
logic [BEAMS*TIERS-1:0] blank;

igz_regs #(
    .NCHAN  (NCHAN),
    .NDM_MAX(NDM_MAX),
    .BEAMS  (BEAMS),
    .TIERS  (TIERS)
) dut (
    .i_clk         (i_clk),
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
    .o_plan        (plan),
    .o_mask        (mask),
    .o_fe_cfg      (fe_cfg),
    .o_plan_pending(plan_pending),
    .o_plan_active (plan_active),
    .i_plan_taken  (plan_taken),
    .i_plan_done   (plan_done),
    .i_coef_rd_en  (coef_rd_en),
    .i_coef_rd_addr(coef_rd_addr),
    .o_coef_rd_data(coef_rd_data),
    .i_fe_ev       (fe_ev),
    .i_pkt_ev      (pkt_ev),
    .i_norm_ev     (norm_ev),
    .i_rfi_ev      (rfi_ev),
    .i_dd_ev       (dd_ev),
    .i_snr_ev      (snr_ev),
    .i_clus_ev     (clus_ev),
    .i_dead        (dead),
    .i_sk_flags    (sk_flags),
    .i_storm       (storm),
    .i_blank       (blank)
);

// Stimulus changes on the falling edge, as the bus model drives. Cycle
// numbers are those of u_axil: a signal driven at the falling edge where
// u_axil.cycle is C is seen by the DUT in cycle C.
igz_tb_axil_master u_axil (
    .i_clk    (i_clk),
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

// ==========================================================================
// CHECKING
// ==========================================================================
int errors = 0;
string test_name = "";

assign o_errors = errors;

function automatic void fail(string msg);
  errors++;
  $display("ERROR: [NCHAN=%0d BEAMS=%0d TIERS=%0d] %s: %s (cycle %0d)", NCHAN, BEAMS, TIERS, test_name, msg,
           u_axil.cycle);
endfunction

function automatic void check32(string what, logic [31:0] got, logic [31:0] exp);
  if (got !== exp) begin
    fail($sformatf("%s: got 0x%08x, expected 0x%08x", what, got, exp));
  end
endfunction

task automatic tick(int n = 1);
  repeat (n) @(negedge i_clk);
endtask

// ==========================================================================
// AXI4-LITE ACCESSES
// ==========================================================================
task automatic axil_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          input int aw_delay, input int w_delay, output logic [1:0] resp);
  u_axil.write_skew(addr, data, strb, w_delay - aw_delay, resp);
endtask

task automatic axil_read(input logic [11:0] addr, input int ar_delay, output logic [31:0] data,
                         output logic [1:0] resp);
  u_axil.send_ar(addr, ar_delay);
  u_axil.take_r(data, resp);
endtask

task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [1:0] exp_resp = OKAY,
                  input logic [3:0] strb = 4'hF);
  logic [1:0] resp;
  axil_write(addr, data, strb, 0, 0, resp);
  if (resp !== exp_resp) begin
    fail($sformatf("write 0x%03x: response %0d, expected %0d", addr, resp, exp_resp));
  end
endtask

task automatic rd_resp(input logic [11:0] addr, output logic [31:0] data, input logic [1:0] exp_resp = OKAY);
  logic [1:0] resp;
  axil_read(addr, 0, data, resp);
  if (resp !== exp_resp) begin
    fail($sformatf("read 0x%03x: response %0d, expected %0d", addr, resp, exp_resp));
  end
endtask

task automatic rd(input logic [11:0] addr, output logic [31:0] data);
  rd_resp(addr, data);
endtask

task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp, input string what = "");
  logic [31:0] data;
  rd_resp(addr, data);
  check32($sformatf("read 0x%03x %s", addr, what), data, exp);
endtask
