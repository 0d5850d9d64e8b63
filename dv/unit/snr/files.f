rtl/igz_pkg.sv
rtl/igz_ram_1p.sv
rtl/igz_box.sv
rtl/igz_snr_scale.sv
rtl/igz_snr_upd.sv
rtl/igz_snr_lane.sv
rtl/igz_snr_out.sv
rtl/igz_snr_plan.sv
rtl/igz_snr_stats.sv
rtl/igz_snr.sv
dv/unit/snr/snr_ref_pkg.sv
+incdir+dv/unit/snr
dv/unit/snr/tb_snr_beams.sv
dv/unit/snr/tb_snr_tiers.sv
dv/unit/snr/tb_snr.sv
