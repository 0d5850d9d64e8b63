# Same compare as the single-beam job, at BEAMS = 4. The parking unit is
# left as a black box in both designs, so the context it is given is
# compared and what it returns is a shared input. It is unchanged by the
# fault and holds only the parked contexts of three beams, whose thousands of
# flops neither PDR nor induction held equal within minutes. Every array is
# mapped to flops, because kept as memories at this build some bits were
# taken for conflicting matches.
[gold]
read_slang --no-proc --best-effort-hierarchy -D FORMAL -D SYNTHESIS -G BEAMS=4 --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_merge.sv rtl/igz_clus_close.sv rtl/igz_clus_earliest.sv rtl/igz_clus_record.sv rtl/igz_clus_table.sv
blackbox igz_clus_park*
proc -norom
prep -flatten -top igz_clus_table
memory_map

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 12 build/proofs/12
read_slang --no-proc --best-effort-hierarchy -D FORMAL -D SYNTHESIS -G BEAMS=4 --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_merge.sv rtl/igz_clus_close.sv rtl/igz_clus_earliest.sv rtl/igz_clus_record.sv build/proofs/12/igz_clus_table.sv
blackbox igz_clus_park*
proc -norom
prep -flatten -top igz_clus_table
memory_map

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
