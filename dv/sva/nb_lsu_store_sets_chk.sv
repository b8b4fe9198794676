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
    input logic [   RECENT-1:0] recent_used,
    input logic [    IDX_W-1:0] recent_index [0:RECENT-1],
    input logic [  ENTRY_W-1:0] recent_entry [0:RECENT-1],
    input logic [   RECENT-1:0] store_copy,
    input logic [   RECENT-1:0] recent_new,
    input logic                 st_write,
    input logic                 ld_read,
    input logic                 st_read,
    input logic [    ROW_W-1:0] train_ld_row,
    input logic [    ROW_W-1:0] train_st_row,
    input logic                 train_ld_has,
    input logic                 train_st_has,
    input logic                 sweep_write,
    input logic [    ROW_W-1:0] sweep_row,
    input logic [          3:0] bank_wr_en,
    input logic [  4*ROW_W-1:0] bank_wr_addr,
    input logic [4*ENTRY_W-1:0] bank_wr_data
);

    localparam BANK_W = IDX_W - ROW_W;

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

    // a mark only on a copy
    a_used_is_valid :
    assert property (@(posedge clk) disable iff (rst) (recent_used & ~recent_valid) == '0);

    // A training takes a copy that was marked in the cycle before its write
    // only when fewer copies were unmarked, besides the one holding its store
    // entry, than it may need.
    logic [RECENT-1:0] used_before;
    logic [RECENT-1:0] held_before;

    always_ff @(posedge clk) begin
        used_before <= recent_used;
        held_before <= store_copy;
    end

    a_second_chance :
    assert property (@(posedge clk) disable iff (rst)
        (st_write && ((recent_new & used_before) != '0)) |->
        ($countones(~used_before & ~held_before) < ((held_before == '0) ? 2 : 1)));

    // the sweep leaves no copy of the row it cleared
    logic             swept_last;
    logic [ROW_W-1:0] swept_row;
    logic [RECENT-1:0] swept_copy;

    always_ff @(posedge clk) begin
        swept_last <= !rst && sweep_write;
        swept_row  <= sweep_row;
    end

    always_comb begin
        for (int r = 0; r < RECENT; r++) swept_copy[r] = (recent_index[r][ROW_W-1:0] == swept_row);
    end

    a_sweep_drops_copies :
    assert property (@(posedge clk) disable iff (rst)
        swept_last |-> (recent_valid & swept_copy) == '0);

    // A copy that serves an access without its bank is marked, unless the
    // same edge replaces or drops it.
    logic [IDX_W-1:0] index_before[0:RECENT-1];

    always_ff @(posedge clk) begin
        for (int r = 0; r < RECENT; r++) index_before[r] <= recent_index[r];
    end

    for (genvar s = 0; s < 4; s++) begin : g_mark
        for (genvar r = 0; r < RECENT; r++) begin : g_copy
            a_serving_copy_marked :
            assert property (@(posedge clk) disable iff (rst)
                (access[s] && !granted[s] && recent_valid[r] &&
                 (recent_index[r] == alloc_ssit[s*IDX_W+:IDX_W])) |=>
                (recent_used[r] || !recent_valid[r] || (recent_index[r] != index_before[r])));
        end
    end

    // Every copy equals its table entry, checked against a shadow of the
    // bank writes, except in the cycle in which the load entry of a training
    // within one bank is still on its way to the table.
    logic [ENTRY_W-1:0] table_shadow[0:(1<<IDX_W)-1];

    always_ff @(posedge clk) begin
        for (int b = 0; b < 4; b++) begin
            if (bank_wr_en[b]) begin
                table_shadow[{BANK_W'(b), bank_wr_addr[b*ROW_W+:ROW_W]}] <=
                    bank_wr_data[b*ENTRY_W+:ENTRY_W];
            end
        end
    end

    for (genvar r = 0; r < RECENT; r++) begin : g_table
        a_copy_equals_shadow :
        assert property (@(posedge clk) disable iff (rst)
            (recent_valid[r] && !ld_write_late) |->
            (table_shadow[recent_index[r]] == recent_entry[r]));
    end

    // A training read of the row the sweep clears in that cycle counts as
    // invalid when the entries are combined.
    logic ld_swept_seen;
    logic st_swept_seen;

    always_ff @(posedge clk) begin
        if (ld_read) ld_swept_seen <= sweep_write && (sweep_row == train_ld_row);
        if (st_read) st_swept_seen <= sweep_write && (sweep_row == train_st_row);
    end

    a_swept_load_read_invalid :
    assert property (@(posedge clk) disable iff (rst) (st_write && ld_swept_seen) |-> !train_ld_has);

    a_swept_store_read_invalid :
    assert property (@(posedge clk) disable iff (rst) (st_write && st_swept_seen) |-> !train_st_has);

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
    .recent_used      (recent_used_reg),
    .recent_index     (recent_index_reg),
    .recent_entry     (recent_entry_reg),
    .store_copy       (st_match),
    .recent_new       (new_copy),
    .st_write         (st_write),
    .ld_read          (ld_read),
    .st_read          (st_read),
    .train_ld_row     (train_ld_row_reg),
    .train_st_row     (train_st_row_reg),
    .train_ld_has     (train_ld_has),
    .train_st_has     (train_st_has),
    .sweep_write      (sweep_write),
    .sweep_row        (sweep_row_reg),
    .bank_wr_en       ({g_bank[3].wr_en, g_bank[2].wr_en, g_bank[1].wr_en, g_bank[0].wr_en}),
    .bank_wr_addr     ({g_bank[3].wr_addr, g_bank[2].wr_addr, g_bank[1].wr_addr,
                        g_bank[0].wr_addr}),
    .bank_wr_data     ({g_bank[3].wr_data, g_bank[2].wr_data, g_bank[1].wr_data,
                        g_bank[0].wr_data})
);
