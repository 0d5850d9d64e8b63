// Candidate sink with random backpressure and a stall window.
module igz_tb_cand_sink (
    input  logic i_clk,
    output logic o_tready
);

  // Settings are given initial values in their declarations, because the
  // testbench may set them at time 0 before the initial block here has run.
  int     ready_pct = 100;
  int     seed = 1;
  longint stall_left = 0;

  initial o_tready = 1'b0;

  task automatic set_ready(input int pct, input int start_seed);
    ready_pct = pct;
    seed      = start_seed;
  endtask

  // Called on a falling edge: ready is low at the next rising edge and at
  // the cycles - 1 edges after it
  task automatic stall(input longint cycles);
    o_tready   = 1'b0;
    stall_left = cycles;
  endtask

  task automatic resume();
    stall_left = 0;
  endtask

  initial
    forever begin
      @(posedge i_clk);
      if (stall_left > 0) stall_left--;
      if (stall_left > 0) o_tready <= 1'b0;
      else o_tready <= (($random(seed) & 32'h7FFF_FFFF) % 100 < ready_pct);
    end

endmodule
