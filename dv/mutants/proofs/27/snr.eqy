[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_snr_upd.sv rtl/igz_snr_lane.sv rtl/igz_snr.sv
proc -norom
prep -top igz_snr

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 27 build/proofs/27
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_snr_upd.sv rtl/igz_snr_lane.sv build/proofs/27/igz_snr.sv
proc -norom
prep -top igz_snr

[strategy pdr]
use sby
engine abc pdr
