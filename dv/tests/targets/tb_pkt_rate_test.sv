// The packet-rate bench at the test build.
module tb_pkt_rate_test;

  tb_pkt_rate #(
      .NCHAN  (32),
      .NDM_MAX(64)
  ) u_bench ();

endmodule
