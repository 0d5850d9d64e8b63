rtl/igz_pkg.sv
rtl/igz_ram_1p.sv
rtl/igz_fill_limit.sv
rtl/igz_prx_settings.sv
rtl/igz_prx_slots.sv
rtl/igz_prx_deadline.sv
rtl/igz_prx_seq.sv
rtl/igz_prx_release.sv
rtl/igz_prx_win.sv
dv/unit/prx_win/tb_prx_win.sv
