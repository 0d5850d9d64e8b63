# Same compare as the single-beam job, on the four-beam test build
# (NCHAN = 32, BEAMS = 4), where the reset loop covers four entries and the
# tag is written at the last spectrum of a group. The credit arrays of the
# beams are mapped to flops with the other per-beam arrays.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 -G BEAMS=4 --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv rtl/igz_norm_decim.sv rtl/igz_norm_stats.sv rtl/igz_norm_quant.sv rtl/igz_norm.sv
proc -norom
prep -flatten -top igz_norm
memory_map igz_norm/r:MEMID=\tag_r
memory_map igz_norm/r:MEMID=\u_decim.phase_r
memory_map igz_norm/r:MEMID=\u_decim.grp_fill_r
memory_map igz_norm/r:MEMID=\u_decim.grp_restart_r
memory_map igz_norm/r:MEMID=\u_decim.grp_count_r
memory_map igz_norm/r:MEMID=\u_decim.t_r
memory_map igz_norm/r:MEMID=\u_decim.t_plus_r
memory_map igz_norm/r:MEMID=\u_decim.warm_r
memory_map igz_norm/r:MEMID=\u_decim.warm_log_r
memory_map igz_norm/r:MEMID=\u_decim.warm_zero_r
memory_map igz_norm/r:MEMID=\u_decim.warm_two_r
memory_map igz_norm/r:MEMID=\u_decim.rflag_r
memory_map igz_norm/r:MEMID=\u_decim.regroup_r
memory_map igz_norm/r:MEMID=\u_decim.g_multi.open_r
memory_map igz_norm/r:MEMID=\u_decim.g_multi.credit_r

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 29 build/proofs/29
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 -G BEAMS=4 --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv build/proofs/29/igz_norm_decim.sv rtl/igz_norm_stats.sv rtl/igz_norm_quant.sv rtl/igz_norm.sv
proc -norom
prep -flatten -top igz_norm
memory_map igz_norm/r:MEMID=\tag_r
memory_map igz_norm/r:MEMID=\u_decim.phase_r
memory_map igz_norm/r:MEMID=\u_decim.grp_fill_r
memory_map igz_norm/r:MEMID=\u_decim.grp_restart_r
memory_map igz_norm/r:MEMID=\u_decim.grp_count_r
memory_map igz_norm/r:MEMID=\u_decim.t_r
memory_map igz_norm/r:MEMID=\u_decim.t_plus_r
memory_map igz_norm/r:MEMID=\u_decim.warm_r
memory_map igz_norm/r:MEMID=\u_decim.warm_log_r
memory_map igz_norm/r:MEMID=\u_decim.warm_zero_r
memory_map igz_norm/r:MEMID=\u_decim.warm_two_r
memory_map igz_norm/r:MEMID=\u_decim.rflag_r
memory_map igz_norm/r:MEMID=\u_decim.regroup_r
memory_map igz_norm/r:MEMID=\u_decim.g_multi.open_r
memory_map igz_norm/r:MEMID=\u_decim.g_multi.credit_r

[match igz_norm]
gold-nomatch u_decim.warm_log_*
gold-nomatch u_decim.tag_new
gold-nomatch u_decim.write_tag
gold-nomatch u_decim.spec_start
gold-nomatch u_decim.in_fire
gold-nomatch u_decim.in_valid_r
gold-nomatch u_decim.o_tag_wr_en
gold-nomatch u_decim.o_tag_wr_data
gold-nomatch tag_wr_en
gold-nomatch tag_wr_data

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
