[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_regs_cnt igz_regs_cnt.sv fv_regs_cnt.sv
prep -top fv_regs_cnt

[files]
rtl/igz_regs_cnt.sv
dv/formal/regs_cnt/fv_regs_cnt.sv
