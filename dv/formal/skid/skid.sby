[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_skid igz_skid.sv fv_skid.sv
prep -top fv_skid

[files]
rtl/igz_skid.sv
dv/formal/skid/fv_skid.sv
