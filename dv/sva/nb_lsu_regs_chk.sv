// ============================================================================
// nb_lsu_regs_chk.sv : APB protocol and mode change rules
// ============================================================================

module nb_lsu_regs_chk (
    input logic        clk,
    input logic        rst,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        mode,
    input logic [ 1:0] filter,
    input logic        achk_en,
    input logic        mode_hold,
    input logic        lq_empty,
    input logic        sq_empty,
    input logic        sb_empty
);

    wire setup = s_apb_psel && !s_apb_penable;
    wire access = s_apb_psel && s_apb_penable;

    // ========================================================================
    // Requester rules
    // ========================================================================
    a_enable_needs_select :
    assert property (@(posedge clk) disable iff (rst) s_apb_penable |-> s_apb_psel);
    a_setup_then_access :
    assert property (@(posedge clk) disable iff (rst) setup |=> access);
    a_access_after_setup :
    assert property (@(posedge clk) disable iff (rst) $rose(s_apb_penable) |-> $past(setup));
    a_access_stable :
    assert property (@(posedge clk) disable iff (rst) access |-> $stable(
        s_apb_paddr
    ) && $stable(
        s_apb_pwrite
    ) && (!s_apb_pwrite || $stable(
        s_apb_pwdata
    )));
    a_access_ends :
    assert property (@(posedge clk) disable iff (rst) access && s_apb_pready |=> !s_apb_penable);

    // ========================================================================
    // Completer rules
    // ========================================================================
    a_ready_in_reset :
    assert property (@(posedge clk) rst |-> !s_apb_pready);
    a_ready_after_reset :
    assert property (@(posedge clk) !rst |-> s_apb_pready);
    a_error_in_access :
    assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> access);
    a_read_known :
    assert property (@(posedge clk) disable iff (rst) access && !s_apb_pwrite |-> !$isunknown(
        s_apb_prdata
    ) && !$isunknown(
        s_apb_pslverr
    ));

    // ========================================================================
    // Mode change
    // ========================================================================
    a_mode_when_drained :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) && !$stable(
        mode
    ) |-> $past(
        mode_hold && lq_empty && sq_empty && sb_empty
    ));
    // ========================================================================
    // Filter and address check enable
    // ========================================================================
    a_filter_from_write :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) && !$stable(
        {achk_en, filter}
    ) |-> $past(
        s_apb_psel && s_apb_penable && s_apb_pwrite && (s_apb_paddr == 12'h008)
    ));
    a_check_off_after_reset :
    assert property (@(posedge clk) $past(rst) && !rst |-> !achk_en);

    a_hold_known :
    assert property (@(posedge clk) disable iff (rst) !$isunknown(mode_hold) && !$isunknown(mode));

endmodule

bind nb_lsu_regs nb_lsu_regs_chk u_regs_chk (
    .clk          (clk),
    .rst          (rst),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .mode         (mode),
    .filter       (filter),
    .achk_en      (achk_en),
    .mode_hold    (mode_hold),
    .lq_empty     (lq_empty),
    .sq_empty     (sq_empty),
    .sb_empty     (sb_empty)
);
