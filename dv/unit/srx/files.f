rtl/igz_pkg.sv
rtl/igz_ram_2p.sv
rtl/igz_fill_limit.sv
rtl/igz_srx_beam.sv
rtl/igz_srx_send.sv
rtl/igz_srx.sv
dv/unit/srx/tb_srx.sv
