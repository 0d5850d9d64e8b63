[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv rtl/igz_clus_table.sv
proc -norom
prep -top igz_clus_table

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 12 build/proofs/12
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_clus_table rtl/igz_pkg.sv rtl/igz_clus_park.sv build/proofs/12/igz_clus_table.sv
proc -norom
prep -top igz_clus_table

[strategy pdr]
use sby
engine abc pdr
