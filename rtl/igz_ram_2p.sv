// Two-port RAM, one write port with bit mask and one read port, a simulation model or IHP SG13G2 macros.
module igz_ram_2p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    // WRITE PORT
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask,
    // READ PORT
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // Read data appear in the cycle after i_rd_en and hold until the next read.
  // A read of the word written in the same cycle returns undefined data in the
  // macro. The model, which small RAMs also synthesize to, returns the old word
  // rather than X, and an assertion flags the read.

`ifdef IGZ_SRAM_MACROS
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned MACRO_WIDTH = (WIDTH <= 16) ? 16 : 32;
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
      logic [MACRO_ADDR_W-1:0] wr_addr_pad;
      logic [MACRO_ADDR_W-1:0] rd_addr_pad;

      assign wdata_pad   = {{(TILES * MACRO_WIDTH - WIDTH) {1'b0}}, i_wr_data};
      assign wmask_pad   = {{(TILES * MACRO_WIDTH - WIDTH) {1'b0}}, i_wr_mask};
      assign wr_addr_pad = MACRO_ADDR_W'(i_wr_addr);
      assign rd_addr_pad = MACRO_ADDR_W'(i_rd_addr);
      assign o_rd_data   = rdata_pad[WIDTH-1:0];

      for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_wmask;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        logic [MACRO_WIDTH-1:0] unused_rdata;
        assign tile_wdata = wdata_pad[tile*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_wmask = wmask_pad[tile*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_pad[tile*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        // Port A writes, port B reads
        if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
          RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_wr_en),
              .A_WEN      (i_wr_en),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (unused_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (i_rd_en),
              .B_WEN      (1'b0),
              .B_REN      (i_rd_en),
              .B_ADDR     (rd_addr_pad),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (tile_rdata),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_wr_en),
              .A_WEN      (i_wr_en),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (unused_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (i_rd_en),
              .B_WEN      (1'b0),
              .B_REN      (i_rd_en),
              .B_ADDR     (rd_addr_pad),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (tile_rdata),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
          RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_wr_en),
              .A_WEN      (i_wr_en),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (unused_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (i_rd_en),
              .B_WEN      (1'b0),
              .B_REN      (i_rd_en),
              .B_ADDR     (rd_addr_pad),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (tile_rdata),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512) begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_wr_en),
              .A_WEN      (i_wr_en),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (unused_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (i_rd_en),
              .B_WEN      (1'b0),
              .B_REN      (i_rd_en),
              .B_ADDR     (rd_addr_pad),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (tile_rdata),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_WIDTH == 16) begin : g_1024x16
          RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_wr_en),
              .A_WEN      (i_wr_en),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (unused_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (i_rd_en),
              .B_WEN      (1'b0),
              .B_REN      (i_rd_en),
              .B_ADDR     (rd_addr_pad),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (tile_rdata),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (i_wr_en),
              .A_WEN      (i_wr_en),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_pad),
              .A_DIN      (tile_wdata),
              .A_DLY      (1'b1),
              .A_DOUT     (unused_rdata),
              .A_BM       (tile_wmask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (i_rd_en),
              .B_WEN      (1'b0),
              .B_REN      (i_rd_en),
              .B_ADDR     (rd_addr_pad),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (tile_rdata),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
`endif
    end else begin : g_model
      logic [WIDTH-1:0] mem_r[DEPTH];
      logic [WIDTH-1:0] rdata_r;

      // Plain always: the array is also written by the random start below
      always @(posedge i_clk) begin
        if (i_wr_en) begin
          mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
        end
        if (i_rd_en) begin
          rdata_r <= mem_r[i_rd_addr];
        end
      end

      assign o_rd_data = rdata_r;

`ifndef SYNTHESIS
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

  a_wr_range :
  assert property (@(posedge i_clk) checks_on && i_wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_rd_range :
  assert property (@(posedge i_clk) checks_on && i_rd_en |-> (32'(i_rd_addr) < DEPTH));
  a_no_collision :
  assert property (@(posedge i_clk) checks_on |-> !(i_wr_en && i_rd_en && (i_wr_addr == i_rd_addr)))
  else $error("igz_ram_2p: read and write of word %0d in one cycle", i_rd_addr);
  a_ctrl_known :
  assert property (@(posedge i_clk) checks_on |-> !$isunknown(
      {i_wr_en, i_rd_en}
  ) && (i_wr_en -> !$isunknown(
      i_wr_addr
  )) && (i_rd_en -> !$isunknown(
      i_rd_addr
  )));
`endif

endmodule
