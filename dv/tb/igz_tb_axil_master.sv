// AXI4-Lite master with one outstanding read and one outstanding write.
module igz_tb_axil_master (
    input  logic        i_clk,
    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [11:0] o_awaddr,
    output logic [ 2:0] o_awprot,
    output logic        o_wvalid,
    input  logic        i_wready,
    output logic [31:0] o_wdata,
    output logic [ 3:0] o_wstrb,
    input  logic        i_bvalid,
    output logic        o_bready,
    input  logic [ 1:0] i_bresp,
    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [11:0] o_araddr,
    output logic [ 2:0] o_arprot,
    input  logic        i_rvalid,
    output logic        o_rready,
    input  logic [31:0] i_rdata,
    input  logic [ 1:0] i_rresp
);

  localparam logic [1:0] RESP_OKAY = 2'd0;

  // Settings are given initial values in their declarations, because the
  // testbench may set them at time 0 before any initial block here has run.
  int     resp_delay_max = 0;  // random wait before bready and rready
  longint cycle;
  longint write_taken_cycle = 0;  // cycle in which the later of AW and W was taken
  longint read_taken_cycle = 0;  // cycle in which AR was taken
  longint aw_taken_cycle = 0;
  longint w_taken_cycle = 0;
  longint b_taken_cycle = 0;
  longint r_taken_cycle = 0;
  int     errors = 0;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_awprot  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_arprot  = '0;
    o_rready  = 1'b0;
  end

  function automatic void fail(string text);
    errors++;
    $error("AXI4-Lite master: %s", text);
  endfunction

  initial cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  task automatic set_resp_delay(input int max_cycles);
    resp_delay_max = max_cycles;
  endtask

  // Tasks start and end on a falling edge and drive with blocking
  // assignments there, as in the spectrum source. A beat offered at the
  // falling edge where cycle is C and taken at once is recorded as taken in
  // cycle C.

  task automatic quiet();
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  endtask

  // ==========================================================================
  // CHANNELS
  // ==========================================================================
  task automatic send_aw(input logic [11:0] addr, input int delay);
    repeat (delay) @(negedge i_clk);
    o_awvalid = 1'b1;
    o_awaddr  = addr;
    o_awprot  = 3'($urandom());
    do @(posedge i_clk); while (i_awready !== 1'b1);
    aw_taken_cycle = cycle;
    if (cycle > write_taken_cycle) write_taken_cycle = cycle;
    @(negedge i_clk);
    o_awvalid = 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay) @(negedge i_clk);
    o_wvalid = 1'b1;
    o_wdata  = data;
    o_wstrb  = strb;
    do @(posedge i_clk); while (i_wready !== 1'b1);
    w_taken_cycle = cycle;
    if (cycle > write_taken_cycle) write_taken_cycle = cycle;
    @(negedge i_clk);
    o_wvalid = 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp);
    repeat ($urandom_range(resp_delay_max)) @(negedge i_clk);
    o_bready = 1'b1;
    do @(posedge i_clk); while (i_bvalid !== 1'b1);
    b_taken_cycle = cycle;
    resp = i_bresp;
    @(negedge i_clk);
    o_bready = 1'b0;
  endtask

  // ==========================================================================
  // ACCESSES
  // ==========================================================================
  // Write with W offered skew cycles after AW (AW after W when negative)
  task automatic write_skew(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input int skew, output logic [1:0] resp);
    write_taken_cycle = 0;
    fork
      send_aw(addr, skew < 0 ? -skew : 0);
      send_w(data, strb, skew > 0 ? skew : 0);
    join
    take_b(resp);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp);
    write_skew(addr, data, 4'hF, 0, resp);
  endtask

  task automatic send_ar(input logic [11:0] addr, input int delay);
    repeat (delay) @(negedge i_clk);
    o_arvalid = 1'b1;
    o_araddr  = addr;
    o_arprot  = 3'($urandom());
    do @(posedge i_clk); while (i_arready !== 1'b1);
    read_taken_cycle = cycle;
    @(negedge i_clk);
    o_arvalid = 1'b0;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp);
    repeat ($urandom_range(resp_delay_max)) @(negedge i_clk);
    o_rready = 1'b1;
    do @(posedge i_clk); while (i_rvalid !== 1'b1);
    r_taken_cycle = cycle;
    data = i_rdata;
    resp = i_rresp;
    @(negedge i_clk);
    o_rready = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    send_ar(addr, 0);
    take_r(data, resp);
  endtask

  // Checked forms, an error for any response but OKAY
  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp !== RESP_OKAY)
      fail($sformatf("write 0x%03h = 0x%08h: response %0d, expected OKAY", addr, data, resp));
  endtask

  task automatic read_ok(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== RESP_OKAY) fail($sformatf("read 0x%03h: response %0d, expected OKAY", addr, resp));
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] data;
    read_ok(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask));
  endtask

endmodule
