# The epoch register is read only while the started flag is set, and both
# are loaded together, so neither is a match point. The proof then needs an
# invariant over the two flags, which PDR finds. The fault lies in
# igz_snr_plan, so that module alone is compared.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr_plan rtl/igz_pkg.sv rtl/igz_snr_plan.sv
proc -norom
prep -top igz_snr_plan

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 3 build/proofs/3
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_snr_plan rtl/igz_pkg.sv build/proofs/3/igz_snr_plan.sv
proc -norom
prep -top igz_snr_plan

[match igz_snr_plan]
gold-nomatch started_r
gold-nomatch epoch_r

[strategy pdr]
use sby
engine abc pdr
