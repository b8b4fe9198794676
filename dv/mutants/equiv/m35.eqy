# ============================================================================
# m35.eqy : the bound merge mutant against the design
# ============================================================================
# Equal bounds select the same value from either half, so the comparison
# inside the merge is no equivalence point.

[gold]
read_verilog -sv -I@GOLD@/include @GOLD@/nb_lsu_gran_hash.v @GOLD@/nb_lsu_load_pipe_merge.v
prep -top nb_lsu_load_pipe_merge

[gate]
read_verilog -sv -I@GATE@/include @GATE@/nb_lsu_gran_hash.v @GATE@/nb_lsu_load_pipe_merge.v
prep -top nb_lsu_load_pipe_merge

[match nb_lsu_load_pipe_merge]
gold-nomatch hold_older
gate-nomatch hold_older

[strategy sat]
use sat
depth 5
