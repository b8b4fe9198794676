+incdir+rtl/include
syn/models/fakeregfile_128x64.v
rtl/nb_ram_1r1w.v
rtl/nb_lsu_load_queue_entries.v
rtl/nb_lsu_load_queue_issue.v
rtl/nb_lsu_load_queue_order.v
rtl/nb_lsu_load_queue_window.v
rtl/nb_lsu_load_queue_values.v
rtl/nb_lsu_load_queue_head.v
rtl/nb_lsu_load_queue.v
dv/sva/nb_lsu_load_queue_chk.sv
dv/unit/load_queue/tb_load_queue_env.sv
dv/unit/load_queue/tb_load_queue.sv
