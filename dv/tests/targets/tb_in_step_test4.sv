// The in-step bench at the test4 build.
module tb_in_step_test4;

  tb_in_step #(
      .NCHAN  (32),
      .NDM_MAX(128)
  ) u_bench ();

endmodule
