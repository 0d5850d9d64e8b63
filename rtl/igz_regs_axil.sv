// AXI4-Lite slave front end of the register block, one read and one write in flight.
module igz_regs_axil
  import igz_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // AXI4-LITE
    input  logic         i_axil_awvalid,
    output logic         o_axil_awready,
    input  addr_t        i_axil_awaddr,
    input  logic  [ 2:0] i_axil_awprot,
    input  logic         i_axil_wvalid,
    output logic         o_axil_wready,
    input  logic  [31:0] i_axil_wdata,
    input  logic  [ 3:0] i_axil_wstrb,
    output logic         o_axil_bvalid,
    input  logic         i_axil_bready,
    output logic  [ 1:0] o_axil_bresp,
    input  logic         i_axil_arvalid,
    output logic         o_axil_arready,
    input  addr_t        i_axil_araddr,
    input  logic  [ 2:0] i_axil_arprot,
    output logic         o_axil_rvalid,
    input  logic         i_axil_rready,
    output logic  [31:0] o_axil_rdata,
    output logic  [ 1:0] o_axil_rresp,
    // WRITE COMMAND
    output logic         o_wr_req,
    output addr_t        o_wr_addr,
    output logic  [31:0] o_wr_data,
    output logic  [ 3:0] o_wr_strb,
    input  logic         i_wr_ack,
    input  logic  [ 1:0] i_wr_resp,
    // READ COMMAND
    output logic         o_rd_start,
    output addr_t        o_rd_addr,
    input  logic         i_rd_done,
    input  logic  [31:0] i_rd_data,
    input  logic  [ 1:0] i_rd_resp
);

  // WRITE CHANNEL STATE
  logic         aw_held_r;
  addr_t        aw_addr_r;
  logic         w_held_r;
  logic  [31:0] w_data_r;
  logic  [ 3:0] w_strb_r;
  logic         bvalid_r;
  logic  [ 1:0] bresp_r;
  logic         aw_take;
  logic         w_take;

  // READ CHANNEL STATE
  logic         rd_busy_r;
  logic         rd_start_r;
  addr_t        ar_addr_r;
  logic         rvalid_r;
  logic  [31:0] rdata_r;
  logic  [ 1:0] rresp_r;
  logic         ar_take;
  logic         live_r;

  // Ready comes from this register, never from the reset pin, to keep the
  // reset net off every output path. It is low in reset and in the first cycle
  // after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign o_axil_awready = live_r && !aw_held_r && !bvalid_r;
  assign o_axil_wready = live_r && !w_held_r && !bvalid_r;
  assign o_axil_arready = live_r && !rd_busy_r;

  assign aw_take = i_axil_awvalid && o_axil_awready;
  assign w_take = i_axil_wvalid && o_axil_wready;
  assign ar_take = i_axil_arvalid && o_axil_arready;

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  assign o_wr_req = aw_held_r && w_held_r;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_wr_strb = w_strb_r;

  assign o_rd_start = rd_start_r;
  assign o_rd_addr = ar_addr_r;

  // ==========================================================================
  // WRITE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_r <= 1'b1;
      end
      if (w_take) begin
        w_held_r <= 1'b1;
      end

      if (i_wr_ack) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        bvalid_r  <= 1'b1;
      end else if (bvalid_r && i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (i_wr_ack) begin
      bresp_r <= i_wr_resp;
    end
  end

  // ==========================================================================
  // READ
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_start_r <= 1'b0;
      rvalid_r   <= 1'b0;
    end else begin
      rd_start_r <= ar_take;
      if (ar_take) begin
        rd_busy_r <= 1'b1;
      end

      if (i_rd_done) begin
        rvalid_r <= 1'b1;
      end else if (rvalid_r && i_axil_rready) begin
        rvalid_r  <= 1'b0;
        rd_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ar_addr_r <= i_axil_araddr;
    end
    if (i_rd_done) begin
      rdata_r <= i_rd_data;
      rresp_r <= i_rd_resp;
    end
  end

  // Protection bits carry no meaning in this block
  logic unused_prot;
  assign unused_prot = ^{i_axil_awprot, i_axil_arprot};

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(i_axil_awaddr))
  else $error("igz_regs_axil: AW dropped or changed before awready");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable({i_axil_wdata, i_axil_wstrb}))
  else $error("igz_regs_axil: W dropped or changed before wready");
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(i_axil_araddr))
  else $error("igz_regs_axil: AR dropped or changed before arready");
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(o_axil_bresp));
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable({o_axil_rdata, o_axil_rresp}));
  a_ready_low_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n ##1 !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);
  a_none_taken_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !aw_take && !w_take && !ar_take);
  a_valid_low_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_axil_bvalid && !o_axil_rvalid);
  a_wr_ack_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_ack |-> o_wr_req && !bvalid_r);
  a_rd_done_needs_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_done |-> rd_busy_r && !rvalid_r);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid_r |-> !aw_held_r && !w_held_r);
  // verilog_format: on
`endif

endmodule
