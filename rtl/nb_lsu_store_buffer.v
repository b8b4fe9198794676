// ============================================================================
// nb_lsu_store_buffer.v : committed store buffer and head operations
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_buffer #(
    parameter SB_ENTRIES   = 8,
    parameter LOCK_TIMEOUT = 64,
    parameter RETRY_COUNT  = 32
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          mode,

    // drain from the store queue
    input  wire                          drn_valid,
    output wire                          drn_ready,
    input  wire [`NB_LINE_W-1:0]         drn_line,
    input  wire [`NB_LINE_OFF_W-1:0]     drn_off,
    input  wire [`NB_LINE_BYTES-1:0]     drn_mask,
    input  wire [`NB_XLEN-1:0]           drn_data,
    input  wire [`NB_DRN_W-1:0]          drn_kind,

    // L1D line-write port
    output wire                          m_wr_req_valid,
    output wire [`NB_LINE_W-1:0]         m_wr_req_line,
    output wire [8*`NB_LINE_BYTES-1:0]   m_wr_req_data,
    output wire [`NB_LINE_BYTES-1:0]     m_wr_req_mask,
    output wire                          m_wr_req_ordered,
    output wire                          m_wr_req_unlock,
    output wire                          m_wr_req_uncached,
    input  wire                          m_wr_resp_valid,
    input  wire [1:0]                    m_wr_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_wr_resp_mshr,

    // L1D events
    input  wire                          ev_inv_valid,
    input  wire [`NB_LINE_W-1:0]         ev_inv_line,
    input  wire                          ev_fill_valid,
    input  wire [`NB_MSHR_W-1:0]         ev_fill_mshr,

    // load searches: line in L2, bytes in L3
    input  wire [1:0]                    lds_valid,
    input  wire [2*`NB_LINE_W-1:0]       lds_line,
    input  wire [2*3-1:0]                lds_dw,
    output wire [2*8*`NB_WIN_BYTES-1:0]  lds_data,
    output wire [2*`NB_WIN_BYTES-1:0]    lds_mask,

    // replay search: line in the request cycle, bytes one cycle later
    input  wire                          rps_valid,
    input  wire [`NB_LINE_W-1:0]         rps_line,
    input  wire [2:0]                    rps_dw,
    output wire [8*`NB_WIN_BYTES-1:0]    rps_data,
    output wire [`NB_WIN_BYTES-1:0]      rps_mask,

    // head entries of the load and store queues
    input  wire [`NB_TAG_W-1:0]          head_tag,
    input  wire                          lq_hd_valid,
    input  wire [`NB_TAG_W-1:0]          lq_hd_tag,
    input  wire [`NB_OP_W-1:0]           lq_hd_op,
    input  wire [`NB_FUNC_W-1:0]         lq_hd_func,
    input  wire [`NB_SIZE_W-1:0]         lq_hd_size,
    input  wire                          lq_hd_signed,
    input  wire                          lq_hd_aq,
    input  wire                          lq_hd_rl,
    input  wire [`NB_PA_W-1:0]           lq_hd_pa,
    input  wire                          lq_hd_io,
    input  wire                          lq_hd_wait,
    input  wire                          lq_hd_fault,
    input  wire                          sq_cm_valid,
    input  wire [`NB_OP_W-1:0]           sq_cm_op,
    input  wire [`NB_PA_W-1:0]           sq_cm_pa,
    input  wire [`NB_SIZE_W-1:0]         sq_cm_size,
    input  wire [`NB_XLEN-1:0]           sq_cm_data,
    input  wire                          sq_cm_resolved,
    input  wire                          sq_cm_data_ok,
    input  wire                          sq_cm_fault,
    input  wire                          sq_cm_io,
    input  wire                          sq_drained,

    // head-op results
    output wire                          hop_done,
    output wire                          hop_rd_valid,
    input  wire                          hop_rd_ready,
    output wire [`NB_PA_W-1:0]           hop_rd_addr,
    output wire [`NB_RKIND_W-1:0]        hop_rd_kind,
    output wire                          hop_rd_mshr_valid,
    output wire [`NB_MSHR_W-1:0]         hop_rd_mshr,
    input  wire                          hop_resp_valid,
    input  wire [`NB_RESP_W-1:0]         hop_resp_code,
    input  wire [`NB_MSHR_W-1:0]         hop_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0]    hop_resp_data,
    output wire                          hop_late_valid,
    output wire [`NB_TAG_W-1:0]          hop_late_tag,
    output wire [`NB_XLEN-1:0]           hop_late_data,

    // status and counters
    output wire                          empty,
    output wire                          cnt_sb_full
);

endmodule
