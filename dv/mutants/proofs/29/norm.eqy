# The changed reset value lasts one cycle, in which the input register is
# still empty. The nets from that register to the tag write are therefore not
# match points, and the tag array is mapped to flops so that its write port
# is compared only through what is stored. The design is flattened because
# that write crosses from the decimation block into the normalizer.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv rtl/igz_norm_decim.sv rtl/igz_norm_stats.sv rtl/igz_norm_quant.sv rtl/igz_norm.sv
proc -norom
prep -top igz_norm
memory_map igz_norm/r:MEMID=\tag_r
flatten

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 29 build/proofs/29
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv build/proofs/29/igz_norm_decim.sv rtl/igz_norm_stats.sv rtl/igz_norm_quant.sv rtl/igz_norm.sv
proc -norom
prep -top igz_norm
memory_map igz_norm/r:MEMID=\tag_r
flatten

[match igz_norm]
gold-nomatch u_decim.warm_log_r
gold-nomatch u_decim.tag_new
gold-nomatch u_decim.write_tag
gold-nomatch u_decim.spec_start
gold-nomatch u_decim.in_fire
gold-nomatch u_decim.in_valid_r
gold-nomatch u_decim.o_tag_wr_en
gold-nomatch u_decim.o_tag_wr_data
gold-nomatch tag_wr_en
gold-nomatch tag_wr_data

[strategy pdr]
use sby
engine abc pdr
