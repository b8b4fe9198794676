+incdir+${NB_ROOT}/rtl/include
${NB_ROOT}/rtl/nb_ram_1r1w.v
${NB_ROOT}/rtl/nb_lsu_agu.v
${NB_ROOT}/rtl/nb_lsu_queue_ctrl.v
${NB_ROOT}/rtl/nb_lsu_store_sets.v
${NB_ROOT}/rtl/nb_lsu_load_pipe.v
${NB_ROOT}/rtl/nb_lsu_load_queue.v
${NB_ROOT}/rtl/nb_lsu_store_queue.v
${NB_ROOT}/rtl/nb_lsu_replay.v
${NB_ROOT}/rtl/nb_lsu_store_buffer.v
${NB_ROOT}/rtl/nb_lsu_regs.v
${NB_ROOT}/rtl/nb_lsu.v
