// Protocol and reset rules seen at the ports of the top.
module igz_tb_port_checks #(
    parameter bit          FRAME_INPUT = 1'b0,  // packet variant, whose input cannot be stalled
    parameter int unsigned BEAMS       = 1
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_check_en,     // low until the first reset has been applied
    input logic        i_in_tvalid,    // spectrum or frame input
    input logic        i_in_tready,
    input logic        i_cand_tvalid,
    input logic        i_cand_tready,
    input logic [63:0] i_cand_tdata,
    input logic        i_cand_tlast,
    input logic        i_awready,
    input logic        i_wready,
    input logic        i_arready,
    input logic        i_bvalid,
    input logic        i_bready,
    input logic [ 1:0] i_bresp,
    input logic        i_rvalid,
    input logic        i_rready,
    input logic [31:0] i_rdata,
    input logic [ 1:0] i_rresp,
    input logic        i_irq,
    input logic [BEAMS-1:0] i_trig
);

  // The stream input of the four-beam build is never stalled either
  localparam bit ALWAYS_READY = FRAME_INPUT || BEAMS > 1;
  localparam string INPUT_READY = FRAME_INPUT ? "o_frame_tready" : "o_spec_tready";

  int trig_pulses = 0;
  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("port check: %s", text);
  endfunction

  initial
    forever begin
      @(posedge i_clk);
      if (i_check_en && i_rst_n)
        for (int beam = 0; beam < BEAMS; beam++) if (i_trig[beam] === 1'b1) trig_pulses++;
    end

  // ==========================================================================
  // RESET
  // ==========================================================================
  // Reset is synchronous and the readies come from registers, so they fall at
  // the first edge of reset and rise in the second cycle after it.
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_check_en)
    !i_rst_n ##1 !i_rst_n |-> !i_in_tready && !i_awready && !i_wready && !i_arready)
  else
    fail($sformatf(
         "a ready output is high in reset (input, aw, w, ar: %b)",
         $sampled(
             {i_in_tready, i_awready, i_wready, i_arready}
         )
         ));

  a_none_taken_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_check_en)
    !i_rst_n ##1 i_rst_n |-> !i_in_tready && !i_awready && !i_wready && !i_arready)
  else fail("a ready output is high in the first cycle after reset");

  a_outputs_low_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_check_en)
    !i_rst_n |=> !i_cand_tvalid && !i_bvalid && !i_rvalid && !i_irq && i_trig == '0)
  else fail("an output is high after a reset cycle");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_check_en) i_rst_n |-> !$isunknown(
      {
        i_in_tready,
        i_cand_tvalid,
        i_awready,
        i_wready,
        i_arready,
        i_bvalid,
        i_rvalid,
        i_irq,
        i_trig
      }
  ))
  else fail("a control output is unknown out of reset");

  // The frame input also stays low in the first cycle after reset, and is
  // high at every other time because a MAC cannot be held off. The stream
  // input at BEAMS > 1 follows the same rule, dropping what it cannot keep.
  if (ALWAYS_READY) begin : g_frame_ready
    a_frame_ready_late :
    assert property (@(posedge i_clk) disable iff (!i_check_en) $rose(i_rst_n) |-> !i_in_tready)
    else fail({INPUT_READY, " high in the first cycle after reset"});

    a_frame_ready_high :
    assert property (@(posedge i_clk) disable iff (!i_check_en) i_rst_n && $past(
        i_rst_n
    ) |-> i_in_tready)
    else fail({INPUT_READY, " low out of reset"});

    c_frame_first_cycle :
    cover property (@(posedge i_clk) disable iff (!i_check_en) $rose(i_rst_n) && i_in_tvalid);
  end

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n)
    i_cand_tvalid && !i_cand_tready |=> i_cand_tvalid && $stable(
      i_cand_tdata
  ) && $stable(
      i_cand_tlast
  ))
  else fail("candidate beat changed or withdrawn before tready");

  a_cand_known :
  assert property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n)
    i_cand_tvalid |-> !$isunknown(
      {i_cand_tdata, i_cand_tlast}
  ))
  else fail("candidate beat has unknown bits");

  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n)
    i_bvalid && !i_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else fail("write response changed or withdrawn before bready");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n)
    i_rvalid && !i_rready |=> i_rvalid && $stable(
      i_rdata
  ) && $stable(
      i_rresp
  ))
  else fail("read data changed or withdrawn before rready");

  a_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n) (i_bvalid |-> !$isunknown(
      i_bresp
  )) and(i_rvalid |-> !$isunknown(
      {i_rdata, i_rresp}
  )))
  else fail("AXI4-Lite response has unknown bits");

  // ==========================================================================
  // TRIGGER
  // ==========================================================================
  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_trig
    a_trig_one_cycle :
    assert property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n)
      i_trig[beam] |=> !i_trig[beam])
    else fail($sformatf("o_trig[%0d] high for more than one cycle", beam));

    c_trig :
    cover property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n) i_trig[beam]);
  end

  c_cand_stall :
  cover property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n)
    i_cand_tvalid && !i_cand_tready);

  c_input_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_check_en || !i_rst_n)
    i_in_tvalid && !i_in_tready);

endmodule
