# Same compare as the single-beam job, at BEAMS = 4, where the parking
# banks hold the context of three more beams. The leaves of the
# earliest-first tree carry constant index bits that the partitioner took
# for conflicting matches at this build, so they are not match points.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS -G BEAMS=4 --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 12 build/proofs/12
read_slang --no-proc -D FORMAL -D SYNTHESIS -G BEAMS=4 --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv build/proofs/12/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table

[match igz_clus_table]
gold-nomatch min_leaf

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
