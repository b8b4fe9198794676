// ============================================================================
// nb_lsu_known_chk.sv : known control outputs after reset
// ============================================================================

module nb_lsu_known_chk (
    input logic       clk,
    input logic       rst,

    input logic [2:0] s_alloc_lq_free,
    input logic [2:0] s_alloc_sq_free,
    input logic       s_ld0_ready,
    input logic       s_ld1_ready,
    input logic       s_sta_ready,
    input logic       s_std_ready,

    input logic       m_ld0_wake_valid,
    input logic       m_ld0_wb_valid,
    input logic       m_ld0_wb_fault,
    input logic       m_ld0_cancel,
    input logic       m_ld1_wake_valid,
    input logic       m_ld1_wb_valid,
    input logic       m_ld1_wb_fault,
    input logic       m_ld1_cancel,
    input logic       m_late_valid,

    input logic [2:0] m_cready_lq,
    input logic [2:0] m_cready_sq,
    input logic       m_fault_valid,
    input logic       m_squash_valid,

    input logic       m_tlb0_req_valid,
    input logic       m_tlb0_req_store,
    input logic       m_tlb1_req_valid,
    input logic       m_tlb1_req_store,
    input logic       m_tlb2_req_valid,
    input logic       m_tlb2_req_store,

    input logic       m_l1ld0_req_valid,
    input logic       m_l1ld0_tag_kill,
    input logic       m_l1ld1_req_valid,
    input logic       m_l1ld1_tag_kill,
    input logic       m_l1rp_req_valid,
    input logic       m_l1rp_req_mshr_valid,
    input logic       m_l1wr_req_valid,
    input logic       m_l1wr_req_ordered,
    input logic       m_l1wr_req_unlock,
    input logic       m_l1wr_req_uncached,

    input logic       s_apb_pready,
    input logic       s_apb_pslverr
);

    // ------------------------------------------------------------------------
    // Outputs that must be known in every cycle
    // ------------------------------------------------------------------------
    logic [32:0] always_known;

    assign always_known = {
        s_alloc_lq_free, s_alloc_sq_free, s_ld0_ready, s_ld1_ready, s_sta_ready, s_std_ready,
        m_ld0_wake_valid, m_ld0_wb_valid, m_ld0_cancel, m_ld1_wake_valid, m_ld1_wb_valid,
        m_ld1_cancel, m_late_valid, m_cready_lq, m_cready_sq, m_fault_valid, m_squash_valid,
        m_tlb0_req_valid, m_tlb1_req_valid, m_tlb2_req_valid, m_l1ld0_req_valid,
        m_l1ld1_req_valid, m_l1rp_req_valid, m_l1wr_req_valid, s_apb_pready
    };

    // ------------------------------------------------------------------------
    // Qualifiers, known while their valid is high
    // ------------------------------------------------------------------------
    logic l1ld0_req_last;
    logic l1ld1_req_last;
    logic released;
    int   checked;

    always_ff @(posedge clk) begin
        l1ld0_req_last <= m_l1ld0_req_valid;
        l1ld1_req_last <= m_l1ld1_req_valid;
    end

    // Checked at the falling edge, because some outputs follow inputs of the
    // same cycle and the testbench drives inputs just after the rising edge.
    initial begin
        released = 1'b0;
        checked  = 0;
    end

    always @(negedge clk) begin
        if (!rst && !$isunknown(rst)) released = 1'b1;
        if (released && !rst) begin
            checked++;
            if ($isunknown(always_known))
                $error("control output unknown after reset: %b", always_known);
            if (m_ld0_wb_valid && $isunknown(m_ld0_wb_fault)) $error("m_ld0_wb_fault unknown");
            if (m_ld1_wb_valid && $isunknown(m_ld1_wb_fault)) $error("m_ld1_wb_fault unknown");
            if (m_tlb0_req_valid && $isunknown(m_tlb0_req_store)) $error("m_tlb0_req_store unknown");
            if (m_tlb1_req_valid && $isunknown(m_tlb1_req_store)) $error("m_tlb1_req_store unknown");
            if (m_tlb2_req_valid && $isunknown(m_tlb2_req_store)) $error("m_tlb2_req_store unknown");
            if (l1ld0_req_last && $isunknown(m_l1ld0_tag_kill)) $error("m_l1ld0_tag_kill unknown");
            if (l1ld1_req_last && $isunknown(m_l1ld1_tag_kill)) $error("m_l1ld1_tag_kill unknown");
            if (m_l1rp_req_valid && $isunknown(m_l1rp_req_mshr_valid))
                $error("m_l1rp_req_mshr_valid unknown");
            if (m_l1wr_req_valid &&
                $isunknown({m_l1wr_req_ordered, m_l1wr_req_unlock, m_l1wr_req_uncached}))
                $error("m_l1wr_req qualifiers unknown");
            if (s_apb_pready && $isunknown(s_apb_pslverr)) $error("s_apb_pslverr unknown");
        end
    end

    final $display("known outputs: %0d cycles checked in %m", checked);

endmodule

bind nb_lsu nb_lsu_known_chk u_known_chk (.*);
