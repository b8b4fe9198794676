// ============================================================================
// nb_lsu_port_chk.sv : top-level port protocol checker
// ============================================================================
`include "nb_lsu_defs.vh"

// The checker takes every port of the top, and most data fields are unused
/* verilator lint_off UNUSEDSIGNAL */
module nb_lsu_port_chk #(
    parameter LQ_IDX_W = 7,
    parameter SQ_IDX_W = 6
) (
    input logic clk,
    input logic rst,

    // ------------------------------------------------------------------------
    // Core and ROB
    // ------------------------------------------------------------------------
    input logic [             3:0] s_alloc_valid,
    input logic [ 4*`NB_TAG_W-1:0] s_alloc_tag,
    input logic [  4*`NB_OP_W-1:0] s_alloc_op,
    input logic [4*`NB_FUNC_W-1:0] s_alloc_func,
    input logic [4*`NB_SIZE_W-1:0] s_alloc_size,
    input logic [             3:0] s_alloc_signed,
    input logic [             3:0] s_alloc_aq,
    input logic [             3:0] s_alloc_rl,
    input logic [  4*`NB_XLEN-1:0] s_alloc_pc,
    input logic [  4*LQ_IDX_W-1:0] s_alloc_lq_idx,
    input logic [  4*SQ_IDX_W-1:0] s_alloc_sq_idx,
    input logic [             2:0] s_alloc_lq_free,
    input logic [             2:0] s_alloc_sq_free,

    input logic                 s_ld0_valid,
    input logic                 s_ld0_ready,
    input logic [`NB_TAG_W-1:0] s_ld0_tag,
    input logic [ LQ_IDX_W-1:0] s_ld0_lq_idx,
    input logic [ `NB_XLEN-1:0] s_ld0_base,
    input logic [ `NB_XLEN-1:0] s_ld0_offset,

    input logic                 s_ld1_valid,
    input logic                 s_ld1_ready,
    input logic [`NB_TAG_W-1:0] s_ld1_tag,
    input logic [ LQ_IDX_W-1:0] s_ld1_lq_idx,
    input logic [ `NB_XLEN-1:0] s_ld1_base,
    input logic [ `NB_XLEN-1:0] s_ld1_offset,

    input logic                 s_sta_valid,
    input logic                 s_sta_ready,
    input logic [`NB_TAG_W-1:0] s_sta_tag,
    input logic [ SQ_IDX_W-1:0] s_sta_sq_idx,
    input logic [ `NB_XLEN-1:0] s_sta_base,
    input logic [ `NB_XLEN-1:0] s_sta_offset,

    input logic                s_std_valid,
    input logic                s_std_ready,
    input logic [SQ_IDX_W-1:0] s_std_sq_idx,
    input logic [`NB_XLEN-1:0] s_std_data,

    input logic                 m_ld0_wake_valid,
    input logic [`NB_TAG_W-1:0] m_ld0_wake_tag,
    input logic                 m_ld0_wb_valid,
    input logic [`NB_TAG_W-1:0] m_ld0_wb_tag,
    input logic [ `NB_XLEN-1:0] m_ld0_wb_data,
    input logic                 m_ld0_wb_fault,
    input logic                 m_ld0_cancel,

    input logic                 m_ld1_wake_valid,
    input logic [`NB_TAG_W-1:0] m_ld1_wake_tag,
    input logic                 m_ld1_wb_valid,
    input logic [`NB_TAG_W-1:0] m_ld1_wb_tag,
    input logic [ `NB_XLEN-1:0] m_ld1_wb_data,
    input logic                 m_ld1_wb_fault,
    input logic                 m_ld1_cancel,

    input logic                 m_late_valid,
    input logic [`NB_TAG_W-1:0] m_late_tag,
    input logic [ `NB_XLEN-1:0] m_late_data,

    input logic [            3:0] s_commit_valid,
    input logic [4*`NB_TAG_W-1:0] s_commit_tag,

    input logic [            2:0] m_cready_lq,
    input logic [            2:0] m_cready_sq,
    input logic                   m_fault_valid,
    input logic [  `NB_TAG_W-1:0] m_fault_tag,
    input logic [`NB_CAUSE_W-1:0] m_fault_cause,
    input logic [   `NB_VA_W-1:0] m_fault_vaddr,

    input logic                 s_flush_valid,
    input logic [`NB_TAG_W-1:0] s_flush_tag,
    input logic [`NB_TAG_W-1:0] s_head_tag,

    input logic                 m_squash_valid,
    input logic [`NB_TAG_W-1:0] m_squash_tag,

    // ------------------------------------------------------------------------
    // DTLB ports
    // ------------------------------------------------------------------------
    input logic                       m_tlb0_req_valid,
    input logic [       `NB_VA_W-1:0] m_tlb0_req_vaddr,
    input logic                       m_tlb0_req_store,
    input logic                       m_tlb0_resp_hit,
    input logic [       `NB_PA_W-1:0] m_tlb0_resp_paddr,
    input logic [`NB_TLB_FAULT_W-1:0] m_tlb0_resp_fault,
    input logic                       m_tlb0_resp_io,

    input logic                       m_tlb1_req_valid,
    input logic [       `NB_VA_W-1:0] m_tlb1_req_vaddr,
    input logic                       m_tlb1_req_store,
    input logic                       m_tlb1_resp_hit,
    input logic [       `NB_PA_W-1:0] m_tlb1_resp_paddr,
    input logic [`NB_TLB_FAULT_W-1:0] m_tlb1_resp_fault,
    input logic                       m_tlb1_resp_io,

    input logic                       m_tlb2_req_valid,
    input logic [       `NB_VA_W-1:0] m_tlb2_req_vaddr,
    input logic                       m_tlb2_req_store,
    input logic                       m_tlb2_resp_hit,
    input logic [       `NB_PA_W-1:0] m_tlb2_resp_paddr,
    input logic [`NB_TLB_FAULT_W-1:0] m_tlb2_resp_fault,
    input logic                       m_tlb2_resp_io,

    input logic m_tlb_walk_done,

    // ------------------------------------------------------------------------
    // L1D ports
    // ------------------------------------------------------------------------
    input logic                               m_l1ld0_req_valid,
    input logic [         `NB_PAGE_OFF_W-1:0] m_l1ld0_req_offset,
    input logic [             `NB_SIZE_W-1:0] m_l1ld0_req_size,
    input logic [`NB_PA_W-`NB_PAGE_OFF_W-1:0] m_l1ld0_tag_ppn,
    input logic                               m_l1ld0_tag_kill,
    input logic                               m_l1ld0_resp_valid,
    input logic [             `NB_RESP_W-1:0] m_l1ld0_resp_code,
    input logic [             `NB_MSHR_W-1:0] m_l1ld0_resp_mshr,
    input logic [        8*`NB_WIN_BYTES-1:0] m_l1ld0_resp_data,

    input logic                               m_l1ld1_req_valid,
    input logic [         `NB_PAGE_OFF_W-1:0] m_l1ld1_req_offset,
    input logic [             `NB_SIZE_W-1:0] m_l1ld1_req_size,
    input logic [`NB_PA_W-`NB_PAGE_OFF_W-1:0] m_l1ld1_tag_ppn,
    input logic                               m_l1ld1_tag_kill,
    input logic                               m_l1ld1_resp_valid,
    input logic [             `NB_RESP_W-1:0] m_l1ld1_resp_code,
    input logic [             `NB_MSHR_W-1:0] m_l1ld1_resp_mshr,
    input logic [        8*`NB_WIN_BYTES-1:0] m_l1ld1_resp_data,

    input logic                       m_l1rp_req_valid,
    input logic [       `NB_PA_W-1:0] m_l1rp_req_addr,
    input logic [    `NB_RKIND_W-1:0] m_l1rp_req_kind,
    input logic                       m_l1rp_req_mshr_valid,
    input logic [     `NB_MSHR_W-1:0] m_l1rp_req_mshr,
    input logic                       m_l1rp_resp_valid,
    input logic [     `NB_RESP_W-1:0] m_l1rp_resp_code,
    input logic [     `NB_MSHR_W-1:0] m_l1rp_resp_mshr,
    input logic [8*`NB_WIN_BYTES-1:0] m_l1rp_resp_data,

    input logic                        m_l1wr_req_valid,
    input logic [      `NB_LINE_W-1:0] m_l1wr_req_line,
    input logic [8*`NB_LINE_BYTES-1:0] m_l1wr_req_data,
    input logic [  `NB_LINE_BYTES-1:0] m_l1wr_req_mask,
    input logic                        m_l1wr_req_ordered,
    input logic                        m_l1wr_req_unlock,
    input logic                        m_l1wr_req_uncached,
    input logic                        m_l1wr_resp_valid,
    input logic [                 1:0] m_l1wr_resp_code,
    input logic [      `NB_MSHR_W-1:0] m_l1wr_resp_mshr,

    input logic                  s_l1ev_inv_valid,
    input logic [`NB_LINE_W-1:0] s_l1ev_inv_line,
    input logic                  s_l1ev_fill_valid,
    input logic [`NB_LINE_W-1:0] s_l1ev_fill_line,
    input logic [`NB_MSHR_W-1:0] s_l1ev_fill_mshr,

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr
);

  localparam TAG_W = `NB_TAG_W;
  localparam MAX_COUNT = 3'd4;

  default clocking cb @(posedge clk);
  endclocking

  // ========================================================================
  // Helpers
  // ========================================================================

  // Distance from the head tag, so the oldest op has age zero
  function automatic logic [TAG_W-1:0] age(input logic [TAG_W-1:0] tag);
    return tag - s_head_tag;
  endfunction

  // The op at or after the flush tag is removed in the flush cycle
  function automatic logic flushed(input logic [TAG_W-1:0] tag);
    return s_flush_valid && (age(tag) >= age(s_flush_tag));
  endfunction

  function automatic logic takes_lq(input logic [`NB_OP_W-1:0] op);
    return op != `NB_OP_STORE;
  endfunction

  function automatic logic takes_sq(input logic [`NB_OP_W-1:0] op);
    return (op == `NB_OP_STORE) || (op == `NB_OP_SC) || (op == `NB_OP_AMO) ||
               (op == `NB_OP_FENCE_TSO);
  endfunction

  logic [2:0] lq_alloc_count;
  logic [2:0] sq_alloc_count;

  always_comb begin
    lq_alloc_count = '0;
    sq_alloc_count = '0;
    for (int slot = 0; slot < 4; slot++) begin
      if (s_alloc_valid[slot]) begin
        lq_alloc_count += 3'(takes_lq(s_alloc_op[slot*`NB_OP_W+:`NB_OP_W]));
        sq_alloc_count += 3'(takes_sq(s_alloc_op[slot*`NB_OP_W+:`NB_OP_W]));
      end
    end
  end

  logic idle;
  assign idle = !(s_ld0_ready || s_ld1_ready || s_sta_ready || s_std_ready ||
                    (s_alloc_lq_free != '0) || (s_alloc_sq_free != '0) ||
                    m_ld0_wake_valid || m_ld0_wb_valid || m_ld0_cancel ||
                    m_ld1_wake_valid || m_ld1_wb_valid || m_ld1_cancel ||
                    m_late_valid || (m_cready_lq != '0) || (m_cready_sq != '0) ||
                    m_fault_valid || m_squash_valid ||
                    m_tlb0_req_valid || m_tlb1_req_valid || m_tlb2_req_valid ||
                    m_l1ld0_req_valid || m_l1ld1_req_valid || m_l1rp_req_valid ||
                    m_l1wr_req_valid);

  // ========================================================================
  // Reset
  // ========================================================================
  // Outputs are registered, so they fall from the second cycle of reset
  a_idle_in_reset :
  assert property (rst |=> idle);

  a_apb_idle_in_reset :
  assert property (rst ##1 rst |-> !s_apb_pready);

  // No port takes a transfer in any reset cycle, the first one included
  a_no_accept_in_reset :
  assert property (rst |-> !(s_ld0_ready || s_ld1_ready || s_sta_ready || s_std_ready ||
                             (s_alloc_lq_free != '0) || (s_alloc_sq_free != '0) ||
                             s_apb_pready));

  // ========================================================================
  // Allocation and commit
  // ========================================================================
  a_alloc_in_order :
  assert property (disable iff (rst)
        (s_alloc_valid == 4'b0000) || (s_alloc_valid == 4'b0001) ||
        (s_alloc_valid == 4'b0011) || (s_alloc_valid == 4'b0111) ||
        (s_alloc_valid == 4'b1111));

  a_alloc_within_lq_free :
  assert property (disable iff (rst) lq_alloc_count <= s_alloc_lq_free);

  a_alloc_within_sq_free :
  assert property (disable iff (rst) sq_alloc_count <= s_alloc_sq_free);

  a_free_counts_saturate :
  assert property (disable iff (rst) (s_alloc_lq_free <= MAX_COUNT) && (s_alloc_sq_free <= MAX_COUNT));

  a_no_free_after_flush :
  assert property (disable iff (rst)
        s_flush_valid |=> (s_alloc_lq_free == '0) && (s_alloc_sq_free == '0));

  a_cready_bounded :
  assert property (disable iff (rst) (m_cready_lq <= MAX_COUNT) && (m_cready_sq <= MAX_COUNT));

  a_commit_in_order :
  assert property (disable iff (rst)
        (s_commit_valid == 4'b0000) || (s_commit_valid == 4'b0001) ||
        (s_commit_valid == 4'b0011) || (s_commit_valid == 4'b0111) ||
        (s_commit_valid == 4'b1111));

  // ========================================================================
  // Flush and squash
  // ========================================================================
  a_flush_not_head :
  assert property (disable iff (rst) s_flush_valid |-> (s_flush_tag != s_head_tag));

  // Tags whose late result has gone out and that have not committed since
  logic [(1<<TAG_W)-1:0] late_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      late_seen <= '0;
    end else begin
      for (int slot = 0; slot < 4; slot++) begin
        if (s_commit_valid[slot]) late_seen[s_commit_tag[slot*TAG_W+:TAG_W]] <= 1'b0;
      end
      if (m_late_valid) late_seen[m_late_tag] <= 1'b1;
    end
  end

  a_squash_after_late_result :
  assert property (disable iff (rst)
        m_squash_valid |-> (m_late_valid && (m_late_tag == m_squash_tag)) ||
                           late_seen[m_squash_tag]);

  // ========================================================================
  // Load results
  // ========================================================================

  // Wakeup in L1, writeback or cancel of that tag in L3 of the same pipe,
  // unless a flush removed the load in between
  logic             wake0_d1_valid;
  logic             wake0_d2_valid;
  logic [TAG_W-1:0] wake0_d1_tag;
  logic [TAG_W-1:0] wake0_d2_tag;
  logic             wake1_d1_valid;
  logic             wake1_d2_valid;
  logic [TAG_W-1:0] wake1_d1_tag;
  logic [TAG_W-1:0] wake1_d2_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      wake0_d1_valid <= 1'b0;
      wake0_d2_valid <= 1'b0;
      wake1_d1_valid <= 1'b0;
      wake1_d2_valid <= 1'b0;
    end else begin
      wake0_d1_valid <= m_ld0_wake_valid && !flushed(m_ld0_wake_tag);
      wake0_d2_valid <= wake0_d1_valid && !flushed(wake0_d1_tag);
      wake1_d1_valid <= m_ld1_wake_valid && !flushed(m_ld1_wake_tag);
      wake1_d2_valid <= wake1_d1_valid && !flushed(wake1_d1_tag);
    end
    wake0_d1_tag <= m_ld0_wake_tag;
    wake0_d2_tag <= wake0_d1_tag;
    wake1_d1_tag <= m_ld1_wake_tag;
    wake1_d2_tag <= wake1_d1_tag;
  end

  a_wake0_then_result :
  assert property (disable iff (rst) wake0_d2_valid && !flushed(
      wake0_d2_tag
  ) |-> (m_ld0_wb_valid || m_ld0_cancel) && (m_ld0_wb_tag == wake0_d2_tag));

  a_wake1_then_result :
  assert property (disable iff (rst) wake1_d2_valid && !flushed(
      wake1_d2_tag
  ) |-> (m_ld1_wb_valid || m_ld1_cancel) && (m_ld1_wb_tag == wake1_d2_tag));

  // ========================================================================
  // Load requests to the DTLB and the L1D
  // ========================================================================
  a_l1ld0_with_translation :
  assert property (disable iff (rst)
        m_l1ld0_req_valid |-> m_tlb0_req_valid &&
                              (m_l1ld0_req_offset == m_tlb0_req_vaddr[`NB_PAGE_OFF_W-1:0]));

  a_l1ld1_with_translation :
  assert property (disable iff (rst)
        m_l1ld1_req_valid |-> m_tlb1_req_valid &&
                              (m_l1ld1_req_offset == m_tlb1_req_vaddr[`NB_PAGE_OFF_W-1:0]));

  // A request that did not translate to a cacheable page is killed
  a_l1ld0_kill_untranslated :
  assert property (disable iff (rst)
        m_l1ld0_req_valid ##1
            (!m_tlb0_resp_hit || (m_tlb0_resp_fault != `NB_TLB_OK) || m_tlb0_resp_io)
        |-> m_l1ld0_tag_kill);

  a_l1ld1_kill_untranslated :
  assert property (disable iff (rst)
        m_l1ld1_req_valid ##1
            (!m_tlb1_resp_hit || (m_tlb1_resp_fault != `NB_TLB_OK) || m_tlb1_resp_io)
        |-> m_l1ld1_tag_kill);

  a_l1ld0_tag_from_translation :
  assert property (disable iff (rst)
        m_l1ld0_req_valid ##1 !m_l1ld0_tag_kill
        |-> m_l1ld0_tag_ppn == m_tlb0_resp_paddr[`NB_PA_W-1:`NB_PAGE_OFF_W]);

  a_l1ld1_tag_from_translation :
  assert property (disable iff (rst)
        m_l1ld1_req_valid ##1 !m_l1ld1_tag_kill
        |-> m_l1ld1_tag_ppn == m_tlb1_resp_paddr[`NB_PA_W-1:`NB_PAGE_OFF_W]);

  // ========================================================================
  // Line writes
  // ========================================================================

  // An empty byte mask is only sent to unlock a line
  a_l1wr_mask_or_unlock :
  assert property (disable iff (rst)
        m_l1wr_req_valid |-> (m_l1wr_req_mask != '0) || m_l1wr_req_unlock);

  // A line is not written again before its previous write is answered,
  // because the L1D matches a resent refused write by its line
  a_l1wr_one_per_line :
  assert property (disable iff (rst)
        m_l1wr_req_valid ##1 m_l1wr_req_valid |-> m_l1wr_req_line != $past(
      m_l1wr_req_line
  ));

  a_l1wr_one_per_line_two_back :
  assert property (disable iff (rst)
        m_l1wr_req_valid ##2 m_l1wr_req_valid |->
            m_l1wr_req_line != $past(
      m_l1wr_req_line, 2
  ));

  // ========================================================================
  // Registers
  // ========================================================================
  a_apb_error_with_ready :
  assert property (disable iff (rst) s_apb_pslverr |-> s_apb_pready);

  // ========================================================================
  // Environment: ROB and L1D obligations
  // ========================================================================
  a_l1wr_response_two_later :
  assert property (disable iff (rst) m_l1wr_req_valid |-> ##2 m_l1wr_resp_valid);

  a_l1wr_response_has_request :
  assert property (disable iff (rst) m_l1wr_resp_valid |-> $past(m_l1wr_req_valid, 2));

  a_l1rp_response_two_later :
  assert property (disable iff (rst) m_l1rp_req_valid |-> ##2 m_l1rp_resp_valid);

  a_l1ld0_response_unless_killed :
  assert property (disable iff (rst)
        m_l1ld0_req_valid ##1 !m_l1ld0_tag_kill |-> ##1 m_l1ld0_resp_valid);

  a_l1ld1_response_unless_killed :
  assert property (disable iff (rst)
        m_l1ld1_req_valid ##1 !m_l1ld1_tag_kill |-> ##1 m_l1ld1_resp_valid);

  a_l1ld0_killed_no_response :
  assert property (disable iff (rst)
        m_l1ld0_req_valid ##1 m_l1ld0_tag_kill |-> ##1 !m_l1ld0_resp_valid);

  a_l1ld1_killed_no_response :
  assert property (disable iff (rst)
        m_l1ld1_req_valid ##1 m_l1ld1_tag_kill |-> ##1 !m_l1ld1_resp_valid);

  // ========================================================================
  // Line lock
  // ========================================================================
  // A locked read answered hit takes the lock, and it is held up to the
  // cycle that answers the unlocking write of that line. An invalidation
  // deferred by the lock may be reported in that cycle, after the write.
  localparam LOCK_BOUND = 68;

  logic                  rp_d1_locked;
  logic                  rp_d2_locked;
  logic [`NB_LINE_W-1:0] rp_d1_line;
  logic [`NB_LINE_W-1:0] rp_d2_line;
  logic                  wr_d1_unlock;
  logic                  wr_d2_unlock;
  logic [`NB_LINE_W-1:0] wr_d1_line;
  logic [`NB_LINE_W-1:0] wr_d2_line;
  logic                  lock_valid;
  logic [`NB_LINE_W-1:0] lock_line;
  logic                  lock_unlock_sent;
  logic [           7:0] lock_age;
  logic                  lock_grant;
  logic                  lock_unlock_now;
  logic                  lock_unlock_answer;

  assign lock_grant = rp_d2_locked && m_l1rp_resp_valid && (m_l1rp_resp_code == `NB_RESP_HIT);
  assign lock_unlock_now = lock_valid && m_l1wr_req_valid && m_l1wr_req_unlock &&
                           (m_l1wr_req_line == lock_line);
  assign lock_unlock_answer = lock_valid && wr_d2_unlock && (wr_d2_line == lock_line);

  always_ff @(posedge clk) begin
    if (rst) begin
      rp_d1_locked     <= 1'b0;
      rp_d2_locked     <= 1'b0;
      wr_d1_unlock     <= 1'b0;
      wr_d2_unlock     <= 1'b0;
      lock_valid       <= 1'b0;
      lock_unlock_sent <= 1'b0;
      lock_age         <= '0;
    end else begin
      rp_d1_locked <= m_l1rp_req_valid && (m_l1rp_req_kind == `NB_RKIND_LOCKED);
      rp_d2_locked <= rp_d1_locked;
      wr_d1_unlock <= m_l1wr_req_valid && m_l1wr_req_unlock;
      wr_d2_unlock <= wr_d1_unlock;
      if (lock_grant) begin
        lock_valid       <= 1'b1;
        lock_unlock_sent <= 1'b0;
        lock_age         <= 8'd1;
      end else if (lock_unlock_answer) begin
        lock_valid <= 1'b0;
      end else if (lock_valid) begin
        if (lock_unlock_now) lock_unlock_sent <= 1'b1;
        if (lock_age != '1) lock_age <= lock_age + 8'd1;
      end
    end
    rp_d1_line <= m_l1rp_req_addr[`NB_PA_W-1:`NB_LINE_OFF_W];
    rp_d2_line <= rp_d1_line;
    wr_d1_line <= m_l1wr_req_line;
    wr_d2_line <= wr_d1_line;
    if (lock_grant) lock_line <= rp_d2_line;
  end

  // The locked line keeps write permission, so no invalidation of it is
  // reported and its unlocking write is done
  a_l1_no_inv_of_locked_line :
  assert property (disable iff (rst)
        lock_valid && !lock_unlock_answer && s_l1ev_inv_valid |-> s_l1ev_inv_line != lock_line);

  a_l1_no_inv_at_lock_grant :
  assert property (disable iff (rst)
        lock_grant && s_l1ev_inv_valid |-> s_l1ev_inv_line != rp_d2_line);

  a_l1_unlock_done :
  assert property (disable iff (rst)
        lock_unlock_answer |-> m_l1wr_resp_valid && (m_l1wr_resp_code == `NB_WRESP_DONE));

  // The LSU holds one lock and sends its unlock within the bound
  a_l1_one_lock :
  assert property (disable iff (rst)
        m_l1rp_req_valid && (m_l1rp_req_kind == `NB_RKIND_LOCKED) |->
            !(lock_valid && !lock_unlock_sent));

  a_l1_unlock_within_bound :
  assert property (disable iff (rst)
        lock_valid && !lock_unlock_sent && !lock_unlock_now |-> lock_age < LOCK_BOUND);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind nb_lsu nb_lsu_port_chk #(
    .LQ_IDX_W(LQ_IDX_W),
    .SQ_IDX_W(SQ_IDX_W)
) u_port_chk (.*);
