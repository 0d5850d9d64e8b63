# The extra pass reads ahead[WINDOW]. That bit is the zero extension of the
# WINDOW-bit ahead_r, or out of range when GAP_LIMIT is 0, so it never moves
# flush. The compare is of the sequence unit alone, at the default parameters.
[gold]
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_prx_seq rtl/igz_pkg.sv rtl/igz_fill_limit.sv rtl/igz_prx_deadline.sv rtl/igz_prx_seq.sv
proc -norom
prep -top igz_prx_seq

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutate.py 35 build/proofs/35
read_slang --no-proc -D FORMAL -D SYNTHESIS --top igz_prx_seq rtl/igz_pkg.sv rtl/igz_fill_limit.sv rtl/igz_prx_deadline.sv build/proofs/35/igz_prx_seq.sv
proc -norom
prep -top igz_prx_seq

[strategy pdr]
use sby
engine abc pdr
