rtl/igz_pkg.sv
rtl/igz_ram_2p.sv
rtl/igz_fifo.sv
rtl/igz_skid.sv
rtl/igz_clus_park.sv
rtl/igz_clus_table.sv
rtl/igz_clus_release.sv
rtl/igz_clus_cand.sv
rtl/igz_clus.sv
dv/unit/clus/clus_ref_pkg.sv
dv/unit/clus/clus_beams_bench.sv
dv/unit/clus/tb_clus.sv
