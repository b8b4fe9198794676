// ============================================================================
// tb_store_sets.sv : store-set predictor against a reference model
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_store_sets;

    parameter CYCLES = 20000;

    localparam LQ_DEPTH = 96;
    localparam SQ_DEPTH = 64;
    localparam LQ_IDX_W = $clog2(LQ_DEPTH);
    localparam SQ_IDX_W = $clog2(SQ_DEPTH);
    localparam SQ_PTR_W = SQ_IDX_W + 1;
    localparam IDX_W = `NB_SSIT_IDX_W;
    localparam SSIT = 2048;
    localparam LFST = 64;
    localparam ROWS = SSIT / 4;
    localparam INIT_WAIT = ROWS + 8;

    // ========================================================================
    // DUT
    // ========================================================================
    logic                  clk = 1'b0;
    logic                  rst = 1'b1;
    logic                  enable = 1'b1;
    logic [          31:0] clear_period = 32'd0;
    logic [           3:0] alloc_ld = '0;
    logic [           3:0] alloc_st = '0;
    logic [4*`NB_XLEN-1:0] alloc_pc = '0;
    logic [4*LQ_IDX_W-1:0] alloc_lq_idx = '0;
    logic [4*SQ_PTR_W-1:0] alloc_sq_ptr = '0;
    wire  [   4*IDX_W-1:0] alloc_ssit;
    wire  [           3:0] pred_valid;
    wire  [4*LQ_IDX_W-1:0] pred_lq_idx;
    wire  [4*SQ_PTR_W-1:0] pred_sq_ptr;
    logic                  res_valid = 1'b0;
    logic [  SQ_PTR_W-1:0] res_ptr = '0;
    logic                  flush_valid = 1'b0;
    logic                  train_valid = 1'b0;
    logic [     IDX_W-1:0] train_load_ssit = '0;
    logic [     IDX_W-1:0] train_store_ssit = '0;
    wire                   cnt_conflict;

    nb_lsu_store_sets #(
        .LQ_DEPTH    (LQ_DEPTH),
        .SQ_DEPTH    (SQ_DEPTH),
        .SSIT_ENTRIES(SSIT),
        .LFST_ENTRIES(LFST)
    ) dut (
        .clk             (clk),
        .rst             (rst),
        .enable          (enable),
        .clear_period    (clear_period),
        .alloc_ld        (alloc_ld),
        .alloc_st        (alloc_st),
        .alloc_pc        (alloc_pc),
        .alloc_lq_idx    (alloc_lq_idx),
        .alloc_sq_ptr    (alloc_sq_ptr),
        .alloc_ssit      (alloc_ssit),
        .pred_valid      (pred_valid),
        .pred_lq_idx     (pred_lq_idx),
        .pred_sq_ptr     (pred_sq_ptr),
        .res_valid       (res_valid),
        .res_ptr         (res_ptr),
        .flush_valid     (flush_valid),
        .train_valid     (train_valid),
        .train_load_ssit (train_load_ssit),
        .train_store_ssit(train_store_ssit),
        .cnt_conflict    (cnt_conflict)
    );

    always #5 clk = ~clk;

    // ========================================================================
    // Reference model
    // ========================================================================
    // Table index: bank PC[2:1] xor PC[4:3], row PC[11:3], index {bank, row}.
    // Training reads the load entry in the cycle after the request. When the
    // store entry sits in another bank it is read in the same cycle and both
    // are written in the next. Otherwise the store entry is read in the next
    // cycle, written in the one after, and the load entry written last.
    // Requests are dropped while a training runs. Eight indices written by
    // training keep a copy of their entry, both entries of a training copied
    // in its store-write cycle (store first), and a copy is used ahead of the
    // table. A write to a held index updates it in place. New copies take
    // the first copies from the hand on whose used mark is clear, passing
    // over the copy that holds the store entry, the store before the load.
    // The marks from the hand up to the last copy taken are cleared and the
    // hand moves past it. When fewer marks are clear than the training may
    // need (two, or one when the store entry is held), every mark is cleared
    // and the first copies from the hand are taken. The held copy and the
    // victims are those of the cycle before the write. A copy that serves an
    // access without its bank is marked, and the load copy of a training
    // within one bank starts marked. The sweep clears one row of every bank
    // per cycle unless training writes, and drops the copies of that row. A
    // training read of the row being swept reads an invalid entry.
    bit                  ssit_valid[SSIT];
    logic [         5:0] ssit_id   [SSIT];
    bit                  lfst_valid[LFST];
    logic [SQ_PTR_W-1:0] lfst_ptr  [LFST];

    localparam RECENT = 8;
    bit                  recent_valid       [RECENT];
    logic [   IDX_W-1:0] recent_index       [RECENT];
    bit                  recent_set         [RECENT];
    logic [         5:0] recent_id          [RECENT];
    bit                  recent_used        [RECENT];
    int                  recent_victim;
    int                  decide_held;
    int                  decide_first;
    int                  decide_second;
    bit                  decide_shortage;

    bit                  sweep_active;
    int                  sweep_row;
    bit                  init_done;
    logic [        31:0] period_count;

    bit                  look_ld            [     4];
    bit                  look_st            [     4];
    bit                  look_set           [     4];
    logic [         5:0] look_id            [     4];
    logic [LQ_IDX_W-1:0] look_lq            [     4];
    logic [SQ_PTR_W-1:0] look_sq            [     4];

    int                  train_step;
    bit                  train_split;
    logic [   IDX_W-1:0] train_ld_idx;
    logic [   IDX_W-1:0] train_st_idx;
    bit                  train_ld_has;
    logic [         5:0] train_ld_id;
    bit                  train_st_has;
    logic [         5:0] train_st_id;
    logic [         5:0] train_target;
    logic [         5:0] new_id;

    logic [SQ_PTR_W-1:0] next_sq_ptr;
    logic [SQ_PTR_W-1:0] live_stores        [     $];

    int                  expect_mask;
    int                  errors;
    int                  predictions;
    int                  bypass_predictions;
    int                  conflicts;
    int                  served_conflicts;
    int                  trainings;

    function automatic logic [63:0] pc_for(input int bank, input int row);
        logic [8:0] row_bits = 9'(row);
        logic [1:0] bank_bits = 2'(bank);
        return 64'h8000_0000 | {52'd0, row_bits, 3'd0} | {61'd0, bank_bits ^ row_bits[1:0], 1'b0};
    endfunction

    function automatic logic [IDX_W-1:0] index_of(input logic [63:0] pc);
        logic [1:0] bank = pc[2:1] ^ pc[4:3];
        return {bank, pc[11:3]};
    endfunction

    function automatic int recent_find(input logic [IDX_W-1:0] idx);
        for (int i = 0; i < RECENT; i++) if (recent_valid[i] && recent_index[i] == idx) return i;
        return -1;
    endfunction

    // held copy and victims of a training write in the next cycle
    function automatic void recent_decide(input logic [IDX_W-1:0] st_idx, output int held,
                                          output int first, output int second,
                                          output bit shortage);
        int found;
        held  = recent_find(st_idx);
        found = 0;
        for (int n = 0; n < RECENT; n++) begin
            int at = (recent_victim + n) % RECENT;
            if (!recent_used[at] && at != held) begin
                if (found == 0) first = at;
                if (found == 1) second = at;
                found++;
            end
        end
        shortage = found < ((held < 0) ? 2 : 1);
        if (shortage) begin
            found = 0;
            for (int n = 0; n < RECENT; n++) begin
                int at = (recent_victim + n) % RECENT;
                if (at != held) begin
                    if (found == 0) first = at;
                    if (found == 1) second = at;
                    found++;
                end
            end
        end
    endfunction

    function automatic void recent_fill(input int at, input logic [IDX_W-1:0] idx,
                                        input logic [5:0] id);
        recent_valid[at] = 1;
        recent_index[at] = idx;
        recent_set[at]   = 1;
        recent_id[at]    = id;
    endfunction

    task automatic fail(input string what);
        errors++;
        if (errors <= 20) $display("%0t ERROR %s", $time, what);
    endtask

    task automatic model_reset();
        foreach (ssit_valid[i]) ssit_valid[i] = 0;
        foreach (lfst_valid[i]) lfst_valid[i] = 0;
        foreach (recent_valid[i]) begin
            recent_valid[i] = 0;
            recent_used[i]  = 0;
        end
        recent_victim = 0;
        sweep_active  = 1;
        sweep_row     = 0;
        init_done     = 0;
        period_count  = 0;
        foreach (look_ld[i]) begin
            look_ld[i] = 0;
            look_st[i] = 0;
        end
        train_step  = 0;
        new_id      = 0;
        next_sq_ptr = 0;
        live_stores.delete();
    endtask

    // One clock cycle: inputs are already driven. Checks the DUT outputs,
    // then advances the model across the edge.
    task automatic step();
        bit                  granted      [     4];
        bit                  access       [     4];
        int                  recent_at    [     4];
        logic [   IDX_W-1:0] idx          [     4];
        bit                  exp_conflict;
        bit                  exp_valid;
        logic [SQ_PTR_W-1:0] exp_ptr;
        bit                  store_hit    [  LFST];
        logic [SQ_PTR_W-1:0] store_ptr    [  LFST];
        bit                  read_bank    [     4];
        bit                  start;
        bit                  sweep_write;
        bit                  period_due;
        bit                  mark         [RECENT];
        int                  st_new;
        int                  ld_new;
        int                  last;
        int                  held;
        int                  first;
        int                  second;
        bit                  shortage;

        #1;
        foreach (read_bank[b]) read_bank[b] = 0;
        foreach (mark[i]) mark[i] = 0;
        st_new      = -1;
        ld_new      = -1;
        held        = decide_held;
        first       = decide_first;
        second      = decide_second;
        shortage    = decide_shortage;
        recent_decide(train_st_idx, decide_held, decide_first, decide_second, decide_shortage);
        start       = (train_step == 0) && train_valid && enable && init_done;
        sweep_write = sweep_active && !(train_step == 3 || train_step == 4);
        period_due  = (clear_period != 0) && (period_count >= clear_period - 32'd1);
        if (train_step == 1) begin
            read_bank[train_ld_idx[10:9]] = 1;
            if (train_split) read_bank[train_st_idx[10:9]] = 1;
        end
        if (train_step == 2) read_bank[train_st_idx[10:9]] = 1;

        // bank arbitration of this group
        exp_conflict = 0;
        for (int k = 0; k < 4; k++) begin
            idx[k]     = index_of(alloc_pc[k*64+:64]);
            access[k]  = enable && (alloc_ld[k] || alloc_st[k]);
            granted[k] = access[k] && !read_bank[idx[k][10:9]];
            for (int j = 0; j < k; j++)
            if (access[j] && idx[j][10:9] == idx[k][10:9]) granted[k] = 0;
            recent_at[k] = recent_find(idx[k]);
            if (access[k] && !granted[k]) begin
                exp_conflict = 1;
                if (recent_at[k] >= 0) begin
                    served_conflicts++;
                    mark[recent_at[k]] = 1;
                end
            end
            if (alloc_ssit[k*IDX_W+:IDX_W] !== idx[k]) fail("alloc ssit index");
        end
        if (cnt_conflict !== exp_conflict) fail("conflict flag");
        conflicts += exp_conflict;

        // directed expectation, independent of the model
        if (expect_mask >= 0 && pred_valid !== 4'(expect_mask))
            fail($sformatf("directed prediction %b, expected %b", pred_valid, 4'(expect_mask)));
        expect_mask = -1;

        // predictions of the previous group
        for (int k = 0; k < 4; k++) begin
            exp_valid = 0;
            exp_ptr   = 'x;
            if (look_ld[k] && look_set[k] && init_done && !flush_valid) begin
                if (lfst_valid[look_id[k]]) begin
                    exp_valid = 1;
                    exp_ptr   = lfst_ptr[look_id[k]];
                end
                for (int j = 0; j < k; j++) begin
                    if (look_st[j] && look_set[j] && look_id[j] == look_id[k]) begin
                        exp_valid = 1;
                        exp_ptr   = look_sq[j];
                        if (j == k - 1) bypass_predictions++;
                    end
                end
            end
            if (pred_valid[k] !== exp_valid)
                fail($sformatf("pred valid slot %0d got %b exp %b", k, pred_valid[k], exp_valid));
            if (exp_valid) begin
                predictions++;
                if (pred_sq_ptr[k*SQ_PTR_W+:SQ_PTR_W] !== exp_ptr)
                    fail($sformatf(
                         "pred ptr slot %0d got %h exp %h",
                         k,
                         pred_sq_ptr[k*SQ_PTR_W+:SQ_PTR_W],
                         exp_ptr
                         ));
                if (pred_lq_idx[k*LQ_IDX_W+:LQ_IDX_W] !== look_lq[k]) fail("pred lq idx");
            end
        end

        // LFST update from the previous group
        foreach (store_hit[e]) store_hit[e] = 0;
        for (int k = 0; k < 4; k++) begin
            if (look_st[k] && look_set[k] && init_done) begin
                store_hit[look_id[k]] = 1;
                store_ptr[look_id[k]] = look_sq[k];
            end
        end

        @(posedge clk);
        #1;
        if (rst) begin
            model_reset();
            return;
        end

        for (int e = 0; e < LFST; e++) begin
            if (flush_valid) begin
                lfst_valid[e] = 0;
            end else if (store_hit[e]) begin
                lfst_valid[e] = 1;
                lfst_ptr[e]   = store_ptr[e];
            end else if (res_valid && lfst_valid[e] && lfst_ptr[e] == res_ptr) begin
                lfst_valid[e] = 0;
            end
        end

        // table reads happen before this cycle's writes
        for (int k = 0; k < 4; k++) begin
            bit served;
            served      = granted[k] || (access[k] && recent_at[k] >= 0);
            look_ld[k]  = served && alloc_ld[k];
            look_st[k]  = served && alloc_st[k];
            look_set[k] = ssit_valid[idx[k]];
            look_id[k]  = ssit_id[idx[k]];
            if (recent_at[k] >= 0) begin
                look_set[k] = recent_set[recent_at[k]];
                look_id[k]  = recent_id[recent_at[k]];
            end
            look_lq[k] = alloc_lq_idx[k*LQ_IDX_W+:LQ_IDX_W];
            look_sq[k] = alloc_sq_ptr[k*SQ_PTR_W+:SQ_PTR_W];
        end

        // training sequence
        case (train_step)
            0:
            if (start) begin
                train_ld_idx = train_load_ssit;
                train_st_idx = train_store_ssit;
                train_split  = train_ld_idx[10:9] != train_st_idx[10:9];
                train_step   = 1;
                trainings++;
            end
            1: begin
                train_ld_has = ssit_valid[train_ld_idx] &&
                               !(sweep_write && train_ld_idx[8:0] == sweep_row);
                train_ld_id = ssit_id[train_ld_idx];
                if (train_split) begin
                    train_st_has = ssit_valid[train_st_idx] &&
                                   !(sweep_write && train_st_idx[8:0] == sweep_row);
                    train_st_id = ssit_id[train_st_idx];
                end
                train_step = train_split ? 3 : 2;
            end
            2: begin
                train_st_has = ssit_valid[train_st_idx] &&
                               !(sweep_write && train_st_idx[8:0] == sweep_row);
                train_st_id = ssit_id[train_st_idx];
                train_step = 3;
            end
            3: begin
                if (train_ld_has && train_st_has)
                    train_target = (train_st_id < train_ld_id) ? train_st_id : train_ld_id;
                else if (train_ld_has) train_target = train_ld_id;
                else if (train_st_has) train_target = train_st_id;
                else begin
                    train_target = new_id;
                    new_id++;
                end
                ssit_valid[train_st_idx] = 1;
                ssit_id[train_st_idx]    = train_target;
                if (train_split) begin
                    ssit_valid[train_ld_idx] = 1;
                    ssit_id[train_ld_idx]    = train_target;
                end
                if (held >= 0) begin
                    recent_fill(held, train_st_idx, train_target);
                end else begin
                    st_new = first;
                    recent_fill(st_new, train_st_idx, train_target);
                end
                begin
                    int at = recent_find(train_ld_idx);
                    if (at >= 0) begin
                        recent_fill(at, train_ld_idx, train_target);
                    end else begin
                        ld_new = (held >= 0) ? first : second;
                        recent_fill(ld_new, train_ld_idx, train_target);
                    end
                end
                last = (ld_new >= 0) ? ld_new : st_new;
                if (shortage) begin
                    foreach (recent_used[i]) recent_used[i] = 0;
                end else if (last >= 0) begin
                    for (int n = 0; n < RECENT; n++) begin
                        int at = (recent_victim + n) % RECENT;
                        recent_used[at] = 0;
                        if (at == last) break;
                    end
                end
                if (last >= 0) recent_victim = (last + 1) % RECENT;
                if (st_new >= 0) recent_used[st_new] = 0;
                if (ld_new >= 0) recent_used[ld_new] = !train_split;
                train_step = train_split ? 0 : 4;
            end
            default: begin
                ssit_valid[train_ld_idx] = 1;
                ssit_id[train_ld_idx]    = train_target;
                train_step               = 0;
            end
        endcase

        // used marks, then the sweep
        foreach (mark[i]) if (mark[i] && i != st_new && i != ld_new) recent_used[i] = 1;
        if (sweep_write) begin
            for (int b = 0; b < 4; b++) ssit_valid[{2'(b), 9'(sweep_row)}] = 0;
            foreach (recent_valid[i]) begin
                if (recent_index[i][8:0] == sweep_row) begin
                    recent_valid[i] = 0;
                    recent_used[i]  = 0;
                end
            end
        end

        if (clear_period == 0 || period_due) period_count = 0;
        else period_count++;
        if (sweep_write && sweep_row == ROWS - 1) begin
            sweep_active = 0;
            sweep_row    = 0;
            init_done    = 1;
        end else if (sweep_write) begin
            sweep_row++;
        end else if (period_due) begin
            sweep_active = 1;
        end
    endtask

    // ========================================================================
    // Stimulus
    // ========================================================================
    logic [63:0] load_pc[12];
    logic [63:0] store_pc[12];
    logic [63:0] pair_load_pc[5];
    logic [63:0] pair_store_pc[5];

    task automatic idle_inputs();
        alloc_ld = '0;
        alloc_st = '0;
        alloc_pc = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        res_valid = 1'b0;
        flush_valid = 1'b0;
        train_valid = 1'b0;
    endtask

    task automatic drive_slot(input int slot, input bit is_store, input logic [63:0] pc);
        alloc_pc[slot*64+:64]                 = pc;
        alloc_lq_idx[slot*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'($urandom % LQ_DEPTH);
        if (is_store) begin
            alloc_st[slot]                        = 1'b1;
            alloc_sq_ptr[slot*SQ_PTR_W+:SQ_PTR_W] = next_sq_ptr;
            live_stores.push_back(next_sq_ptr);
            if (live_stores.size() > 40) void'(live_stores.pop_front());
            next_sq_ptr = next_sq_ptr + 1'b1;
        end else begin
            alloc_ld[slot]                        = 1'b1;
            alloc_sq_ptr[slot*SQ_PTR_W+:SQ_PTR_W] = SQ_PTR_W'($urandom);
        end
    endtask

    task automatic cycle(input bit train, input int ld, input int st);
        #1;
        if (train) begin
            train_valid      = 1'b1;
            train_load_ssit  = index_of(load_pc[ld]);
            train_store_ssit = index_of(store_pc[st]);
        end
        step();
        idle_inputs();
    endtask

    // train, then wait for the sequence to finish
    task automatic train_pair(input int ld, input int st);
        cycle(1, ld, st);
        repeat (5) cycle(0, 0, 0);
    endtask

    task automatic train_index(input logic [IDX_W-1:0] ld, input logic [IDX_W-1:0] st);
        #1;
        train_valid      = 1'b1;
        train_load_ssit  = ld;
        train_store_ssit = st;
        step();
        idle_inputs();
        repeat (5) cycle(0, 0, 0);
    endtask

    task automatic group2(input bit st0, input int pc0, input bit st1, input int pc1);
        #1;
        drive_slot(0, st0, st0 ? store_pc[pc0] : load_pc[pc0]);
        drive_slot(1, st1, st1 ? store_pc[pc1] : load_pc[pc1]);
        step();
        idle_inputs();
    endtask

    task automatic random_cycle();
        int n;
        #1;
        n = $urandom % 5;
        for (int slot = 0; slot < n; slot++) begin
            bit is_store = $urandom % 2;
            drive_slot(slot, is_store, is_store ? store_pc[$urandom%12] : load_pc[$urandom%12]);
        end
        if ($urandom % 40 == 0) flush_valid = 1'b1;
        if (live_stores.size() > 0 && $urandom % 3 == 0) begin
            res_valid = 1'b1;
            res_ptr   = live_stores[$urandom%live_stores.size()];
        end
        if ($urandom % 6 == 0) begin
            train_valid      = 1'b1;
            train_load_ssit  = index_of(load_pc[$urandom%12]);
            train_store_ssit = index_of(store_pc[$urandom%12]);
        end
        if ($urandom % 500 == 0) enable = ~enable;
        step();
        idle_inputs();
    endtask

    initial begin
        int count_before;

        errors             = 0;
        predictions        = 0;
        bypass_predictions = 0;
        conflicts          = 0;
        served_conflicts   = 0;
        trainings          = 0;
        model_reset();

        expect_mask = -1;

        // load i in bank i mod 4, store i in the next bank
        for (int i = 0; i < 12; i++) begin
            load_pc[i]  = pc_for(i % 4, 100 + i);
            store_pc[i] = pc_for((i + 1) % 4, 300 + i);
        end

        // reset, then the first sweep clears the table
        idle_inputs();
        repeat (3) @(posedge clk);
        #1;
        rst = 1'b0;
        for (int i = 0; i < INIT_WAIT; i++) begin
            #1;
            drive_slot(0, 0, load_pc[0]);
            if (pred_valid !== 4'b0000) fail("prediction during the first sweep");
            step();
            idle_inputs();
        end

        // a store earlier in the group predicts the load
        train_pair(0, 0);
        group2(1, 0, 0, 0);
        expect_mask = 4'b0010;
        cycle(0, 0, 0);
        #1;
        res_valid = 1'b1;
        res_ptr   = next_sq_ptr - 1'b1;
        step();
        idle_inputs();

        // a store later in the group does not, once the entry resolved
        group2(0, 0, 1, 0);
        expect_mask = 4'b0000;
        cycle(0, 0, 0);

        // the table holds the store for a later group until it resolves
        group2(0, 0, 0, 4);
        expect_mask = 4'b0001;
        #1;
        res_valid = 1'b1;
        res_ptr   = next_sq_ptr - 1'b1;
        step();
        idle_inputs();
        group2(0, 0, 0, 4);
        expect_mask = 4'b0000;
        cycle(0, 0, 0);

        // flush in the lookup cycle drops the group and clears the table
        group2(1, 0, 0, 5);
        #1;
        flush_valid = 1'b1;
        expect_mask = 4'b0000;
        step();
        idle_inputs();
        group2(0, 0, 0, 4);
        expect_mask = 4'b0000;
        cycle(0, 0, 0);
        group2(1, 0, 0, 0);
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();
        group2(0, 0, 0, 4);
        expect_mask = 4'b0000;
        cycle(0, 0, 0);

        // merge two sets into the smaller id
        train_pair(1, 1);
        train_pair(2, 2);
        train_pair(1, 2);
        group2(1, 2, 0, 1);
        expect_mask = 4'b0010;
        cycle(0, 0, 0);
        group2(1, 2, 0, 2);
        expect_mask = 4'b0000;
        cycle(0, 0, 0);
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();

        // a second access to one bank takes a recently trained entry
        count_before = conflicts;
        #1;
        drive_slot(0, 0, pc_for(1, 7));
        drive_slot(1, 1, store_pc[0]);
        drive_slot(2, 0, load_pc[0]);
        step();
        idle_inputs();
        if (conflicts == count_before) fail("bank conflict not flagged");
        expect_mask = 4'b0100;
        cycle(0, 0, 0);
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();

        // That copy survives eight later training writes, because it has
        // served. Load 1 never served, so its copy is pushed out and a group
        // in which it loses its bank leaves it unpredicted.
        train_pair(4, 4);
        train_pair(5, 5);
        train_pair(6, 6);
        train_pair(7, 7);
        count_before = conflicts;
        #1;
        drive_slot(0, 0, pc_for(1, 7));
        drive_slot(1, 1, store_pc[0]);
        drive_slot(2, 0, load_pc[0]);
        step();
        idle_inputs();
        if (conflicts == count_before) fail("bank conflict not flagged");
        expect_mask = 4'b0100;
        cycle(0, 0, 0);
        #1;
        drive_slot(0, 0, pc_for(1, 7));
        drive_slot(1, 1, store_pc[2]);
        drive_slot(2, 0, load_pc[1]);
        step();
        idle_inputs();
        expect_mask = 4'b0000;
        cycle(0, 0, 0);

        // a group three cycles after a request whose entries sit in two
        // banks already sees the trained entries
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();
        #1;
        train_valid      = 1'b1;
        train_load_ssit  = index_of(load_pc[8]);
        train_store_ssit = index_of(store_pc[8]);
        step();
        idle_inputs();
        repeat (2) cycle(0, 0, 0);
        group2(1, 8, 0, 8);
        expect_mask = 4'b0010;
        cycle(0, 0, 0);

        // four cycles after a request whose entries share a bank
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();
        #1;
        train_valid      = 1'b1;
        train_load_ssit  = index_of(load_pc[9]);
        train_store_ssit = index_of(store_pc[8]);
        if (train_load_ssit[10:9] != train_store_ssit[10:9]) fail("same-bank pair not in one bank");
        step();
        idle_inputs();
        repeat (3) cycle(0, 0, 0);
        group2(1, 8, 0, 9);
        expect_mask = 4'b0010;
        cycle(0, 0, 0);
        repeat (2) cycle(0, 0, 0);

        // Five store and load pairs, each pair in one bank and one group,
        // trained in the first pass of a loop. Their load copies keep
        // serving, so no load goes unpredicted from the second pass on.
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();
        for (int i = 0; i < 5; i++) begin
            pair_load_pc[i]  = pc_for(i % 4, 400 + i);
            pair_store_pc[i] = pc_for(i % 4, 420 + i);
        end
        for (int pass = 0; pass < 4; pass++) begin
            for (int i = 0; i < 5; i++) begin
                #1;
                drive_slot(0, 1, pair_store_pc[i]);
                drive_slot(1, 0, pair_load_pc[i]);
                step();
                idle_inputs();
                if (pass > 0) expect_mask = 4'b0010;
                cycle(0, 0, 0);
                if (pass == 0) train_index(index_of(pair_load_pc[i]), index_of(pair_store_pc[i]));
            end
        end

        // A training reads the load entry in the cycle the sweep clears its
        // row, so the load leaves its old set, whose store is still in the
        // last-fetched store table.
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();
        train_index(index_of(pc_for(2, 460)), index_of(pc_for(3, 470)));
        #1;
        drive_slot(0, 1, pc_for(3, 470));
        step();
        idle_inputs();
        cycle(0, 0, 0);
        #1;
        clear_period = 32'd1;
        step();
        idle_inputs();
        clear_period = 32'd0;
        repeat (459) cycle(0, 0, 0);
        #1;
        train_valid      = 1'b1;
        train_load_ssit  = index_of(pc_for(2, 460));
        train_store_ssit = index_of(pc_for(0, 460));
        step();
        idle_inputs();
        repeat (ROWS - 460 + 8) cycle(0, 0, 0);
        #1;
        drive_slot(0, 0, pc_for(2, 460));
        step();
        idle_inputs();
        expect_mask = 4'b0000;
        cycle(0, 0, 0);

        // disabled predictor makes no prediction
        enable = 1'b0;
        group2(1, 0, 0, 0);
        expect_mask = 4'b0000;
        cycle(0, 0, 0);
        enable = 1'b1;

        // random traffic, the second half with periodic sweeps
        for (int i = 0; i < CYCLES; i++) begin
            if (i == CYCLES / 2) clear_period = 32'd700;
            random_cycle();
        end
        clear_period = 32'd0;
        while (sweep_active) random_cycle();
        enable = 1'b1;
        repeat (6) cycle(0, 0, 0);

        // the periodic sweep clears trained entries
        #1;
        flush_valid = 1'b1;
        step();
        idle_inputs();
        train_pair(3, 3);
        group2(1, 3, 0, 3);
        expect_mask = 4'b0010;
        cycle(0, 0, 0);
        clear_period = 32'd600;
        repeat (600 + ROWS + 10) cycle(0, 0, 0);
        clear_period = 32'd0;
        group2(1, 3, 0, 3);
        expect_mask = 4'b0000;
        cycle(0, 0, 0);

        // reset in the middle of traffic, then allocation right after it
        for (int i = 0; i < 20; i++) random_cycle();
        #1;
        rst = 1'b1;
        step();
        #1;
        rst = 1'b0;
        drive_slot(0, 1, store_pc[0]);
        drive_slot(1, 0, load_pc[0]);
        if (pred_valid !== 4'b0000) fail("prediction out of reset");
        step();
        idle_inputs();
        cycle(0, 0, 0);

        $display("predictions %0d bypass %0d conflicts %0d (%0d served) trainings %0d",
                 predictions, bypass_predictions, conflicts, served_conflicts, trainings);
        if (errors != 0) $fatal(1, "FAIL tb_store_sets with %0d errors", errors);
        if (predictions < 100 || bypass_predictions < 10 || trainings < 50 || served_conflicts < 50)
            $fatal(1, "FAIL tb_store_sets stimulus too thin");
        $display("PASS tb_store_sets");
        $finish;
    end

endmodule
