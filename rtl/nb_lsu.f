+incdir+rtl/include
syn/models/fakeregfile_128x64.v
rtl/nb_ram_1r1w.v
rtl/nb_lsu_gran_hash.v
rtl/nb_lsu_agu.v
rtl/nb_lsu_queue_ctrl.v
rtl/nb_lsu_store_sets.v
rtl/nb_lsu_load_pipe_addr.v
rtl/nb_lsu_load_pipe_merge.v
rtl/nb_lsu_load_pipe.v
rtl/nb_lsu_load_queue_entries.v
rtl/nb_lsu_load_queue_issue.v
rtl/nb_lsu_load_queue_order.v
rtl/nb_lsu_load_queue_window.v
rtl/nb_lsu_load_queue_values.v
rtl/nb_lsu_load_queue_head.v
rtl/nb_lsu_load_queue.v
rtl/nb_lsu_store_queue.v
rtl/nb_lsu_sq_address_pipe.v
rtl/nb_lsu_sq_search.v
rtl/nb_lsu_replay_filter.v
rtl/nb_lsu_store_window.v
rtl/nb_lsu_replay_cmp.v
rtl/nb_lsu_replay.v
rtl/nb_lsu_head_ops.v
rtl/nb_lsu_store_buffer.v
rtl/nb_lsu_sb_write.v
rtl/nb_lsu_sb_search.v
rtl/nb_lsu_regs.v
rtl/nb_lsu.v
