# The extra pass of the encoder reads onehot[ENTRIES], which is out of range,
# and could only OR in idx_t'(ENTRIES). ENTRIES is a power of two, so that
# value is zero and the result never changes. Every register is a match
# point, so each partition is a cone of logic between registers. Partitions
# are taken a net at a time rather than a bit at a time, and induction of
# depth 5 runs before PDR, which keeps the job to a few hundred short runs.
# The encoder does not depend on BEAMS, so the single-beam build is compared.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 12 build/proofs/12
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv build/proofs/12/igz_clus_table.sv
proc -norom
prep -flatten -top igz_clus_table

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
