# Same compare as the single-beam job, at BEAMS = 4, where the parking
# banks hold the context of three more beams. Every array is mapped to
# flops. Kept as memories at this build, the entry fields read into the
# earliest-first leaves were taken for conflicting matches, and leaving
# those leaves unmatched gave a false difference on the parked context.
# PDR needs a clause per bit to hold a parked bank, so induction runs first,
# for at most a minute a partition, and PDR takes what it leaves.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS -G BEAMS=4 --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table
memory_map

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 12 build/proofs/12
read_slang --no-proc -D FORMAL -D SYNTHESIS -G BEAMS=4 --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv build/proofs/12/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table
memory_map

[collect *]
join *

[strategy sat]
use sat
depth 5
timeout 60

[strategy pdr]
use sby
engine abc pdr
