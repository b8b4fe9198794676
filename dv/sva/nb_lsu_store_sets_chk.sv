// ============================================================================
// nb_lsu_store_sets_chk.sv : predictor bank and recent-copy rules
// ============================================================================

module nb_lsu_store_sets_chk #(
    parameter RECENT  = 8,
    parameter IDX_W   = 11,
    parameter ROW_W   = 9,
    parameter ENTRY_W = 7
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 init_done,
    input logic [          3:0] access,
    input logic [          3:0] granted,
    input logic [          3:0] served,
    input logic [          3:0] recent_hit,
    input logic [  4*IDX_W-1:0] alloc_ssit,
    input logic [          3:0] train_read_bank,
    input logic                 ld_write_late,
    input logic [          3:0] look_ld,
    input logic [          3:0] look_st,
    input logic [4*ENTRY_W-1:0] look_entry,
    input logic [4*ENTRY_W-1:0] look_ram_entry,
    input logic [4*ENTRY_W-1:0] look_recent_entry,
    input logic [          3:0] pred_valid,
    input logic [   RECENT-1:0] recent_valid,
    input logic [    IDX_W-1:0] recent_index [0:RECENT-1]
);

    // ========================================================================
    // Bank arbitration
    // ========================================================================
    for (genvar b = 0; b < 4; b++) begin : g_bank
        logic [3:0] bank_grant;
        for (genvar s = 0; s < 4; s++) begin : g_slot
            assign bank_grant[s] = granted[s] && (alloc_ssit[s*IDX_W+ROW_W+:2] == b);
        end

        // one read per bank, and none beside a training read
        a_one_read_per_bank :
        assert property (@(posedge clk) disable iff (rst)
            $onehot0(bank_grant) && !(train_read_bank[b] && (|bank_grant)));
    end

    a_grant_needs_access :
    assert property (@(posedge clk) disable iff (rst) (granted & ~access) == 4'b0000);

    a_served_needs_access :
    assert property (@(posedge clk) disable iff (rst) (served & ~access) == 4'b0000);

    a_granted_is_served :
    assert property (@(posedge clk) disable iff (rst) (granted & ~served) == 4'b0000);

    a_no_prediction_before_init :
    assert property (@(posedge clk) disable iff (rst) !init_done |-> (pred_valid == 4'b0000));

    a_prediction_of_a_load :
    assert property (@(posedge clk) disable iff (rst) (pred_valid & ~look_ld) == 4'b0000);

    // ========================================================================
    // Recent copies
    // ========================================================================
    // no index held twice
    for (genvar i = 0; i < RECENT; i++) begin : g_unique
        for (genvar j = i + 1; j < RECENT; j++) begin : g_other
            a_recent_unique :
            assert property (@(posedge clk) disable iff (rst)
                !(recent_valid[i] && recent_valid[j] && (recent_index[i] == recent_index[j])));
        end
    end

    // A copy equals the table, except that the load entry of a training whose
    // two entries share a bank reaches the table one cycle after its copy.
    for (genvar s = 0; s < 4; s++) begin : g_copy
        a_recent_equals_table :
        assert property (@(posedge clk) disable iff (rst)
            (granted[s] && recent_hit[s] && !ld_write_late) |=>
            (look_ram_entry[s*ENTRY_W+:ENTRY_W] == look_recent_entry[s*ENTRY_W+:ENTRY_W]));

        a_lookup_uses_copy :
        assert property (@(posedge clk) disable iff (rst)
            (access[s] && recent_hit[s]) |=>
            (look_entry[s*ENTRY_W+:ENTRY_W] == look_recent_entry[s*ENTRY_W+:ENTRY_W]) &&
            (look_ld[s] || look_st[s]));

        a_lookup_needs_read_or_copy :
        assert property (@(posedge clk) disable iff (rst)
            (access[s] && !granted[s] && !recent_hit[s]) |=> !(look_ld[s] || look_st[s]));
    end

endmodule

bind nb_lsu_store_sets nb_lsu_store_sets_chk #(
    .RECENT (RECENT),
    .IDX_W  (IDX_W),
    .ROW_W  (ROW_W),
    .ENTRY_W(ENTRY_W)
) u_store_sets_chk (
    .clk              (clk),
    .rst              (rst),
    .init_done        (init_done_reg),
    .access           (access),
    .granted          (granted),
    .served           (served),
    .recent_hit       ({g_access[3].recent_hit, g_access[2].recent_hit,
                        g_access[1].recent_hit, g_access[0].recent_hit}),
    .alloc_ssit       (alloc_ssit),
    .train_read_bank  (train_read_bank),
    .ld_write_late    (ld_write_late),
    .look_ld          (look_ld_reg),
    .look_st          (look_st_reg),
    .look_entry       ({look_entry[3], look_entry[2], look_entry[1], look_entry[0]}),
    .look_ram_entry   ({bank_rd_data[look_bank_reg[3]], bank_rd_data[look_bank_reg[2]],
                        bank_rd_data[look_bank_reg[1]], bank_rd_data[look_bank_reg[0]]}),
    .look_recent_entry({look_recent_entry_reg[3], look_recent_entry_reg[2],
                        look_recent_entry_reg[1], look_recent_entry_reg[0]}),
    .pred_valid       (pred_valid),
    .recent_valid     (recent_valid_reg),
    .recent_index     (recent_index_reg)
);
