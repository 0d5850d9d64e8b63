[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -G BEAMS=4 --top fv_clus_trig igz_pkg.sv igz_fifo.sv igz_skid.sv igz_ram_2p_stub.sv igz_clus_park.sv igz_clus_release.sv igz_clus_cand.sv igz_clus_table_stub.sv igz_clus_storm.sv igz_clus_horizon.sv igz_clus.sv fv_clus_trig.sv
prep -top fv_clus_trig
setundef -undriven -anyseq

[files]
rtl/igz_pkg.sv
rtl/igz_fifo.sv
rtl/igz_skid.sv
rtl/igz_clus_park.sv
rtl/igz_clus_release.sv
rtl/igz_clus_cand.sv
rtl/igz_clus_storm.sv
rtl/igz_clus_horizon.sv
rtl/igz_clus.sv
dv/formal/clus_trig/igz_ram_2p_stub.sv
dv/formal/clus_trig/igz_clus_table_stub.sv
dv/formal/clus_trig/fv_clus_trig.sv
