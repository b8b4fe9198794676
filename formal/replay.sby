# ============================================================================
# replay.sby : replay before commit proof, address check off
# ============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . --top nb_lsu_fv_replay nb_lsu_replay_filter.v nb_lsu_replay_cmp.v nb_lsu_replay.v nb_lsu_store_window.v nb_lsu_gran_hash.v nb_lsu_fv_replay.sv
prep -top nb_lsu_fv_replay

[files]
rtl/include/nb_lsu_defs.vh
rtl/nb_lsu_replay_filter.v
rtl/nb_lsu_replay_cmp.v
rtl/nb_lsu_replay.v
rtl/nb_lsu_store_window.v
rtl/nb_lsu_gran_hash.v
formal/nb_lsu_fv_replay.sv
