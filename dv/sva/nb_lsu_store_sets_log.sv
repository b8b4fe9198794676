// ============================================================================
// nb_lsu_store_sets_log.sv : per-squash predictor log
// ============================================================================

module nb_lsu_store_sets_log #(
    parameter LQ_IDX_W     = 7,
    parameter SQ_PTR_W     = 7,
    parameter LFST_ENTRIES = 64,
    parameter ROW_W        = 9,
    parameter ENTRY_W      = 7
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          enable,
    input logic                          init_done,
    input logic                          flush_valid,
    input logic [                   3:0] alloc_ld,
    input logic [                   3:0] alloc_st,
    input logic [                   3:0] access,
    input logic [                   3:0] granted,
    input logic [                   3:0] served,
    input logic [                   3:0] alloc_valid,
    input logic [     4*`NB_TAG_W-1:0]   alloc_tag,
    input logic [    4*`NB_XLEN-1:0]     alloc_pc,
    input logic [      4*LQ_IDX_W-1:0]   alloc_lq_idx,
    input logic [      4*SQ_PTR_W-1:0]   alloc_sq_ptr,
    input logic [4*`NB_SSIT_IDX_W-1:0]   alloc_ssit,
    input logic                          train_busy,
    input logic [                   3:0] train_read_bank,
    input logic                          train_entry_write,
    input logic [         ENTRY_W-1:0]   train_entry,
    input logic                          train_valid,
    input logic [  `NB_SSIT_IDX_W-1:0]   train_load_ssit,
    input logic [  `NB_SSIT_IDX_W-1:0]   train_store_ssit,
    input logic [       `NB_TAG_W-1:0]   squash_tag,
    input logic [                   3:0] bank_wr_en,
    input logic [         4*ROW_W-1:0]   bank_wr_addr,
    input logic [       4*ENTRY_W-1:0]   bank_wr_data,
    input logic [                   3:0] look_ld,
    input logic [       4*ENTRY_W-1:0]   look_entry,
    input logic [      4*LQ_IDX_W-1:0]   look_lq_idx,
    input logic [                   3:0] pred_valid,
    input logic [      4*SQ_PTR_W-1:0]   pred_sq_ptr,
    input logic [    LFST_ENTRIES-1:0]   lfst_valid,
    input logic [        SQ_PTR_W-1:0]   lfst_ptr     [0:LFST_ENTRIES-1],
    input logic [                   1:0] wr_valid,
    input logic [      2*LQ_IDX_W-1:0]   wr_idx,
    input logic [     2*`NB_WAKE_W-1:0]  wr_wake,
    input logic [                   1:0] wr_unres,
    input logic [                   1:0] l3_pred
);

    localparam IDX_W = `NB_SSIT_IDX_W;
    localparam ID_W = ENTRY_W - 1;

    // ========================================================================
    // State
    // ========================================================================
    bit                  log_on;
    longint              cycle;
    int                  squash_count;

    // what was allocated where
    logic [`NB_XLEN-1:0] pc_of_tag   [0:(1<<`NB_TAG_W)-1];
    logic [LQ_IDX_W-1:0] lq_of_tag   [0:(1<<`NB_TAG_W)-1];
    logic [`NB_XLEN-1:0] pc_of_ssit  [0:(1<<IDX_W)-1];
    logic [`NB_XLEN-1:0] pc_of_sq    [0:(1<<SQ_PTR_W)-1];
    logic [ ENTRY_W-1:0] ssit_shadow [0:(1<<IDX_W)-1];

    // lookup of every load, by LQ entry
    string               read_text   [0:(1<<LQ_IDX_W)-1];
    string               look_text   [0:(1<<LQ_IDX_W)-1];
    bit                  look_pred   [0:(1<<LQ_IDX_W)-1];

    // one open record per trained load, closed by its next instance
    typedef struct {
        int                   number;
        logic [IDX_W-1:0]     load_ssit;
        logic [IDX_W-1:0]     store_ssit;
        bit                   trained;
        bit                   watching;
        logic [LQ_IDX_W-1:0]  lq_idx;
        int                   flushes;
        longint               squash_cycle;
        longint               alloc_cycle;
        bit                   early;
    } record_t;

    record_t records[$];

    initial begin
        log_on       = $test$plusargs("PRED_LOG");
        cycle        = 0;
        squash_count = 0;
    end

    // ========================================================================
    // Text
    // ========================================================================
    function automatic string entry_text(logic [ENTRY_W-1:0] entry);
        return entry[ID_W] ? $sformatf("set %0d", entry[ID_W-1:0]) : "invalid";
    endfunction

    function automatic string ptr_text(logic [SQ_PTR_W-1:0] ptr);
        return $sformatf("sq %0d.%0d (pc %h)", ptr[SQ_PTR_W-1], ptr[SQ_PTR_W-2:0], pc_of_sq[ptr]);
    endfunction

    // the earlier slot that took the bank, else the other cause
    function automatic string lost_text(int slot);
        logic [1:0] bank;
        string      text;
        bank = alloc_ssit[slot*IDX_W+ROW_W+:2];
        text = "";
        for (int o = 0; o < slot; o++) begin
            if (access[o] && (alloc_ssit[o*IDX_W+ROW_W+:2] == bank)) begin
                text = $sformatf("bank %0d taken by slot %0d pc %h", bank, o,
                                 alloc_pc[o*`NB_XLEN+:`NB_XLEN]);
            end
        end
        if (text == "" && train_read_bank[bank]) text = "bank taken by a training read";
        if (text == "" && !enable) text = "predictor off";
        return text;
    endfunction

    function automatic void close(int r, string outcome);
        record_t rec;
        rec = records[r];
        $display("PRED_LOG squash %0d next instance: lq %0d, allocated %0d cycles after the squash%s, %0d flushes since, %s",
                 rec.number, rec.lq_idx, rec.alloc_cycle - rec.squash_cycle,
                 rec.early ? " before training ended" : "", rec.flushes, look_text[rec.lq_idx]);
        $display("PRED_LOG squash %0d outcome: %s", rec.number, outcome);
        records.delete(r);
    endfunction

    // ========================================================================
    // Log (+PRED_LOG)
    // ========================================================================
    always @(posedge clk) begin
        if (log_on && !rst) begin
            cycle <= cycle + 1;

            // allocation
            for (int s = 0; s < 4; s++) begin
                logic [IDX_W-1:0]    idx;
                logic [LQ_IDX_W-1:0] at;
                logic [`NB_TAG_W-1:0] tag;
                idx = alloc_ssit[s*IDX_W+:IDX_W];
                at  = alloc_lq_idx[s*LQ_IDX_W+:LQ_IDX_W];
                tag = alloc_tag[s*`NB_TAG_W+:`NB_TAG_W];
                if (alloc_valid[s]) pc_of_tag[tag] = alloc_pc[s*`NB_XLEN+:`NB_XLEN];
                if (alloc_ld[s] || alloc_st[s]) pc_of_ssit[idx] = alloc_pc[s*`NB_XLEN+:`NB_XLEN];
                if (alloc_st[s]) pc_of_sq[alloc_sq_ptr[s*SQ_PTR_W+:SQ_PTR_W]] = alloc_pc[s*`NB_XLEN+:`NB_XLEN];
                if (alloc_ld[s] && !flush_valid) begin
                    lq_of_tag[tag] = at;
                    read_text[at]  = granted[s] ? "read" :
                                     served[s] ? {"recent copy (", lost_text(s), ")"} :
                                     {"not read (", lost_text(s), ")"};
                    look_text[at]  = {read_text[at], ", no prediction"};
                    look_pred[at]  = 1'b0;

                    // the squashed load commits with the replayed value, so the next one is new
                    foreach (records[r]) begin
                        if (!records[r].watching && (records[r].load_ssit == idx)) begin
                            records[r].early       = !records[r].trained;
                            records[r].watching    = 1'b1;
                            records[r].lq_idx      = at;
                            records[r].alloc_cycle = cycle;
                        end
                    end
                end
            end

            // lookup, one cycle later
            for (int s = 0; s < 4; s++) begin
                if (look_ld[s]) begin
                    logic [ID_W-1:0]     id;
                    logic [LQ_IDX_W-1:0] at;
                    id = look_entry[s*ENTRY_W+:ID_W];
                    at = look_lq_idx[s*LQ_IDX_W+:LQ_IDX_W];
                    look_text[at] = $sformatf("%s, entry %s, lfst %s, prediction %s%s", read_text[at],
                                              entry_text(look_entry[s*ENTRY_W+:ENTRY_W]),
                                              lfst_valid[id] ? ptr_text(lfst_ptr[id]) : "invalid",
                                              pred_valid[s] ? ptr_text(pred_sq_ptr[s*SQ_PTR_W+:SQ_PTR_W]) : "none",
                                              flush_valid ? " (flush in lookup)" : "");
                    look_pred[at] = pred_valid[s];
                end
            end

            // outcome at the entry write of the next instance
            for (int p = 0; p < 2; p++) begin
                logic [`NB_WAKE_W-1:0] wake;
                wake = wr_wake[p*`NB_WAKE_W+:`NB_WAKE_W];
                for (int r = records.size() - 1; r >= 0; r--) begin
                    if (records[r].watching && wr_valid[p] &&
                        (wr_idx[p*LQ_IDX_W+:LQ_IDX_W] == records[r].lq_idx)) begin
                        if (wake == `NB_WAKE_PRED) begin
                            close(r, "waited, parked on the predicted store");
                        end else if (wake == `NB_WAKE_STORE) begin
                            close(r, "parked on an overlapping store found by the search");
                        end else if (wake != `NB_WAKE_NONE) begin
                            // parked for another cause; its next execution decides
                        end else if (l3_pred[p]) begin
                            close(r, $sformatf("did not wait, the predicted store had resolved (unresolved flag %0d)",
                                               wr_unres[p]));
                        end else if (look_pred[records[r].lq_idx]) begin
                            close(r, $sformatf("did not wait, the prediction did not reach L3 (unresolved flag %0d)",
                                               wr_unres[p]));
                        end else begin
                            close(r, $sformatf("did not wait, no prediction (unresolved flag %0d)", wr_unres[p]));
                        end
                    end
                end
            end

            // a flush removes a watched instance that had not executed
            if (flush_valid) begin
                foreach (records[r]) begin
                    records[r].watching = 1'b0;
                    records[r].flushes++;
                end
            end

            // squash and training request
            if (train_valid) begin
                record_t rec;
                bit      dropped;
                squash_count++;
                dropped = train_busy || !enable || !init_done;
                $display("PRED_LOG squash %0d at cycle %0d: load pc %h (ssit %h), store pc %h (ssit %h)",
                         squash_count, cycle, pc_of_tag[squash_tag], train_load_ssit,
                         pc_of_ssit[train_store_ssit], train_store_ssit);
                $display("PRED_LOG squash %0d squashed instance: %s", squash_count,
                         look_text[lq_of_tag[squash_tag]]);
                if (dropped) begin
                    $display("PRED_LOG squash %0d training dropped (%s)", squash_count,
                             !init_done ? "first sweep not done" :
                             !enable ? "predictor off" : "training busy");
                end
                for (int r = records.size() - 1; r >= 0; r--) begin
                    if (records[r].load_ssit == train_load_ssit) begin
                        $display("PRED_LOG squash %0d outcome: squashed again before an instance was watched",
                                 records[r].number);
                        records.delete(r);
                    end
                end
                rec.number     = squash_count;
                rec.load_ssit  = train_load_ssit;
                rec.store_ssit = train_store_ssit;
                rec.trained    = dropped;
                rec.watching   = 1'b0;
                rec.lq_idx       = '0;
                rec.flushes      = 0;
                rec.squash_cycle = cycle;
                rec.alloc_cycle  = 0;
                rec.early        = 1'b0;
                records.push_back(rec);
            end

            // both entries are written with one value, copies and store bank first
            if (train_entry_write) begin
                foreach (records[r]) begin
                    if (!records[r].trained) begin
                        records[r].trained = 1'b1;
                        $display("PRED_LOG squash %0d after training: load %s, store %s (was load %s, store %s)",
                                 records[r].number, entry_text(train_entry), entry_text(train_entry),
                                 entry_text(ssit_shadow[records[r].load_ssit]),
                                 entry_text(ssit_shadow[records[r].store_ssit]));
                    end
                end
            end

            // SSIT copy from the write ports
            for (int b = 0; b < 4; b++) begin
                if (bank_wr_en[b]) begin
                    ssit_shadow[{b[1:0], bank_wr_addr[b*ROW_W+:ROW_W]}] <= bank_wr_data[b*ENTRY_W+:ENTRY_W];
                end
            end
        end
    end

    final begin
        if (log_on) begin
            foreach (records[r]) $display("PRED_LOG squash %0d outcome: no later instance executed",
                                          records[r].number);
            $display("PRED_LOG %0d squashes trained the predictor", squash_count);
        end
    end

endmodule

bind nb_lsu nb_lsu_store_sets_log #(
    .LQ_IDX_W    (LQ_IDX_W),
    .SQ_PTR_W    (SQ_PTR_W),
    .LFST_ENTRIES(LFST_ENTRIES),
    .ROW_W       ($clog2(SSIT_ENTRIES / 4)),
    .ENTRY_W     ($clog2(LFST_ENTRIES) + 1)
) u_store_sets_log (
    .clk             (clk),
    .rst             (rst),
    .enable          (u_store_sets.enable),
    .init_done       (u_store_sets.init_done_reg),
    .flush_valid     (s_flush_valid),
    .alloc_ld        (u_store_sets.alloc_ld),
    .alloc_st        (u_store_sets.alloc_st),
    .access          (u_store_sets.access),
    .granted         (u_store_sets.granted),
    .served          (u_store_sets.served),
    .alloc_valid     (s_alloc_valid),
    .alloc_tag       (s_alloc_tag),
    .alloc_pc        (s_alloc_pc),
    .alloc_lq_idx    (lq_alloc_idx),
    .alloc_sq_ptr    (sq_alloc_ptr),
    .alloc_ssit      (alloc_ssit),
    .train_busy      (u_store_sets.train_step_reg != 3'd0),
    .train_read_bank (u_store_sets.train_read_bank),
    .train_entry_write(u_store_sets.st_write),
    .train_entry     (u_store_sets.train_wr_entry),
    .train_valid     (train_valid),
    .train_load_ssit (train_load_ssit),
    .train_store_ssit(train_store_ssit),
    .squash_tag      (m_squash_tag),
    .bank_wr_en      ({u_store_sets.g_bank[3].wr_en, u_store_sets.g_bank[2].wr_en,
                       u_store_sets.g_bank[1].wr_en, u_store_sets.g_bank[0].wr_en}),
    .bank_wr_addr    ({u_store_sets.g_bank[3].wr_addr, u_store_sets.g_bank[2].wr_addr,
                       u_store_sets.g_bank[1].wr_addr, u_store_sets.g_bank[0].wr_addr}),
    .bank_wr_data    ({u_store_sets.g_bank[3].wr_data, u_store_sets.g_bank[2].wr_data,
                       u_store_sets.g_bank[1].wr_data, u_store_sets.g_bank[0].wr_data}),
    .look_ld         (u_store_sets.look_ld_reg),
    .look_entry      ({u_store_sets.look_entry[3], u_store_sets.look_entry[2],
                       u_store_sets.look_entry[1], u_store_sets.look_entry[0]}),
    .look_lq_idx     ({u_store_sets.look_lq_idx_reg[3], u_store_sets.look_lq_idx_reg[2],
                       u_store_sets.look_lq_idx_reg[1], u_store_sets.look_lq_idx_reg[0]}),
    .pred_valid      (pred_valid),
    .pred_sq_ptr     (pred_sq_ptr),
    .lfst_valid      (u_store_sets.lfst_valid),
    .lfst_ptr        (u_store_sets.lfst_ptr),
    .wr_valid        (wr_valid),
    .wr_idx          (wr_idx),
    .wr_wake         (wr_wake),
    .wr_unres        (wr_unres),
    .l3_pred         ({u_load_pipe1.u_merge.l3_pred_vld_reg, u_load_pipe0.u_merge.l3_pred_vld_reg})
);
