# The changed reset value lasts one cycle, in which the input register is
# still empty. The nets from that register to the tag write are therefore not
# match points, and the tag array is mapped to flops so that its write port
# is compared only through what is stored.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv rtl/igz_norm.sv
proc -norom
prep -top igz_norm
memory_map igz_norm/r:MEMID=\tag_r

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 29 build/proofs/29
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_norm rtl/igz_pkg.sv rtl/igz_ram_2p.sv rtl/igz_fifo.sv rtl/igz_skid.sv rtl/igz_rsqrt_table.sv build/proofs/29/igz_norm.sv
proc -norom
prep -top igz_norm
memory_map igz_norm/r:MEMID=\tag_r

[match igz_norm]
gold-nomatch warm_log_r
gold-nomatch tag_new
gold-nomatch write_tag
gold-nomatch spec_start
gold-nomatch in_fire
gold-nomatch in_valid_r

[strategy pdr]
use sby
engine abc pdr
