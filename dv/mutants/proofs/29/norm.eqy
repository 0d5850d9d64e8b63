# The changed reset value lasts one cycle, in which the input register is
# still empty. The nets from that register to the tag write are therefore not
# match points, and the tag array is mapped to flops so that its write port
# is compared only through what is stored. The design is flattened because
# that write crosses from the decimation block into the normalizer.
# The per-beam arrays of the decimation block are mapped to flops as well.
# Kept as memories, their shared write enables became cut points apart from
# the reset pin, which let the reset write land while a spectrum was in the
# input register.
# Run on the single-beam test build (NCHAN = 32). The faulted line and the
# nets it reaches do not depend on the channel count, and the full build's
# 256 channels multiply the partitions without adding a path. Induction of
# depth 5 takes most partitions in a fraction of PDR's time, and PDR takes
# the rest.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv rtl/igz_norm_decim.sv rtl/igz_norm_stats.sv rtl/igz_norm_quant.sv rtl/igz_norm.sv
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

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 29 build/proofs/29
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv build/proofs/29/igz_norm_decim.sv rtl/igz_norm_stats.sv rtl/igz_norm_quant.sv rtl/igz_norm.sv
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
