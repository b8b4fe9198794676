+incdir+rtl/include
rtl/nb_ram_1r1w.v
rtl/nb_lsu_store_sets.v
dv/unit/store_sets/tb_store_sets.sv
dv/sva/nb_lsu_store_sets_chk.sv
