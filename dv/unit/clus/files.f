rtl/igz_pkg.sv
rtl/igz_ram_2p.sv
rtl/igz_fifo.sv
rtl/igz_skid.sv
rtl/igz_clus_park.sv
rtl/igz_clus_merge.sv
rtl/igz_clus_close.sv
rtl/igz_clus_earliest.sv
rtl/igz_clus_record.sv
rtl/igz_clus_table.sv
rtl/igz_clus_release.sv
rtl/igz_clus_cand.sv
rtl/igz_clus_storm.sv
rtl/igz_clus_horizon.sv
rtl/igz_clus.sv
dv/unit/clus/clus_ref_pkg.sv
dv/unit/clus/clus_tier_ref_pkg.sv
+incdir+dv/unit/clus
dv/unit/clus/clus_beams_bench.sv
dv/unit/clus/clus_tiers_bench.sv
dv/unit/clus/tb_clus.sv
