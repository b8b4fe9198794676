+incdir+rtl/include
rtl/nb_lsu_agu.v
rtl/nb_lsu_store_queue.v
dv/sva/nb_lsu_store_queue_chk.sv
dv/unit/store_queue/tb_store_queue.sv
