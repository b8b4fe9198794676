// ============================================================================
// nb_tb_defs.svh : testbench sizes and derived widths
// ============================================================================
`ifndef NB_TB_DEFS_SVH
`define NB_TB_DEFS_SVH

`include "nb_lsu_defs.vh"

// ----------------------------------------------------------------------------
// Queue sizes, overridden by +define+ for small builds
// ----------------------------------------------------------------------------
`ifndef NB_TB_LQ_DEPTH
`define NB_TB_LQ_DEPTH     96
`endif
`ifndef NB_TB_SQ_DEPTH
`define NB_TB_SQ_DEPTH     64
`endif
`ifndef NB_TB_SB_ENTRIES
`define NB_TB_SB_ENTRIES   8
`endif
`ifndef NB_TB_EPOCH_W
`define NB_TB_EPOCH_W      `NB_EPOCH_W
`endif
`ifndef NB_TB_SEQ_W
`define NB_TB_SEQ_W        `NB_SEQ_W
`endif
`ifndef NB_TB_GRAN_SET_W
`define NB_TB_GRAN_SET_W   `NB_GRAN_SET_W
`endif

`define NB_TB_LQ_IDX_W     $clog2(`NB_TB_LQ_DEPTH)
`define NB_TB_SQ_IDX_W     $clog2(`NB_TB_SQ_DEPTH)

`endif
