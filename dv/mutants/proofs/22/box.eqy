# Bits 191:180 of a history row are never read, so both designs drop them
# before the compare: first the constant RAM lanes, then the read register
# bits and wires left without a load.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_box rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_box.sv
proc -norom
prep -flatten -top igz_box
opt_mem
opt
splitnets
opt_clean -purge

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 22 build/proofs/22
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_box rtl/igz_pkg.sv rtl/igz_ram_1p.sv build/proofs/22/igz_box.sv
proc -norom
prep -flatten -top igz_box
opt_mem
opt
splitnets
opt_clean -purge

[strategy pdr]
use sby
engine abc pdr
