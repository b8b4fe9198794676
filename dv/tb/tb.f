+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tb/graph
syn/models/fakeregfile_128x64.v
rtl/nb_ram_1r1w.v
rtl/nb_lsu_agu.v
rtl/nb_lsu_queue_ctrl.v
rtl/nb_lsu_store_sets.v
rtl/nb_lsu_load_pipe.v
rtl/nb_lsu_load_queue.v
rtl/nb_lsu_store_queue.v
rtl/nb_lsu_replay.v
rtl/nb_lsu_head_ops.v
rtl/nb_lsu_store_buffer.v
rtl/nb_lsu_regs.v
rtl/nb_lsu.v
dv/tb/nb_lsu_if.sv
dv/tb/nb_tb_pkg.sv
dv/tb/tb_hart.sv
dv/tb/tb_top.sv
