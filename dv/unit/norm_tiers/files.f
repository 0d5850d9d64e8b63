rtl/igz_pkg.sv
rtl/igz_ram_2p.sv
rtl/igz_fifo.sv
rtl/igz_skid.sv
rtl/igz_rsqrt_table.sv
rtl/igz_recip_table.sv
rtl/igz_norm_decim.sv
rtl/igz_norm_stats.sv
rtl/igz_norm_quant.sv
rtl/igz_norm.sv
dv/unit/norm_tiers/tb_norm_tiers.sv
