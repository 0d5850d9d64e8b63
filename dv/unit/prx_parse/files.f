rtl/igz_pkg.sv
rtl/igz_prx_parse.sv
dv/unit/prx_parse/tb_prx_parse.sv
