[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_dbuf_tiers igz_pkg.sv igz_ram_stub.sv igz_dbuf_stage.sv igz_dbuf_lines.sv igz_dbuf.sv fv_dbuf_tiers.sv
prep -top fv_dbuf_tiers
setundef -undriven -anyseq

[files]
rtl/igz_pkg.sv
rtl/igz_dbuf_stage.sv
rtl/igz_dbuf_lines.sv
rtl/igz_dbuf.sv
dv/formal/dbuf/igz_ram_stub.sv
dv/formal/dbuf/fv_dbuf_tiers.sv
