# ============================================================================
# load_pipe_cover.sby : load pipe split merge cases reached
# ============================================================================
[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top nb_lsu_fv_load_pipe nb_lsu_agu.v nb_lsu_gran_hash.v nb_lsu_load_pipe_addr.v nb_lsu_load_pipe_merge.v nb_lsu_load_pipe.v nb_lsu_fv_load_pipe.sv
prep -top nb_lsu_fv_load_pipe

[files]
rtl/include/nb_lsu_defs.vh
rtl/nb_lsu_agu.v
rtl/nb_lsu_gran_hash.v
rtl/nb_lsu_load_pipe_addr.v
rtl/nb_lsu_load_pipe_merge.v
rtl/nb_lsu_load_pipe.v
formal/nb_lsu_fv_load_pipe.sv
