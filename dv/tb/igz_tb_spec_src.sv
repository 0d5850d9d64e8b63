// Spectrum source for the stream input, one beat at a time.
module igz_tb_spec_src #(
    parameter int unsigned USER_W = 48  // 50 at BEAMS > 1, the beam above the counter
) (
    input  logic              i_clk,
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [      63:0] o_tdata,
    output logic              o_tlast,
    output logic [USER_W-1:0] o_tuser
);

  longint beats_sent = 0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tlast  = 1'b0;
    o_tuser  = '0;
  end

  // Tasks start and end on a falling edge and drive with blocking
  // assignments there. Verilator commits nonblocking writes of one variable
  // from a task called in a loop in the wrong order, so a beat followed at
  // once by the next one lost its valid.

  task automatic quiet();
    o_tvalid = 1'b0;
    o_tlast  = 1'b0;
  endtask

  task automatic wait_cycles(input longint cycles);
    for (longint i = 0; i < cycles; i++) @(negedge i_clk);
  endtask

  // Offer one beat and hold it until it is taken
  task automatic send_beat(input logic [63:0] data, input logic last, input logic [49:0] user);
    o_tvalid = 1'b1;
    o_tdata  = data;
    o_tlast  = last;
    o_tuser  = user[USER_W-1:0];
    do @(posedge i_clk); while (i_tready !== 1'b1);
    beats_sent++;
    @(negedge i_clk);
    quiet();
  endtask

  // One spectrum of random powers, NCHAN/8 beats back to back
  task automatic send_random_spectrum(input int nchan, input logic [47:0] count,
                                      input logic [1:0] beam = 2'd0);
    for (int beat = 0; beat < nchan / 8; beat++) begin
      send_beat({$urandom(), $urandom()}, beat == nchan / 8 - 1, beat == 0 ? {beam, count} : 50'h0);
    end
  endtask

endmodule
