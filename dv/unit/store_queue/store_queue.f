+incdir+rtl/include
rtl/nb_lsu_agu.v
rtl/nb_lsu_store_queue.v
rtl/nb_lsu_sq_address_pipe.v
rtl/nb_lsu_sq_search.v
dv/sva/nb_lsu_store_queue_chk.sv
dv/unit/store_queue/tb_store_queue_bench.sv
dv/unit/store_queue/tb_store_queue.sv
