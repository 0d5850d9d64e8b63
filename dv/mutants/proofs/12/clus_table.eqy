# The extra pass of the encoder reads onehot[ENTRIES], which is out of range,
# and could only OR in idx_t'(ENTRIES). ENTRIES is a power of two, so that
# value is zero and the result never changes. Every register is a match
# point, so each partition is a cone of logic between registers. Partitions
# are taken a net at a time rather than a bit at a time, which keeps the job
# to about 120 short runs. PDR is used because its solver merges the logic
# that gold and gate share, where induction by the built-in SAT solver took
# minutes on a single comparator cone.
# The encoder does not depend on BEAMS, so the single-beam build is compared.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_merge.sv rtl/igz_clus_close.sv rtl/igz_clus_earliest.sv rtl/igz_clus_record.sv rtl/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 12 build/proofs/12
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_merge.sv rtl/igz_clus_close.sv rtl/igz_clus_earliest.sv rtl/igz_clus_record.sv build/proofs/12/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
