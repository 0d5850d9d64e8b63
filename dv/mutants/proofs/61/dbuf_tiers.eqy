# The same fault as row 46, drawn again because the tier work changed the
# line. The extra pass writes full_nxt[CONTEXTS], which does not exist, and an
# out-of-range write changes nothing. Proved on the tiered test build
# (NCHAN = 32, TIERS = 4).
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 -G TIERS=4 --top igz_dbuf rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_ram_2p.sv rtl/igz_dbuf_stage.sv rtl/igz_dbuf_lines.sv rtl/igz_dbuf.sv
proc -norom
prep -flatten -top igz_dbuf

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 61 build/proofs/61
read_slang --no-proc -D FORMAL -D SYNTHESIS -G NCHAN=32 -G TIERS=4 --top igz_dbuf rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_ram_2p.sv build/proofs/61/igz_dbuf_stage.sv rtl/igz_dbuf_lines.sv rtl/igz_dbuf.sv
proc -norom
prep -flatten -top igz_dbuf

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
