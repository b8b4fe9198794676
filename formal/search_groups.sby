# ============================================================================
# search_groups.sby : store queue search flag and bound over several groups
# ============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top nb_lsu_fv_search -G SQ_DEPTH=16 nb_lsu_sq_search.v nb_lsu_fv_search.sv
prep -top nb_lsu_fv_search

[files]
rtl/include/nb_lsu_defs.vh
rtl/nb_lsu_sq_search.v
formal/nb_lsu_fv_search.sv
