[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr_lane rtl/igz_pkg.sv rtl/igz_snr_lane.sv
proc -norom
prep -top igz_snr_lane

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 26 build/proofs/26
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr_lane rtl/igz_pkg.sv build/proofs/26/igz_snr_lane.sv
proc -norom
prep -top igz_snr_lane

[strategy pdr]
use sby
engine abc pdr
