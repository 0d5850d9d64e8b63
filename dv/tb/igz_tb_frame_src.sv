// Ethernet frame source for the packet input, one beat at a time.
module igz_tb_frame_src (
    input  logic        i_clk,
    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [63:0] o_tdata,
    output logic [ 7:0] o_tkeep,
    output logic        o_tlast,
    output logic        o_tuser
);

  localparam int IP_START = 14;
  localparam int IP_WORDS = 10;
  localparam logic [31:0] PAYLOAD_MAGIC = 32'h4947_5A50;
  localparam logic [31:0] SOURCE_IP = 32'h0A00_0001;
  localparam logic [15:0] SOURCE_PORT = 16'd4660;
  localparam logic [31:0] DST_IP = '0;  // reset values of FE_DST_IP and FE_DST_PORT
  localparam logic [15:0] DST_PORT = '0;

  typedef byte unsigned frame_bytes_t[$];
  typedef byte unsigned powers_t[];

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tkeep  = '0;
    o_tlast  = 1'b0;
    o_tuser  = 1'b0;
  end

  // Tasks start and end on a falling edge and drive with blocking
  // assignments there, as in the spectrum source.

  task automatic quiet();
    o_tvalid = 1'b0;
    o_tlast  = 1'b0;
    o_tuser  = 1'b0;
  endtask

  task automatic wait_cycles(input longint cycles);
    for (longint i = 0; i < cycles; i++) @(negedge i_clk);
  endtask

  // Offer one beat and hold it until it is taken
  task automatic send_beat(input logic [63:0] data, input logic [7:0] keep, input logic last,
                           input logic user);
    o_tvalid = 1'b1;
    o_tdata  = data;
    o_tkeep  = keep;
    o_tlast  = last;
    o_tuser  = user;
    do @(posedge i_clk); while (i_tready !== 1'b1);
    @(negedge i_clk);
    quiet();
  endtask

  // A whole frame, beats back to back, first byte in bits 7:0
  task automatic send_frame(input frame_bytes_t frame);
    int beats;
    logic [63:0] data;
    logic [7:0] keep;
    beats = (frame.size() + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      data = '0;
      keep = '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * beat + lane < frame.size()) begin
          data[8*lane+:8] = frame[8*beat+lane];
          keep[lane] = 1'b1;
        end
      end
      send_beat(data, keep, beat == beats - 1, 1'b0);
    end
  endtask

  // ==========================================================================
  // FRAME BUILDER
  // ==========================================================================
  function automatic void put16(ref frame_bytes_t frame, input logic [15:0] value);
    frame.push_back(value[15:8]);
    frame.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref frame_bytes_t frame, input logic [31:0] value);
    put16(frame, value[31:16]);
    put16(frame, value[15:0]);
  endfunction

  // Ones' complement of the ones' complement sum of the IPv4 header words
  function automatic logic [15:0] ip_checksum(ref frame_bytes_t frame);
    logic [31:0] sum;
    sum = 0;
    for (int word = 0; word < IP_WORDS; word++) begin
      sum += {frame[IP_START+2*word], frame[IP_START+2*word+1]};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return ~sum[15:0];
  endfunction

  // A valid spectrum packet
  function automatic frame_bytes_t spectrum_frame(input int nchan, input logic [47:0] count,
                                                  input powers_t powers,
                                                  input logic [7:0] beam = 8'd0);
    frame_bytes_t frame;
    logic [15:0] checksum;

    // Ethernet
    put32(frame, 32'h0200_0000);
    put16(frame, 16'h0001);
    put32(frame, 32'h0200_0000);
    put16(frame, 16'h0002);
    put16(frame, 16'h0800);

    // IPv4, DF set and checksum filled in below
    put16(frame, 16'h4500);
    put16(frame, 16'(44 + nchan));
    put16(frame, 16'(count));
    put16(frame, 16'h4000);
    put16(frame, 16'h4011);
    put16(frame, 16'h0000);
    put32(frame, SOURCE_IP);
    put32(frame, DST_IP);
    checksum = ip_checksum(frame);
    frame[IP_START+10] = checksum[15:8];
    frame[IP_START+11] = checksum[7:0];

    // UDP without checksum
    put16(frame, SOURCE_PORT);
    put16(frame, DST_PORT);
    put16(frame, 16'(24 + nchan));
    put16(frame, 16'h0000);

    // Payload header and powers
    put32(frame, PAYLOAD_MAGIC);
    frame.push_back(8'd1);
    frame.push_back(beam);
    put16(frame, 16'(nchan));
    put16(frame, 16'h0000);
    put16(frame, count[47:32]);
    put32(frame, count[31:0]);
    foreach (powers[channel]) frame.push_back(powers[channel]);
    return frame;
  endfunction

  // One packet of random powers
  task automatic send_random_spectrum(input int nchan, input logic [47:0] count,
                                      input logic [1:0] beam = 2'd0);
    powers_t powers;
    powers = new[nchan];
    foreach (powers[channel]) powers[channel] = 8'($urandom());
    send_frame(spectrum_frame(nchan, count, powers, 8'(beam)));
  endtask

endmodule
