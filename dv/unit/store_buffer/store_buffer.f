+incdir+rtl/include
rtl/nb_lsu_head_ops.v
rtl/nb_lsu_store_buffer.v
rtl/nb_lsu_sb_write.v
rtl/nb_lsu_sb_search.v
dv/sva/nb_lsu_store_buffer_chk.sv
dv/unit/store_buffer/tb_store_buffer.sv
