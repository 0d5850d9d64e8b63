rtl/igz_pkg.sv
rtl/igz_ram_1p.sv
rtl/igz_ram_2p.sv
rtl/igz_dbuf_stage.sv
rtl/igz_dbuf_lines.sv
rtl/igz_dbuf.sv
rtl/igz_dly.sv
rtl/igz_sum.sv
+incdir+dv/unit/dedisp
dv/unit/dedisp/tb_dedisp4.sv
dv/unit/dedisp/tb_dedispt.sv
dv/unit/dedisp/tb_dedisp.sv
