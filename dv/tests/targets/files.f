+incdir+dv/tests/targets
dv/tb/igz_tb_spec_src.sv
dv/tb/igz_tb_frame_src.sv
dv/tb/igz_tb_axil_master.sv
dv/tb/igz_tb_cand_sink.sv
dv/tb/igz_tb_port_checks.sv
dv/tb/igz_tb_harness.sv
dv/tests/targets/tb_occupancy.sv
dv/tests/targets/tb_in_step.sv
dv/tests/targets/tb_in_step_test4.sv
dv/tests/targets/tb_pkt_rate.sv
dv/tests/targets/tb_pkt_rate_test.sv
