rtl/igz_pkg.sv
rtl/igz_ram_1p.sv
rtl/igz_ram_2p.sv
rtl/igz_fifo.sv
rtl/igz_skid.sv
rtl/igz_rsqrt_table.sv
rtl/igz_recip_table.sv
rtl/igz_regs_axil.sv
rtl/igz_regs_cnt.sv
rtl/igz_regs_events.sv
rtl/igz_regs_plan.sv
rtl/igz_regs_shadow.sv
rtl/igz_regs.sv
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
rtl/igz_norm_decim.sv
rtl/igz_norm_stats.sv
rtl/igz_norm_quant.sv
rtl/igz_norm.sv
rtl/igz_rfi_sk.sv
rtl/igz_rfi.sv
rtl/igz_scr.sv
rtl/igz_dbuf_stage.sv
rtl/igz_dbuf_lines.sv
rtl/igz_dbuf.sv
rtl/igz_dly.sv
rtl/igz_sum.sv
rtl/igz_box.sv
rtl/igz_snr_lane.sv
rtl/igz_snr_scale.sv
rtl/igz_snr_upd.sv
rtl/igz_snr_out.sv
rtl/igz_snr_plan.sv
rtl/igz_snr_stats.sv
rtl/igz_snr.sv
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
rtl/igz_core.sv
rtl/igz_frb_pkt.sv
