// ============================================================================
// nb_lsu_defs.vh : shared widths, fields and encodings
// ============================================================================
`ifndef NB_LSU_DEFS_VH
`define NB_LSU_DEFS_VH

// ----------------------------------------------------------------------------
// Widths
// ----------------------------------------------------------------------------
`define NB_XLEN            64
`define NB_TAG_W           8
`define NB_VA_W            64
`define NB_PA_W            48
`define NB_LINE_OFF_W      6
`define NB_LINE_W          42
`define NB_PAGE_OFF_W      12
`define NB_LINE_BYTES      64
`define NB_WIN_BYTES       16
`define NB_OP_W            3
`define NB_FUNC_W          8
`define NB_SIZE_W          2
`define NB_CAUSE_W         4
`define NB_TLB_FAULT_W     2
`define NB_MSHR_W          4
`define NB_SSIT_IDX_W      11
`define NB_EPOCH_W         8
`define NB_BUCKET_W        6
`define NB_BUCKETS         64
`define NB_CNT_INC_W       3
`define NB_WAKE_W          3
`define NB_FILTER_W        2
`define NB_SEQ_W           16
`define NB_GRAN_W          45
`define NB_GRAN_SET_W      6

// ----------------------------------------------------------------------------
// Op classes
// ----------------------------------------------------------------------------
`define NB_OP_LOAD         3'd0
`define NB_OP_STORE        3'd1
`define NB_OP_LR           3'd2
`define NB_OP_SC           3'd3
`define NB_OP_AMO          3'd4
`define NB_OP_FENCE        3'd5
`define NB_OP_FENCE_TSO    3'd6

// ----------------------------------------------------------------------------
// Access sizes
// ----------------------------------------------------------------------------
`define NB_SZ_BYTE         2'd0
`define NB_SZ_HALF         2'd1
`define NB_SZ_WORD         2'd2
`define NB_SZ_DOUBLE       2'd3

// ----------------------------------------------------------------------------
// AMO functions, func[3:0]
// ----------------------------------------------------------------------------
`define NB_AMO_SWAP        4'd0
`define NB_AMO_ADD         4'd1
`define NB_AMO_AND         4'd2
`define NB_AMO_OR          4'd3
`define NB_AMO_XOR         4'd4
`define NB_AMO_MIN         4'd5
`define NB_AMO_MAX         4'd6
`define NB_AMO_MINU        4'd7
`define NB_AMO_MAXU        4'd8

// FENCE predecessor set func[7:4], successor set func[3:0], bits I O R W
`define NB_FENCE_I         3
`define NB_FENCE_O         2
`define NB_FENCE_R         1
`define NB_FENCE_W         0

// ----------------------------------------------------------------------------
// Exception causes (RISC-V mcause codes)
// ----------------------------------------------------------------------------
`define NB_CAUSE_LD_MISALIGN   4'd4
`define NB_CAUSE_LD_ACCESS     4'd5
`define NB_CAUSE_ST_MISALIGN   4'd6
`define NB_CAUSE_ST_ACCESS     4'd7
`define NB_CAUSE_LD_PAGE       4'd13
`define NB_CAUSE_ST_PAGE       4'd15

// DTLB fault codes
`define NB_TLB_OK          2'd0
`define NB_TLB_PAGE        2'd1
`define NB_TLB_ACCESS      2'd2

// ----------------------------------------------------------------------------
// L1D responses
// ----------------------------------------------------------------------------
`define NB_RESP_W          2
`define NB_RESP_HIT        2'd0
`define NB_RESP_MISS       2'd1
`define NB_RESP_RETRY      2'd2

`define NB_WRESP_DONE      2'd0
`define NB_WRESP_MISS      2'd1
`define NB_WRESP_ORDER     2'd2
`define NB_WRESP_BUSY      2'd3

`define NB_RKIND_W         2
`define NB_RKIND_REPLAY    2'd0
`define NB_RKIND_UNCACHED  2'd1
`define NB_RKIND_LOCKED    2'd2

// ----------------------------------------------------------------------------
// Store queue drain kinds
// ----------------------------------------------------------------------------
`define NB_DRN_W           2
`define NB_DRN_STORE       2'd0
`define NB_DRN_IO          2'd1
`define NB_DRN_BARRIER     2'd2
`define NB_DRN_NOOP        2'd3

// ----------------------------------------------------------------------------
// Load queue wake conditions
// ----------------------------------------------------------------------------
`define NB_WAKE_NONE       3'd0
`define NB_WAKE_L1_MISS    3'd1
`define NB_WAKE_L1_RETRY   3'd2
`define NB_WAKE_TLB        3'd3
`define NB_WAKE_STORE      3'd4
`define NB_WAKE_PRED       3'd5
`define NB_WAKE_HEAD       3'd6

// ----------------------------------------------------------------------------
// Modes and filters
// ----------------------------------------------------------------------------
`define NB_MODE_RVWMO      1'b0
`define NB_MODE_TSO        1'b1

`define NB_FILTER_NUS_NRS  2'd0
`define NB_FILTER_NUS_NRM  2'd1
`define NB_FILTER_NO_REORD 2'd2
`define NB_FILTER_ALL      2'd3

// FILTER register bit that enables the address check of the unresolved flag
`define NB_FILTER_ACHK_BIT 2

// ----------------------------------------------------------------------------
// Event counters, one increment field each
// ----------------------------------------------------------------------------
`define NB_CNT_LD_COMMIT       0
`define NB_CNT_REPLAY          1
`define NB_CNT_SQUASH_UNRES    2
`define NB_CNT_SQUASH_EPOCH    3
`define NB_CNT_SQUASH_BOTH     4
`define NB_CNT_FWD_SQ          5
`define NB_CNT_FWD_SB          6
`define NB_CNT_STALL_LQ_FULL   7
`define NB_CNT_STALL_SQ_FULL   8
`define NB_CNT_STALL_SB_FULL   9
`define NB_CNT_STALL_WAIT_ST   10
`define NB_CNT_STALL_PRED      11
`define NB_CNT_STALL_L1_RETRY  12
`define NB_CNT_STALL_L1_MISS   13
`define NB_CNT_STALL_TLB_MISS  14
`define NB_CNT_PRED_CONFLICT   15
`define NB_CNT_SQUASH_OTHER    16
`define NB_CNT_REPLAY_UNRES    17
`define NB_CNT_REPLAY_EPOCH    18
`define NB_CNT_CHECK_SAVED     19
`define NB_NUM_CNT             20

// ----------------------------------------------------------------------------
// Snoop bucket of a line, one per line of the page so the VA gives it at L1
// ----------------------------------------------------------------------------
`define NB_BUCKET_OF(a)    (a[11:6])

`endif
