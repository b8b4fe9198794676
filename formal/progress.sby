# ============================================================================
# progress.sby : check pointer progress bound proof
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top nb_lsu_fv_progress nb_lsu_replay_filter.v nb_lsu_replay_cmp.v nb_lsu_replay.v nb_lsu_store_window.v nb_lsu_gran_hash.v nb_lsu_fv_progress.sv
prep -top nb_lsu_fv_progress

[files]
rtl/include/nb_lsu_defs.vh
rtl/nb_lsu_replay_filter.v
rtl/nb_lsu_replay_cmp.v
rtl/nb_lsu_replay.v
rtl/nb_lsu_store_window.v
rtl/nb_lsu_gran_hash.v
formal/nb_lsu_fv_progress.sv
