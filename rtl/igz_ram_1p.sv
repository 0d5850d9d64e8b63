// Single-port RAM with bit mask, a simulation model or IHP SG13G2 macros.
module igz_ram_1p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  // Read data appear in the cycle after i_en without i_we and hold until the
  // next read. The macros' clock-to-output leaves no room for logic, so every
  // user registers o_rdata before using it.

`ifdef IGZ_SRAM_MACROS
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 :
                                        (DEPTH <= 1024) ? 1024 : 2048;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 256 && WIDTH <= 32) ? 32 : 64;
  localparam int unsigned TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam bit USE_MACRO = (BITS >= 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef IGZ_SRAM_MACROS
      logic [TILES*MACRO_WIDTH-1:0] wdata_pad;
      logic [TILES*MACRO_WIDTH-1:0] wmask_pad;
      logic [TILES*MACRO_WIDTH-1:0] rdata_pad;
      logic [MACRO_ADDR_W-1:0] addr_pad;

      assign wdata_pad = {{(TILES * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
      assign wmask_pad = {{(TILES * MACRO_WIDTH - WIDTH) {1'b0}}, i_wmask};
      assign addr_pad  = MACRO_ADDR_W'(i_addr);
      assign o_rdata   = rdata_pad[WIDTH-1:0];

      for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_wmask;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_pad[tile*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_wmask = wmask_pad[tile*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_pad[tile*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (~i_we),
              .A_ADDR     (addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (tile_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x64
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (~i_we),
              .A_ADDR     (addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (tile_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512) begin : g_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (~i_we),
              .A_ADDR     (addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (tile_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 1024) begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (~i_we),
              .A_ADDR     (addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (tile_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_2048x64
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_en),
              .A_WEN      (i_we),
              .A_REN      (~i_we),
              .A_ADDR     (addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (tile_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
`endif
    end else begin : g_model
      logic [WIDTH-1:0] mem_r[DEPTH];
      logic [WIDTH-1:0] rdata_r;

      // Plain always: the array is also written by the random start below
      always @(posedge i_clk) begin
        if (i_en && i_we) begin
          mem_r[i_addr] <= (mem_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
        end else if (i_en) begin
          rdata_r <= mem_r[i_addr];
        end
      end

      assign o_rdata = rdata_r;

`ifndef SYNTHESIS
      // Contents start random, so nothing can lean on a cleared RAM
      initial begin
        for (int unsigned word = 0; word < DEPTH; word++) begin
          for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
            mem_r[word][bit_index] = 1'($urandom);
          end
        end
      end
`endif
    end
  endgenerate

  // ASSERTIONS
`ifndef SYNTHESIS
  // The first edge still sees the start state, before reset has cleared the
  // enables, so the checks begin after it.
  logic checks_on;

  initial begin
    checks_on = 1'b0;
  end

  always @(posedge i_clk) begin
    checks_on <= 1'b1;
  end

  a_addr_range :
  assert property (@(posedge i_clk) checks_on && i_en |-> (32'(i_addr) < DEPTH))
  else $error("igz_ram_1p: address %0d beyond depth %0d", i_addr, DEPTH);
  a_ctrl_known :
  assert property (@(posedge i_clk) checks_on |-> !$isunknown(
      i_en
  ) && (i_en -> !$isunknown(
      {i_we, i_addr}
  )));
`endif

endmodule
