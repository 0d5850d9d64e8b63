[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS -G BEAMS=4 --top fv_dbuf igz_pkg.sv igz_ram_stub.sv igz_dbuf_stage.sv igz_dbuf_lines.sv igz_dbuf.sv fv_dbuf.sv
prep -top fv_dbuf
setundef -undriven -anyseq

[files]
rtl/igz_pkg.sv
rtl/igz_dbuf_stage.sv
rtl/igz_dbuf_lines.sv
rtl/igz_dbuf.sv
dv/formal/dbuf/igz_ram_stub.sv
dv/formal/dbuf/fv_dbuf.sv
