[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_fifo igz_fifo.sv fv_fifo.sv
prep -top fv_fifo

[files]
rtl/igz_fifo.sv
dv/formal/fifo/fv_fifo.sv
