rtl/igz_pkg.sv
rtl/igz_ram_1p.sv
rtl/igz_regs_axil.sv
rtl/igz_regs_cnt.sv
rtl/igz_regs_events.sv
rtl/igz_regs_plan.sv
rtl/igz_regs_shadow.sv
rtl/igz_regs.sv
dv/tb/igz_tb_axil_master.sv
+incdir+dv/unit/regs
dv/unit/regs/tb_regs_env.sv
dv/unit/regs/tb_regs_beams.sv
dv/unit/regs/tb_regs_tiers.sv
dv/unit/regs/tb_regs.sv
