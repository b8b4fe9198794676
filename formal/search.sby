# ============================================================================
# search.sby : store queue unresolved flag and bound proof
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top nb_lsu_fv_forward -G SEARCH=1 nb_lsu_agu.v nb_lsu_store_queue.v nb_lsu_sq_address_pipe.v nb_lsu_sq_search.v nb_lsu_fv_forward.sv
prep -top nb_lsu_fv_forward

[files]
rtl/include/nb_lsu_defs.vh
rtl/nb_lsu_agu.v
rtl/nb_lsu_store_queue.v
rtl/nb_lsu_sq_address_pipe.v
rtl/nb_lsu_sq_search.v
formal/nb_lsu_fv_forward.sv
