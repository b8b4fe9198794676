+incdir+rtl/include
rtl/nb_lsu_replay_filter.v
rtl/nb_lsu_gran_hash.v
rtl/nb_lsu_store_window.v
rtl/nb_lsu_replay_cmp.v
rtl/nb_lsu_replay.v
dv/sva/nb_lsu_replay_chk.sv
dv/sva/nb_lsu_store_window_chk.sv
dv/unit/replay/tb_replay.sv
