rtl/igz_pkg.sv
rtl/igz_ram_2p.sv
rtl/igz_fifo.sv
rtl/igz_scr.sv
dv/unit/scr/tb_scr.sv
