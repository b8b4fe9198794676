+incdir+rtl/include
rtl/nb_lsu_queue_ctrl.v
dv/sva/nb_lsu_queue_ctrl_chk.sv
dv/unit/queue_ctrl/tb_queue_ctrl.sv
