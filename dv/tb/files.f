+incdir+dv/tests/regs
dv/tb/igz_tb_pkg.sv
dv/tb/igz_tb_spec_src.sv
dv/tb/igz_tb_frame_src.sv
dv/tb/igz_tb_axil_master.sv
dv/tb/igz_tb_cand_sink.sv
dv/tb/igz_tb_scoreboard.sv
dv/tb/igz_tb_port_checks.sv
dv/tb/igz_tb_harness.sv
dv/tb/tb_top.sv
