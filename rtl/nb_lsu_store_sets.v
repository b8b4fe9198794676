// ============================================================================
// nb_lsu_store_sets.v : store-set dependence predictor
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_sets #(
    parameter LQ_DEPTH     = 96,
    parameter SQ_DEPTH     = 64,
    parameter SSIT_ENTRIES = 2048,
    parameter LFST_ENTRIES = 64,
    parameter LQ_IDX_W     = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W     = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W     = SQ_IDX_W + 1
) (
    input wire        clk,
    input wire        rst,
    input wire        enable,
    input wire [31:0] clear_period,

    // allocation group
    input  wire [                 3:0] alloc_ld,
    input  wire [                 3:0] alloc_st,
    // Only PC[11:1] index the table, so the upper PC bits are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      4*`NB_XLEN-1:0] alloc_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      4*LQ_IDX_W-1:0] alloc_lq_idx,
    input  wire [      4*SQ_PTR_W-1:0] alloc_sq_ptr,
    output wire [4*`NB_SSIT_IDX_W-1:0] alloc_ssit,

    // prediction, one cycle after allocation
    output wire [           3:0] pred_valid,
    output wire [4*LQ_IDX_W-1:0] pred_lq_idx,
    output wire [4*SQ_PTR_W-1:0] pred_sq_ptr,

    // store resolve, flush and training
    input wire                      res_valid,
    input wire [      SQ_PTR_W-1:0] res_ptr,
    input wire                      flush_valid,
    input wire                      train_valid,
    input wire [`NB_SSIT_IDX_W-1:0] train_load_ssit,
    input wire [`NB_SSIT_IDX_W-1:0] train_store_ssit,

    output wire cnt_conflict
);

    // ========================================================================
    // Sizes
    // ========================================================================
    localparam SLOTS = 4;
    localparam BANKS = 4;
    localparam BANK_W = 2;
    localparam ROWS = SSIT_ENTRIES / BANKS;
    localparam ROW_W = $clog2(ROWS);
    localparam IDX_W = `NB_SSIT_IDX_W;
    localparam ID_W = $clog2(LFST_ENTRIES);
    localparam ENTRY_W = ID_W + 1;
    localparam PC_W = `NB_XLEN;

    localparam RECENT = 8;
    localparam RECENT_W = 3;
    localparam [RECENT_W-1:0] RECENT_NEXT = 1;

    localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};

    // training steps
    localparam [2:0] TR_IDLE = 3'd0;
    localparam [2:0] TR_READ_LD = 3'd1;
    localparam [2:0] TR_READ_ST = 3'd2;
    localparam [2:0] TR_WRITE_ST = 3'd3;
    localparam [2:0] TR_WRITE_LD = 3'd4;

    // ========================================================================
    // SSIT index
    // ========================================================================
    // The bank is PC[2:1] folded with PC[4:3], so four consecutive memory ops
    // of either instruction length land in four different banks.
    function [BANK_W-1:0] pc_bank;
        input [4:1] pc;
        begin
            pc_bank = pc[2:1] ^ pc[4:3];
        end
    endfunction

    function [IDX_W-1:0] ssit_index;
        input [BANK_W-1:0] bank;
        input [ROW_W-1:0] row;
        begin
            ssit_index                       = {IDX_W{1'b0}};
            ssit_index[ROW_W-1:0]            = row;
            ssit_index[ROW_W+BANK_W-1:ROW_W] = bank;
        end
    endfunction

    // ========================================================================
    // Training and sweep control
    // ========================================================================
    reg  [        2:0] train_step_reg;
    reg                train_split_reg;
    reg  [ BANK_W-1:0] train_ld_bank_reg;
    reg  [  ROW_W-1:0] train_ld_row_reg;
    reg  [ BANK_W-1:0] train_st_bank_reg;
    reg  [  ROW_W-1:0] train_st_row_reg;
    reg  [ENTRY_W-1:0] train_ld_entry_reg;
    reg                train_ld_swept_reg;
    reg                train_st_swept_reg;
    reg  [   ID_W-1:0] train_id_reg;
    reg  [   ID_W-1:0] new_id_reg;

    reg                sweep_active_reg;
    reg  [  ROW_W-1:0] sweep_row_reg;
    reg                init_done_reg;
    reg  [       31:0] period_count_reg;

    // Entries in two banks are read together and written together, so that
    // they are ready for the first pair allocated after the squash flush.
    wire               train_start;
    wire               req_split;
    wire               ld_read;
    wire               st_read;
    wire               st_write;
    wire               ld_write;
    wire               ld_write_late;
    wire               train_write;
    wire [  BANKS-1:0] train_read_bank;
    wire               sweep_write;

    assign train_start = (train_step_reg == TR_IDLE) && train_valid && enable && init_done_reg;
    assign req_split = (train_load_ssit[ROW_W+:BANK_W] != train_store_ssit[ROW_W+:BANK_W]);
    assign ld_read = (train_step_reg == TR_READ_LD);
    assign st_read = (ld_read && train_split_reg) || (train_step_reg == TR_READ_ST);
    assign st_write = (train_step_reg == TR_WRITE_ST);
    assign ld_write_late = (train_step_reg == TR_WRITE_LD);
    assign ld_write = (st_write && train_split_reg) || ld_write_late;
    assign train_write = st_write || ld_write;
    assign sweep_write = sweep_active_reg & ~train_write;

    genvar read_bank;
    generate
        for (read_bank = 0; read_bank < BANKS; read_bank = read_bank + 1) begin : g_train_read
            assign train_read_bank[read_bank] =
                (ld_read && (train_ld_bank_reg == read_bank)) ||
                (st_read && (train_st_bank_reg == read_bank));
        end
    endgenerate

    // ========================================================================
    // Recent training writes
    // ========================================================================
    // Flop copies of recently trained SSIT entries serve an access that lost
    // its bank, because a load and its store often share a bank and a group.
    // A copy is taken ahead of the bank, because it is written with both
    // entries of a training at once and the second bank write may lag.
    reg  [  RECENT-1:0] recent_valid_reg;
    reg  [  RECENT-1:0] recent_used_reg;
    reg  [   IDX_W-1:0] recent_index_reg  [0:RECENT-1];
    reg  [ ENTRY_W-1:0] recent_entry_reg  [0:RECENT-1];
    reg  [RECENT_W-1:0] recent_victim_reg;

    // ========================================================================
    // Allocation: bank arbitration and SSIT read
    // ========================================================================
    wire [   SLOTS-1:0] access;
    wire [   SLOTS-1:0] granted;
    wire [   SLOTS-1:0] served;
    wire [   SLOTS-1:0] slot_recent_hit;
    wire [  RECENT-1:0] slot_recent_match [ 0:SLOTS-1];
    wire [ ENTRY_W-1:0] slot_recent_entry [ 0:SLOTS-1];
    wire [  BANK_W-1:0] slot_bank         [ 0:SLOTS-1];
    wire [   ROW_W-1:0] slot_row          [ 0:SLOTS-1];

    genvar slot;
    genvar other;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_access
            wire    [  ROW_W+2:1] pc = alloc_pc[slot*PC_W+1+:ROW_W+2];
            wire    [  IDX_W-1:0] index;
            wire    [  SLOTS-1:0] earlier_same_bank;
            wire    [ RECENT-1:0] recent_match;
            reg                   recent_hit;
            reg     [ENTRY_W-1:0] recent_entry;
            integer               r;

            assign slot_bank[slot] = pc_bank(pc[4:1]);
            assign slot_row[slot]  = pc[ROW_W+2:3];
            assign access[slot]    = enable & (alloc_ld[slot] | alloc_st[slot]);

            for (other = 0; other < SLOTS; other = other + 1) begin : g_earlier
                if (other < slot) begin : g_cmp
                    assign earlier_same_bank[other] = access[other] &&
                                                      (slot_bank[other] == slot_bank[slot]);
                end else begin : g_none
                    assign earlier_same_bank[other] = 1'b0;
                end
            end

            assign granted[slot] = access[slot] & ~(|earlier_same_bank) &
                                   ~train_read_bank[slot_bank[slot]];

            assign index = ssit_index(slot_bank[slot], slot_row[slot]);
            assign alloc_ssit[slot*IDX_W+:IDX_W] = index;

            // recent copy of the entry
            for (other = 0; other < RECENT; other = other + 1) begin : g_match
                assign recent_match[other] = recent_valid_reg[other] &&
                                             (recent_index_reg[other] == index);
            end

            always @(*) begin
                recent_hit   = 1'b0;
                recent_entry = {ENTRY_W{1'b0}};
                for (r = 0; r < RECENT; r = r + 1) begin
                    if (recent_match[r]) begin
                        recent_hit   = 1'b1;
                        recent_entry = recent_entry_reg[r];
                    end
                end
            end

            assign served[slot]            = granted[slot] | (access[slot] & recent_hit);
            assign slot_recent_match[slot] = recent_match;
            assign slot_recent_entry[slot] = recent_entry;
            assign slot_recent_hit[slot]   = recent_hit;
        end
    endgenerate

    assign cnt_conflict = |(access & ~granted);

    // ========================================================================
    // SSIT banks
    // ========================================================================
    wire [ENTRY_W-1:0] bank_rd_data   [0:BANKS-1];
    reg  [ENTRY_W-1:0] train_wr_entry;

    genvar bank;
    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            reg                   rd_en;
            reg     [  ROW_W-1:0] rd_addr;
            reg                   wr_en;
            reg     [  ROW_W-1:0] wr_addr;
            reg     [ENTRY_W-1:0] wr_data;
            integer               k;

            always @(*) begin
                rd_en   = 1'b0;
                rd_addr = train_st_row_reg;
                for (k = 0; k < SLOTS; k = k + 1) begin
                    if (granted[k] && (slot_bank[k] == bank)) begin
                        rd_en   = 1'b1;
                        rd_addr = slot_row[k];
                    end
                end
                if (ld_read && (train_ld_bank_reg == bank)) begin
                    rd_en   = 1'b1;
                    rd_addr = train_ld_row_reg;
                end
                if (st_read && (train_st_bank_reg == bank)) begin
                    rd_en   = 1'b1;
                    rd_addr = train_st_row_reg;
                end
            end

            // a training write pauses the sweep in every bank
            always @(*) begin
                wr_en   = sweep_write;
                wr_addr = sweep_row_reg;
                wr_data = {ENTRY_W{1'b0}};
                if (st_write && (train_st_bank_reg == bank)) begin
                    wr_en   = 1'b1;
                    wr_addr = train_st_row_reg;
                    wr_data = train_wr_entry;
                end
                if (ld_write && (train_ld_bank_reg == bank)) begin
                    wr_en   = 1'b1;
                    wr_addr = train_ld_row_reg;
                    wr_data = train_wr_entry;
                end
            end

            nb_ram_1r1w #(
                .DEPTH(ROWS),
                .WIDTH(ENTRY_W)
            ) u_ssit (
                .clk    (clk),
                .wr_en  (wr_en),
                .wr_addr(wr_addr),
                .wr_data(wr_data),
                .rd_en  (rd_en),
                .rd_addr(rd_addr),
                .rd_data(bank_rd_data[bank])
            );
        end
    endgenerate

    // ========================================================================
    // Lookup stage, one cycle after allocation
    // ========================================================================
    reg     [   SLOTS-1:0] look_ld_reg;
    reg     [   SLOTS-1:0] look_st_reg;
    reg     [   SLOTS-1:0] look_recent_reg;
    reg     [ ENTRY_W-1:0] look_recent_entry_reg[0:SLOTS-1];
    reg     [  BANK_W-1:0] look_bank_reg        [0:SLOTS-1];
    reg     [LQ_IDX_W-1:0] look_lq_idx_reg      [0:SLOTS-1];
    reg     [SQ_PTR_W-1:0] look_sq_ptr_reg      [0:SLOTS-1];

    integer                s;
    always @(posedge clk) begin
        if (rst) begin
            look_ld_reg <= {SLOTS{1'b0}};
            look_st_reg <= {SLOTS{1'b0}};
        end else begin
            look_ld_reg <= served & alloc_ld;
            look_st_reg <= served & alloc_st;
        end
    end

    always @(posedge clk) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
            look_bank_reg[s]         <= slot_bank[s];
            look_recent_reg[s]       <= slot_recent_hit[s];
            look_recent_entry_reg[s] <= slot_recent_entry[s];
            look_lq_idx_reg[s]       <= alloc_lq_idx[s*LQ_IDX_W+:LQ_IDX_W];
            look_sq_ptr_reg[s]       <= alloc_sq_ptr[s*SQ_PTR_W+:SQ_PTR_W];
        end
    end

    // ========================================================================
    // LFST
    // ========================================================================
    wire [LFST_ENTRIES-1:0] lfst_valid;
    wire [    SQ_PTR_W-1:0] lfst_ptr                                   [0:LFST_ENTRIES-1];

    wire [     ENTRY_W-1:0] look_entry                                 [       0:SLOTS-1];
    wire [       SLOTS-1:0] look_in_set;
    wire [        ID_W-1:0] look_id                                    [       0:SLOTS-1];
    wire [       SLOTS-1:0] look_st_in_set = look_st_reg & look_in_set;

    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_look
            wire    [   SLOTS-1:0] bypass;
            reg     [SQ_PTR_W-1:0] bypass_ptr;
            integer                j;

            assign look_entry[slot] = look_recent_reg[slot] ? look_recent_entry_reg[slot] :
                                      bank_rd_data[look_bank_reg[slot]];
            assign look_id[slot] = look_entry[slot][ID_W-1:0];
            assign look_in_set[slot] = (look_ld_reg[slot] | look_st_reg[slot]) &
                                       look_entry[slot][ID_W] & init_done_reg;

            // a store earlier in the same group wins over the table
            for (other = 0; other < SLOTS; other = other + 1) begin : g_bypass
                if (other < slot) begin : g_cmp
                    assign bypass[other] = look_st_in_set[other] &&
                                           (look_id[other] == look_id[slot]);
                end else begin : g_none
                    assign bypass[other] = 1'b0;
                end
            end

            always @(*) begin
                bypass_ptr = lfst_ptr[look_id[slot]];
                for (j = 0; j < slot; j = j + 1) begin
                    if (bypass[j]) begin
                        bypass_ptr = look_sq_ptr_reg[j];
                    end
                end
            end

            assign pred_valid[slot] = look_ld_reg[slot] & look_in_set[slot] & ~flush_valid &
                                      ((|bypass) | lfst_valid[look_id[slot]]);
            assign pred_lq_idx[slot*LQ_IDX_W+:LQ_IDX_W] = look_lq_idx_reg[slot];
            assign pred_sq_ptr[slot*SQ_PTR_W+:SQ_PTR_W] = bypass_ptr;
        end
    endgenerate

    // youngest store of the group per entry, else a resolve clears it
    genvar lfst;
    generate
        for (lfst = 0; lfst < LFST_ENTRIES; lfst = lfst + 1) begin : g_lfst
            reg                    valid_reg;
            reg     [SQ_PTR_W-1:0] ptr_reg;
            reg                    store_hit;
            reg     [SQ_PTR_W-1:0] store_ptr;
            integer                k;

            always @(*) begin
                store_hit = 1'b0;
                store_ptr = look_sq_ptr_reg[0];
                for (k = 0; k < SLOTS; k = k + 1) begin
                    if (look_st_in_set[k] && (look_id[k] == lfst)) begin
                        store_hit = 1'b1;
                        store_ptr = look_sq_ptr_reg[k];
                    end
                end
            end

            wire resolved = res_valid && (ptr_reg == res_ptr);

            always @(posedge clk) begin
                if (rst || flush_valid) begin
                    valid_reg <= 1'b0;
                end else if (store_hit) begin
                    valid_reg <= 1'b1;
                end else if (resolved) begin
                    valid_reg <= 1'b0;
                end
            end

            always @(posedge clk) begin
                if (store_hit && !flush_valid) begin
                    ptr_reg <= store_ptr;
                end
            end

            assign lfst_valid[lfst] = valid_reg;
            assign lfst_ptr[lfst]   = ptr_reg;
        end
    endgenerate

    // ========================================================================
    // Training
    // ========================================================================
    // Store-set assignment after Chrysos and Emer, "Memory Dependence
    // Prediction using Store Sets", section 3: a new set when neither has
    // one, the existing set when one has, and the smaller id when both have.
    // the load entry was read with the store entry when the banks differ
    wire [ENTRY_W-1:0] train_st_entry = bank_rd_data[train_st_bank_reg];
    wire [ENTRY_W-1:0] train_ld_entry;
    wire               train_ld_has = train_ld_entry[ID_W] & ~train_ld_swept_reg;
    wire               train_st_has = train_st_entry[ID_W] & ~train_st_swept_reg;
    wire [   ID_W-1:0] train_ld_id = train_ld_entry[ID_W-1:0];
    wire [   ID_W-1:0] train_st_id = train_st_entry[ID_W-1:0];
    reg  [   ID_W-1:0] train_id_next;
    wire               train_new_set = ~train_ld_has & ~train_st_has;

    assign train_ld_entry = train_split_reg ? bank_rd_data[train_ld_bank_reg] : train_ld_entry_reg;

    always @(*) begin
        if (train_ld_has && train_st_has) begin
            train_id_next = (train_st_id < train_ld_id) ? train_st_id : train_ld_id;
        end else if (train_ld_has) begin
            train_id_next = train_ld_id;
        end else if (train_st_has) begin
            train_id_next = train_st_id;
        end else begin
            train_id_next = new_id_reg;
        end

        if (train_step_reg == TR_WRITE_ST) begin
            train_wr_entry = {1'b1, train_id_next};
        end else begin
            train_wr_entry = {1'b1, train_id_reg};
        end
    end

    // A request that arrives while one is in progress is dropped, because
    // training only follows a squash and the table is a hint.
    always @(posedge clk) begin
        if (rst) begin
            train_step_reg  <= TR_IDLE;
            train_split_reg <= 1'b0;
            new_id_reg      <= {ID_W{1'b0}};
        end else begin
            if (train_step_reg == TR_IDLE) begin
                train_split_reg <= req_split;
            end

            case (train_step_reg)
                TR_IDLE: begin
                    if (train_start) begin
                        train_step_reg <= TR_READ_LD;
                    end
                end
                TR_READ_LD: begin
                    train_step_reg <= train_split_reg ? TR_WRITE_ST : TR_READ_ST;
                end
                TR_READ_ST: begin
                    train_step_reg <= TR_WRITE_ST;
                end
                TR_WRITE_ST: begin
                    train_step_reg <= train_split_reg ? TR_IDLE : TR_WRITE_LD;
                    if (train_new_set) begin
                        new_id_reg <= new_id_reg + 1'b1;
                    end
                end
                default: begin
                    train_step_reg <= TR_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (train_step_reg == TR_IDLE) begin
            train_ld_bank_reg <= train_load_ssit[ROW_W+BANK_W-1:ROW_W];
            train_ld_row_reg  <= train_load_ssit[ROW_W-1:0];
            train_st_bank_reg <= train_store_ssit[ROW_W+BANK_W-1:ROW_W];
            train_st_row_reg  <= train_store_ssit[ROW_W-1:0];
        end
        if (train_step_reg == TR_READ_ST) begin
            train_ld_entry_reg <= bank_rd_data[train_ld_bank_reg];
        end

        // A read of the row the sweep clears in that cycle returns the old
        // entry, so it counts as invalid to keep training from restoring it.
        if (ld_read) begin
            train_ld_swept_reg <= sweep_write && (sweep_row_reg == train_ld_row_reg);
        end
        if (st_read) begin
            train_st_swept_reg <= sweep_write && (sweep_row_reg == train_st_row_reg);
        end

        if (train_step_reg == TR_WRITE_ST) begin
            train_id_reg <= train_id_next;
        end
    end

    // ========================================================================
    // Recent training writes: update
    // ========================================================================
    // Both entries of a training are copied in its store-write cycle, the
    // store entry first. A write to an index already held updates it in
    // place. New copies take the first copies from the victim pointer on
    // whose used mark is clear, the store before the load, and the marks of
    // the copies the pointer passes are cleared. When fewer are clear than
    // the training may need, every mark is cleared and the first copies from
    // the pointer are taken. The victims and the copy holding the store entry
    // are picked in the cycle before the write, from the state of that cycle,
    // which keeps the search off the write path. A training always reads for
    // a cycle before it writes. A copy is marked when it serves an access that
    // lost its bank. The load copy of a training whose two entries share a
    // bank starts marked, because its load loses the bank to its store
    // whenever the two are allocated in one group. The sweep drops a copy as
    // it clears its row.
    wire    [   IDX_W-1:0] st_index;
    wire    [   IDX_W-1:0] ld_index;
    reg     [  RECENT-1:0] st_match;
    reg     [  RECENT-1:0] st_take;
    reg     [  RECENT-1:0] mid_valid;
    reg     [   IDX_W-1:0] mid_index    [0:RECENT-1];
    reg     [  RECENT-1:0] ld_match;
    reg     [  RECENT-1:0] ld_take;
    wire                   st_held;
    wire                   ld_held;
    wire    [2*RECENT-1:0] free_pick;
    wire    [2*RECENT-1:0] any_pick;
    wire                   shortage;
    wire    [2*RECENT-1:0] pick;
    reg     [  RECENT-1:0] held_reg;
    reg     [2*RECENT-1:0] pick_reg;
    reg                    shortage_reg;
    wire    [  RECENT-1:0] st_victim;
    wire    [  RECENT-1:0] ld_victim;
    wire    [  RECENT-1:0] last_take;
    wire    [  RECENT-1:0] passed;
    wire    [RECENT_W-1:0] victim_next;
    wire    [  RECENT-1:0] new_copy;
    wire    [  RECENT-1:0] first_mark;
    wire    [  RECENT-1:0] kept_mark;
    wire    [  RECENT-1:0] used_write;
    reg     [  RECENT-1:0] recent_mark;
    reg     [  RECENT-1:0] recent_drop;
    integer                m;

    // first two candidates in turn from the pointer, each one-hot
    function [2*RECENT-1:0] first_two;
        input [RECENT_W-1:0] pointer;
        input [RECENT-1:0] candidate;
        integer n;
        reg [2*RECENT-1:0] order;
        reg [2*RECENT-1:0] first;
        reg [2*RECENT-1:0] second;
        reg seen_one;
        reg seen_two;
        begin
            for (n = 0; n < RECENT; n = n + 1) begin
                order[n]        = candidate[n] && (n[RECENT_W-1:0] >= pointer);
                order[n+RECENT] = candidate[n] && (n[RECENT_W-1:0] < pointer);
            end
            first    = {(2 * RECENT) {1'b0}};
            second   = {(2 * RECENT) {1'b0}};
            seen_one = 1'b0;
            seen_two = 1'b0;
            for (n = 0; n < 2 * RECENT; n = n + 1) begin
                first[n]  = order[n] && !seen_one;
                second[n] = order[n] && seen_one && !seen_two;
                seen_two  = seen_two || (order[n] && seen_one);
                seen_one  = seen_one || order[n];
            end
            first_two = {
                second[2*RECENT-1:RECENT] | second[RECENT-1:0],
                first[2*RECENT-1:RECENT] | first[RECENT-1:0]
            };
        end
    endfunction

    // copies from the pointer up to the last one taken
    function [RECENT-1:0] passed_range;
        input [RECENT_W-1:0] pointer;
        input [RECENT-1:0] last;
        integer n;
        integer k;
        reg [RECENT-1:0] from_pointer;
        reg [RECENT-1:0] up_to_last;
        begin
            for (n = 0; n < RECENT; n = n + 1) begin
                from_pointer[n] = (n[RECENT_W-1:0] >= pointer);
                up_to_last[n]   = 1'b0;
                for (k = n; k < RECENT; k = k + 1) begin
                    up_to_last[n] = up_to_last[n] | last[k];
                end
            end
            if ((|last) && !(|(last & from_pointer))) begin
                passed_range = from_pointer | up_to_last;
            end else begin
                passed_range = from_pointer & up_to_last;
            end
        end
    endfunction

    function [RECENT_W-1:0] copy_number;
        input [RECENT-1:0] copy;
        integer n;
        begin
            copy_number = {RECENT_W{1'b0}};
            for (n = 0; n < RECENT; n = n + 1) begin
                if (copy[n]) begin
                    copy_number = copy_number | n[RECENT_W-1:0];
                end
            end
        end
    endfunction

    assign st_index = ssit_index(train_st_bank_reg, train_st_row_reg);
    assign ld_index = ssit_index(train_ld_bank_reg, train_ld_row_reg);

    // victims, one cycle ahead
    assign free_pick = first_two(recent_victim_reg, ~recent_used_reg & ~st_match);
    assign any_pick = first_two(recent_victim_reg, ~st_match);
    assign pick = shortage ? any_pick : free_pick;

    // fewer unmarked copies than the training may need
    assign shortage = !(|free_pick[RECENT-1:0]) ||
                      (!(|st_match) && !(|free_pick[2*RECENT-1:RECENT]));

    always @(posedge clk) begin
        if (rst) begin
            held_reg     <= {RECENT{1'b0}};
            pick_reg     <= {(2 * RECENT) {1'b0}};
            shortage_reg <= 1'b0;
        end else begin
            held_reg     <= st_match;
            pick_reg     <= pick;
            shortage_reg <= shortage;
        end
    end

    assign st_held   = |held_reg;
    assign st_victim = pick_reg[RECENT-1:0];
    assign ld_victim = st_held ? pick_reg[RECENT-1:0] : pick_reg[2*RECENT-1:RECENT];

    // store entry
    always @(*) begin
        for (m = 0; m < RECENT; m = m + 1) begin
            st_match[m] = recent_valid_reg[m] && (recent_index_reg[m] == st_index);
        end
    end

    always @(*) begin
        for (m = 0; m < RECENT; m = m + 1) begin
            st_take[m]   = st_held ? held_reg[m] : st_victim[m];
            mid_valid[m] = recent_valid_reg[m] | st_take[m];
            mid_index[m] = st_take[m] ? st_index : recent_index_reg[m];
        end
    end

    // load entry
    always @(*) begin
        for (m = 0; m < RECENT; m = m + 1) begin
            ld_match[m] = mid_valid[m] && (mid_index[m] == ld_index);
        end
    end

    assign ld_held = |ld_match;

    always @(*) begin
        for (m = 0; m < RECENT; m = m + 1) begin
            ld_take[m] = ld_held ? ld_match[m] : ld_victim[m];
        end
    end

    // pointer and marks after a training write
    assign last_take   = !ld_held ? ld_victim : (!st_held ? st_victim : {RECENT{1'b0}});
    assign victim_next = (|last_take) ? copy_number(last_take) + RECENT_NEXT : recent_victim_reg;
    assign passed      = shortage_reg ? {RECENT{1'b1}} : passed_range(recent_victim_reg, last_take);
    assign new_copy    = (st_take & ~held_reg) | (ld_take & ~ld_match);
    assign first_mark  = ld_take & ~ld_match & {RECENT{~train_split_reg}};
    assign kept_mark   = (recent_used_reg & ~passed) | recent_mark;
    assign used_write  = (kept_mark & ~new_copy) | first_mark;

    // copies that served an access without its bank, and copies swept
    always @(*) begin
        recent_mark = {RECENT{1'b0}};
        for (m = 0; m < SLOTS; m = m + 1) begin
            if (access[m] && !granted[m]) begin
                recent_mark = recent_mark | slot_recent_match[m];
            end
        end
        for (m = 0; m < RECENT; m = m + 1) begin
            recent_drop[m] = sweep_write && (recent_index_reg[m][ROW_W-1:0] == sweep_row_reg);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            recent_valid_reg  <= {RECENT{1'b0}};
            recent_used_reg   <= {RECENT{1'b0}};
            recent_victim_reg <= {RECENT_W{1'b0}};
        end else if (st_write) begin
            recent_valid_reg  <= mid_valid | ld_take;
            recent_used_reg   <= used_write;
            recent_victim_reg <= victim_next;
        end else begin
            recent_valid_reg <= recent_valid_reg & ~recent_drop;
            recent_used_reg  <= (recent_used_reg | recent_mark) & ~recent_drop;
        end
    end

    always @(posedge clk) begin
        for (m = 0; m < RECENT; m = m + 1) begin
            if (st_write && (st_take[m] || ld_take[m])) begin
                recent_index_reg[m] <= ld_take[m] ? ld_index : st_index;
                recent_entry_reg[m] <= train_wr_entry;
            end
        end
    end

    // ========================================================================
    // Periodic clear
    // ========================================================================
    // The first sweep runs out of reset, because the RAM contents are not
    // reset, and no prediction or training is made until it finishes.
    wire period_due = (clear_period != 32'd0) && (period_count_reg >= clear_period - 32'd1);
    wire sweep_last = sweep_write && (sweep_row_reg == LAST_ROW);

    always @(posedge clk) begin
        if (rst) begin
            sweep_active_reg <= 1'b1;
            sweep_row_reg    <= {ROW_W{1'b0}};
            init_done_reg    <= 1'b0;
            period_count_reg <= 32'd0;
        end else begin
            if (clear_period == 32'd0 || period_due) begin
                period_count_reg <= 32'd0;
            end else begin
                period_count_reg <= period_count_reg + 32'd1;
            end

            if (sweep_last) begin
                sweep_active_reg <= 1'b0;
                sweep_row_reg    <= {ROW_W{1'b0}};
                init_done_reg    <= 1'b1;
            end else if (sweep_write) begin
                sweep_row_reg <= sweep_row_reg + 1'b1;
            end else if (period_due) begin
                sweep_active_reg <= 1'b1;
            end
        end
    end

endmodule
