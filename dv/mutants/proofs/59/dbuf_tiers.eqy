# The extra pass copies fill_slot_r[CONTEXTS] into fill_slot_nxt[CONTEXTS].
# Neither entry exists, and an out-of-range write changes nothing. Proved on
# the tiered test build (NCHAN = 32, TIERS = 4).
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 -G TIERS=4 --top igz_dbuf rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_ram_2p.sv rtl/igz_dbuf_stage.sv rtl/igz_dbuf_lines.sv rtl/igz_dbuf.sv
proc -norom
prep -flatten -top igz_dbuf

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 59 build/proofs/59
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 -G TIERS=4 --top igz_dbuf rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_ram_2p.sv build/proofs/59/igz_dbuf_stage.sv rtl/igz_dbuf_lines.sv rtl/igz_dbuf.sv
proc -norom
prep -flatten -top igz_dbuf

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
