[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS -G WINDOW=4 -G SEQ_W=7 --top fv_prx_win igz_pkg.sv igz_ram_stub.sv igz_fill_limit.sv igz_prx_settings.sv igz_prx_slots.sv igz_prx_deadline.sv igz_prx_seq.sv igz_prx_release.sv igz_prx_win.sv fv_prx_win.sv
prep -top fv_prx_win
setundef -undriven -anyseq

[files]
rtl/igz_pkg.sv
rtl/igz_fill_limit.sv
rtl/igz_prx_settings.sv
rtl/igz_prx_slots.sv
rtl/igz_prx_deadline.sv
rtl/igz_prx_seq.sv
rtl/igz_prx_release.sv
rtl/igz_prx_win.sv
dv/formal/prx_win/igz_ram_stub.sv
dv/formal/prx_win/fv_prx_win.sv
