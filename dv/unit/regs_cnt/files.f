rtl/igz_pkg.sv
rtl/igz_regs_cnt.sv
dv/formal/regs_cnt/fv_regs_cnt.sv
dv/unit/regs_cnt/tb_regs_cnt.sv
