// Reset of the synthesized top from unknown register and RAM contents.
module tb_gls_reset
  import igz_pkg::*;
#(
    parameter int unsigned NCHAN   = TEST_NCHAN,
`ifdef IGZ_BEAMS4
    parameter int unsigned NDM_MAX = TEST4_NDM,
    parameter int unsigned BEAMS   = 4
`elsif IGZ_TIERS4
    parameter int unsigned NDM_MAX = TEST_NDM,
    parameter int unsigned BEAMS   = 1,
    parameter int unsigned TIERS   = 4
`else
    parameter int unsigned NDM_MAX = TEST_NDM,
    parameter int unsigned BEAMS   = 1
`endif
);

  localparam int RESET_CYCLES = 10;
  localparam int WATCH_CYCLES = 4000;
  localparam int CONTROLS = 8 + BEAMS;  // o_trig has a bit per beam
  localparam int DATA_BITS = 64 + 32 + 2 + 2 + 1;  // tdata, rdata, bresp, rresp, tlast
`ifdef IGZ_VARIANT_PKT
  localparam string INPUT_READY = "o_frame_tready";
`else
  localparam string INPUT_READY = "o_spec_tready";
`endif

  igz_tb_harness #(
      .NCHAN  (NCHAN),
      .NDM_MAX(NDM_MAX),
`ifdef IGZ_TIERS4
      .TIERS  (TIERS),
`endif
      .BEAMS  (BEAMS)
  ) u_harness ();

  // CONTROL OUTPUTS
  logic [CONTROLS-1:0] control;
  string control_name[CONTROLS];

  initial begin
    control_name[0] = INPUT_READY;
    control_name[1] = "o_axil_awready";
    control_name[2] = "o_axil_wready";
    control_name[3] = "o_axil_arready";
    control_name[4] = "o_axil_bvalid";
    control_name[5] = "o_axil_rvalid";
    control_name[6] = "o_cand_tvalid";
    control_name[7] = "o_irq";
    for (int beam = 0; beam < int'(BEAMS); beam++)
      control_name[8+beam] = (BEAMS > 1) ? $sformatf("o_trig[%0d]", beam) : "o_trig";
  end

  assign control = {
    u_harness.trig,
    u_harness.irq,
    u_harness.cand_tvalid,
    u_harness.rvalid,
    u_harness.bvalid,
    u_harness.arready,
    u_harness.wready,
    u_harness.awready,
    u_harness.in_tready
  };

  // Data outputs are reported but not judged, as they mean nothing without their valid.
  function automatic int unknown_data_bits();
    logic [DATA_BITS-1:0] data;
    int count;
    data = {
      u_harness.cand_tdata, u_harness.rdata, u_harness.bresp, u_harness.rresp, u_harness.cand_tlast
    };
    count = 0;
    foreach (data[i]) if ($isunknown(data[i])) count++;
    return count;
  endfunction

  // START STATE
  initial begin
    int unknown;
    #1;
    unknown = 0;
    foreach (control[i]) if ($isunknown(control[i])) unknown++;
    $display("before the first clock edge, %0d of %0d control outputs unknown", unknown, CONTROLS);
  end

  // WATCH AFTER RESET
  initial begin
    logic [CONTROLS-1:0] at_release;
    int                  first_unknown[CONTROLS];
    int                  errors;
    errors = 0;
    foreach (first_unknown[i]) first_unknown[i] = -1;

    u_harness.apply_reset(RESET_CYCLES);
    at_release = control;
    $display("reset released after %0d cycles, %0d data output bits unknown", RESET_CYCLES,
             unknown_data_bits());

    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      foreach (first_unknown[i]) begin
        if (first_unknown[i] < 0 && $isunknown(control[i])) first_unknown[i] = cycle;
      end
      @(negedge u_harness.clk);
    end

    foreach (control_name[i]) begin
      if (first_unknown[i] < 0)
        $display(
            "%s: %b at release, known for %0d cycles", control_name[i], at_release[i], WATCH_CYCLES
        );
      else begin
        errors++;
        $display("%s: %b at release, unknown %0d cycles after it", control_name[i], at_release[i],
                 first_unknown[i]);
      end
    end
    $display("%0d data output bits unknown after %0d cycles", unknown_data_bits(), WATCH_CYCLES);

    errors += u_harness.u_checks.errors;
    if (errors > 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
