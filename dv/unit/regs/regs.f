+incdir+rtl/include
rtl/nb_lsu_regs.v
dv/sva/nb_lsu_regs_chk.sv
dv/unit/regs/tb_regs.sv
