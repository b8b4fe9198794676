+incdir+rtl/include
rtl/nb_lsu_agu.v
rtl/nb_lsu_gran_hash.v
rtl/nb_lsu_load_pipe_addr.v
rtl/nb_lsu_load_pipe_merge.v
rtl/nb_lsu_load_pipe.v
dv/sva/nb_lsu_load_pipe_chk.sv
dv/unit/load_pipe/tb_load_pipe.sv
