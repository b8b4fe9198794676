# ============================================================================
# replay_check.sby : replay before commit proof, address check free
# ============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top nb_lsu_fv_replay -G ADDR_CHECK=1 nb_lsu_replay_filter.v nb_lsu_replay_cmp.v nb_lsu_replay.v nb_lsu_store_window.v nb_lsu_gran_hash.v nb_lsu_fv_replay.sv
prep -top nb_lsu_fv_replay

[files]
rtl/include/nb_lsu_defs.vh
rtl/nb_lsu_replay_filter.v
rtl/nb_lsu_replay_cmp.v
rtl/nb_lsu_replay.v
rtl/nb_lsu_store_window.v
rtl/nb_lsu_gran_hash.v
formal/nb_lsu_fv_replay.sv
