# The epoch register is read only while the started flag is set, and both
# are loaded together, so neither is a match point. The proof then needs an
# invariant over the two flags, which PDR finds.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_snr_lane.sv rtl/igz_snr_scale.sv rtl/igz_snr_upd.sv rtl/igz_snr_out.sv rtl/igz_snr.sv
proc -norom
prep -top igz_snr

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 3 build/proofs/3
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr rtl/igz_pkg.sv rtl/igz_ram_1p.sv rtl/igz_snr_lane.sv rtl/igz_snr_scale.sv rtl/igz_snr_upd.sv rtl/igz_snr_out.sv build/proofs/3/igz_snr.sv
proc -norom
prep -top igz_snr

[match igz_snr]
gold-nomatch started_r
gold-nomatch epoch_r

[strategy pdr]
use sby
engine abc pdr
