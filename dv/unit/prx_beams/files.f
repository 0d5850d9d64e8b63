rtl/igz_pkg.sv
rtl/igz_ram_1p.sv
rtl/igz_prx_parse.sv
rtl/igz_fill_limit.sv
rtl/igz_prx_settings.sv
rtl/igz_prx_slots.sv
rtl/igz_prx_deadline.sv
rtl/igz_prx_seq.sv
rtl/igz_prx_release.sv
rtl/igz_prx_win.sv
rtl/igz_prx_beams.sv
rtl/igz_prx.sv
dv/unit/prx_beams/tb_prx_beams.sv
