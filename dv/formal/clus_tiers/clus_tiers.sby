[options]
mode bmc
depth 29

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_clus_tiers igz_pkg.sv igz_fifo.sv igz_clus_park.sv igz_clus_merge.sv igz_clus_close.sv igz_clus_earliest.sv igz_clus_record.sv igz_clus_table.sv igz_clus_release.sv igz_clus_cand_stub.sv igz_clus_storm.sv igz_clus_horizon.sv igz_clus.sv fv_clus_tiers.sv
prep -top fv_clus_tiers
memory_map
opt -fast

[files]
rtl/igz_pkg.sv
rtl/igz_fifo.sv
rtl/igz_clus_park.sv
rtl/igz_clus_merge.sv
rtl/igz_clus_close.sv
rtl/igz_clus_earliest.sv
rtl/igz_clus_record.sv
rtl/igz_clus_table.sv
rtl/igz_clus_release.sv
rtl/igz_clus_storm.sv
rtl/igz_clus_horizon.sv
rtl/igz_clus.sv
dv/formal/clus_tiers/igz_clus_cand_stub.sv
dv/formal/clus_tiers/fv_clus_tiers.sv
