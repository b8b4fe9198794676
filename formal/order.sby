# ============================================================================
# order.sby : load queue program order proof
# ============================================================================
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top nb_lsu_fv_order nb_lsu_queue_ctrl.v nb_lsu_load_queue_entries.v nb_lsu_load_queue_issue.v nb_lsu_load_queue_order.v nb_lsu_load_queue_window.v nb_lsu_load_queue_values.v nb_lsu_load_queue_head.v nb_lsu_load_queue.v nb_ram_1r1w.v nb_lsu_fv_order.sv
prep -top nb_lsu_fv_order

[files]
rtl/include/nb_lsu_defs.vh
rtl/nb_ram_1r1w.v
rtl/nb_lsu_queue_ctrl.v
rtl/nb_lsu_load_queue_entries.v
rtl/nb_lsu_load_queue_issue.v
rtl/nb_lsu_load_queue_order.v
rtl/nb_lsu_load_queue_window.v
rtl/nb_lsu_load_queue_values.v
rtl/nb_lsu_load_queue_head.v
rtl/nb_lsu_load_queue.v
formal/nb_lsu_fv_order.sv
