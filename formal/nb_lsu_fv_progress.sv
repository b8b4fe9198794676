// ============================================================================
// nb_lsu_fv_progress.sv : head progress proof harness
// ============================================================================
`include "nb_lsu_defs.vh"

// The load queue is modelled at four entries with three-bit pointers. Entry
// fields that only choose between a pass and a replay are free in every
// cycle, because either choice must end in a pass within the bound.
module nb_lsu_fv_progress #(
    parameter BOUND   = 7,
    parameter EPOCH_W = 1
) (
    input logic clk,

    // configuration and L1D events
    input logic [`NB_FILTER_W-1:0] filter,
    input logic                    inv_valid,
    input logic [  `NB_LINE_W-1:0] inv_line,
    input logic                    fill_valid,
    input logic [  `NB_MSHR_W-1:0] fill_mshr,

    // ROB and store queue actions
    input logic [2:0] alloc_n,
    input logic       store_alloc,
    input logic [2:0] commit_n,
    input logic       store_drain,
    input logic [3:0] exec,

    // check window fields
    input logic [              3:0] win_nocheck,
    input logic [              3:0] win_reord,
    input logic [              3:0] win_unres,
    input logic [              3:0] win_wrapped,
    input logic [              3:0] win_split,
    input logic [    4*EPOCH_W-1:0] win_snoop0,
    input logic [    4*EPOCH_W-1:0] win_snoop1,
    input logic [4*`NB_BUCKET_W-1:0] win_bucket0,
    input logic [4*`NB_BUCKET_W-1:0] win_bucket1,
    input logic [    4*EPOCH_W-1:0] win_fill,
    input logic [    4*EPOCH_W-1:0] win_rpl,

    // load detail and data paths
    input logic [      `NB_PA_W-1:0] det_pa,
    input logic [    `NB_LINE_W-1:0] det_pa_hi,
    input logic [    `NB_SIZE_W-1:0] det_size,
    input logic                      det_signed,
    input logic [`NB_SSIT_IDX_W-1:0] det_ssit,
    input logic [`NB_SSIT_IDX_W-1:0] det_unres_ssit,
    input logic [        `NB_XLEN-1:0] val_rd_data,
    input logic [ 8*`NB_WIN_BYTES-1:0] sbr_data,
    input logic [   `NB_WIN_BYTES-1:0] sbr_mask,
    input logic [    `NB_MSHR_W-1:0] resp_mshr,
    input logic [ 8*`NB_WIN_BYTES-1:0] resp_data
);

    localparam IDX_W = 2;
    localparam PTR_W = 3;
    localparam TAG_W = `NB_TAG_W;

    // ========================================================================
    // Reset in the first cycle
    // ========================================================================
    logic rst;
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;
    assign rst = init;

    // ========================================================================
    // Queue pointers and entries
    // ========================================================================
    logic [PTR_W-1:0] head;
    logic [PTR_W-1:0] tail;
    logic [PTR_W-1:0] sq_head;
    logic [PTR_W-1:0] sq_tail;
    logic [TAG_W-1:0] base_tag;
    logic [      3:0] done;
    logic [PTR_W-1:0] sq_pos [0:3];

    logic [PTR_W-1:0] used;
    logic [PTR_W-1:0] sq_used;
    logic [PTR_W-1:0] chk_ptr;
    logic [IDX_W-1:0] chk_idx;
    logic [PTR_W-1:0] checked;
    logic [PTR_W-1:0] win_room;
    logic [      3:0] win_valid;
    logic [      3:0] win_done;
    logic [IDX_W-1:0] head_idx;

    assign used     = tail - head;
    assign sq_used  = sq_tail - sq_head;
    assign chk_idx  = chk_ptr[IDX_W-1:0];
    assign checked  = chk_ptr - head;
    assign win_room = tail - chk_ptr;
    assign head_idx = head[IDX_W-1:0];

    always_comb begin
        for (int k = 0; k < 4; k++) begin
            win_valid[k] = (k < win_room);
            win_done[k]  = done[IDX_W'(chk_idx + k)];
        end
    end

    // ========================================================================
    // Unit under proof
    // ========================================================================
    logic             flush_valid;
    logic [TAG_W-1:0] flush_tag;
    logic [TAG_W-1:0] head_tag;
    logic             rp_req_valid;
    logic             rp_resp_valid;
    logic             squash_valid;
    logic [TAG_W-1:0] squash_tag;

    assign head_tag = base_tag - 8'd1;

    nb_lsu_replay #(
        .LQ_DEPTH(4),
        .SQ_DEPTH(4),
        .EPOCH_W (EPOCH_W)
    ) u_replay (
        .clk                (clk),
        .rst                (rst),
        .filter             (filter),
        .s_ev_inv_valid     (inv_valid),
        .s_ev_inv_line      (inv_line),
        .s_ev_fill_valid    (fill_valid),
        .s_ev_fill_mshr     (fill_mshr),
        .snoop_epochs       (),
        .fill_epoch         (),
        .rpl_epoch          (),
        .snoop_wrap         (),
        .fill_wrap          (),
        .rpl_wrap           (),
        .any_wrap           (),
        .lq_head_ptr        (head),
        .lq_tail_ptr        (tail),
        .sq_head_ptr        (sq_head),
        .head_tag           (head_tag),
        .flush_valid        (flush_valid),
        .flush_tag          (flush_tag),
        .chk_ptr            (chk_ptr),
        .win_valid          (win_valid),
        .win_done           (win_done),
        .win_nocheck        (win_nocheck),
        .win_reord          (win_reord),
        .win_unres          (win_unres),
        .win_wrapped        (win_wrapped),
        .win_split          (win_split),
        .win_snoop0         (win_snoop0),
        .win_snoop1         (win_snoop1),
        .win_bucket0        (win_bucket0),
        .win_bucket1        (win_bucket1),
        .win_fill           (win_fill),
        .win_rpl            (win_rpl),
        .det_tag            (base_tag + TAG_W'(checked)),
        .det_pa             (det_pa),
        .det_pa_hi          (det_pa_hi),
        .det_size           (det_size),
        .det_signed         (det_signed),
        .det_sq_pos         (sq_pos[chk_idx]),
        .det_ssit           (det_ssit),
        .det_unres_ssit     (det_unres_ssit),
        .val_rd_en          (),
        .val_rd_idx         (),
        .val_rd_data        (val_rd_data),
        .sbr_valid          (),
        .sbr_line           (),
        .sbr_dw             (),
        .sbr_data           (sbr_data),
        .sbr_mask           (sbr_mask),
        .m_rp_req_valid     (rp_req_valid),
        .m_rp_req_addr      (),
        .m_rp_req_kind      (),
        .m_rp_req_mshr_valid(),
        .m_rp_req_mshr      (),
        .m_rp_resp_valid    (rp_resp_valid),
        .m_rp_resp_code     (`NB_RESP_HIT),
        .m_rp_resp_mshr     (resp_mshr),
        .m_rp_resp_data     (resp_data),
        .hop_rd_valid       (1'b0),
        .hop_rd_ready       (),
        .hop_rd_addr        ('0),
        .hop_rd_kind        ('0),
        .hop_rd_mshr_valid  (1'b0),
        .hop_rd_mshr        ('0),
        .hop_resp_valid     (),
        .hop_resp_code      (),
        .hop_resp_mshr      (),
        .hop_resp_data      (),
        .hop_late_valid     (1'b0),
        .hop_late_tag       ('0),
        .hop_late_data      ('0),
        .m_late_valid       (),
        .m_late_tag         (),
        .m_late_data        (),
        .m_squash_valid     (squash_valid),
        .m_squash_tag       (squash_tag),
        .train_valid        (),
        .train_load_ssit    (),
        .train_store_ssit   (),
        .cnt_replay         (),
        .cnt_squash_unres   (),
        .cnt_squash_epoch   (),
        .cnt_squash_both    (),
        .cnt_squash_other   ()
    );

    // ========================================================================
    // ROB and store queue model
    // ========================================================================
    logic             squash_last;
    logic [TAG_W-1:0] squash_last_tag;
    logic [PTR_W-1:0] flush_at;
    logic [PTR_W-1:0] alloc_count;
    logic             store_take;
    logic             drain_take;

    // every squash is answered in the next cycle by a flush of all younger ops
    assign flush_valid = squash_last;
    assign flush_at    = PTR_W'(squash_last_tag - base_tag) + 3'd1;
    assign flush_tag   = base_tag + TAG_W'(flush_at);
    assign alloc_count = flush_valid ? 3'd0 : alloc_n;
    assign store_take  = store_alloc && !flush_valid && (sq_used < 3'd4);

    // the SQ head never passes the oldest load
    assign drain_take  = store_drain && (sq_head != sq_tail) &&
                         !((used != 3'd0) && (sq_head == sq_pos[head_idx]));

    always_comb begin
        assume (alloc_n <= 3'd4 - used);
        assume (commit_n <= checked);
        assume (!flush_valid || (commit_n <= flush_at));
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            squash_last <= 1'b0;
        end else begin
            squash_last <= squash_valid;
        end
        squash_last_tag <= squash_tag;
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            head     <= '0;
            tail     <= '0;
            sq_head  <= '0;
            sq_tail  <= '0;
            base_tag <= '0;
            done     <= '0;
        end else begin
            head     <= head + commit_n;
            base_tag <= base_tag + TAG_W'(commit_n);
            tail     <= flush_valid ? head + flush_at : tail + alloc_count;
            sq_head  <= sq_head + PTR_W'(drain_take);
            if (flush_valid && (flush_at < used)) begin
                sq_tail <= sq_pos[IDX_W'(head_idx + flush_at[IDX_W-1:0])];
            end else begin
                sq_tail <= sq_tail + PTR_W'(store_take);
            end
            for (int i = 0; i < 4; i++) begin
                logic [IDX_W-1:0] head_offset;
                logic [IDX_W-1:0] tail_offset;
                head_offset = IDX_W'(i - head_idx);
                tail_offset = IDX_W'(i - tail[IDX_W-1:0]);
                if ({1'b0, tail_offset} < alloc_count) begin
                    done[i]   <= 1'b0;
                    sq_pos[i] <= sq_tail + PTR_W'(store_take);
                end else if (exec[i] && ({1'b0, head_offset} < used)) begin
                    done[i] <= 1'b1;
                end
            end
        end
    end

    // ========================================================================
    // L1D replay port: every request is answered hit two cycles later
    // ========================================================================
    logic req1_valid;
    logic req2_valid;

    assign rp_resp_valid = req2_valid;

    always_ff @(posedge clk) begin
        if (rst) begin
            req1_valid <= 1'b0;
            req2_valid <= 1'b0;
        end else begin
            req1_valid <= rp_req_valid;
            req2_valid <= req1_valid;
        end
    end

    // ========================================================================
    // Property: the entry at chk_ptr passes within BOUND cycles
    // ========================================================================
    logic [PTR_W-1:0] chk_last;
    logic [      3:0] wait_count;
    logic             head_ready;

    assign head_ready = win_valid[0] && win_done[0] && (sq_head == sq_pos[chk_idx]);

    always_ff @(posedge clk) begin
        if (rst) begin
            chk_last   <= '0;
            wait_count <= '0;
        end else begin
            chk_last <= chk_ptr;
            if (!head_ready || (chk_ptr != chk_last)) begin
                wait_count <= head_ready ? 4'd1 : 4'd0;
            end else if (wait_count != 4'd15) begin
                wait_count <= wait_count + 4'd1;
            end
        end
    end

    always_comb begin
        if (!rst) assert (wait_count <= BOUND);
    end

    // ========================================================================
    // Queue invariants
    // ========================================================================
    logic [3:0] in_queue;
    logic [3:0] sq_order;
    logic       moved;

    assign moved = (chk_ptr != chk_last);

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic [IDX_W-1:0] head_offset;
            logic [IDX_W-1:0] next;
            logic [PTR_W-1:0] pos_depth;
            logic [PTR_W-1:0] next_depth;
            head_offset = IDX_W'(i - head_idx);
            next        = IDX_W'(i + 1);
            in_queue[i] = ({1'b0, head_offset} < used);
            pos_depth   = sq_pos[i] - sq_head;
            next_depth  = sq_pos[next] - sq_head;

            // store positions lie in the SQ and rise in program order
            sq_order[i] = !in_queue[i] ||
                          ((pos_depth <= sq_used) &&
                           (({1'b0, head_offset} + 3'd1 >= used) || (pos_depth <= next_depth)));
        end
        if (!rst) begin
            assert (used <= 3'd4);
            assert (sq_used <= 3'd4);
            assert (PTR_W'(u_replay.chk_reg - head) <= used);
            assert (&sq_order);
        end
    end

    // ========================================================================
    // Replay engine invariants
    // ========================================================================
    logic       busy;
    logic [1:0] need;
    logic [1:0] pend;
    logic [1:0] stage1;
    logic [1:0] stage2;
    logic [1:0] got;
    logic [2:0] lo_step;
    logic       read_ok;

    assign busy   = (u_replay.state_reg != 2'd0);
    assign need   = {u_replay.rpl_split_reg, 1'b1};
    assign pend   = u_replay.req_pend_reg;
    assign got    = u_replay.got_reg;
    assign stage1 = {u_replay.own1_mine_reg && u_replay.own1_half_reg,
                     u_replay.own1_mine_reg && !u_replay.own1_half_reg};
    assign stage2 = {u_replay.own2_mine_reg && u_replay.own2_half_reg,
                     u_replay.own2_mine_reg && !u_replay.own2_half_reg};

    // the second line follows the first by one cycle
    always_comb begin
        lo_step = pend[0] ? 3'd1 : stage1[0] ? 3'd2 : stage2[0] ? 3'd3 : 3'd4;
        if (u_replay.rpl_split_reg) begin
            read_ok = (pend == 2'b11) && (stage1 == 2'b00) && (stage2 == 2'b00) && (got == 2'b00) ||
                      (pend == 2'b10) && (stage1 == 2'b01) && (stage2 == 2'b00) && (got == 2'b00) ||
                      (pend == 2'b00) && (stage1 == 2'b10) && (stage2 == 2'b01) && (got == 2'b00) ||
                      (pend == 2'b00) && (stage1 == 2'b00) && (stage2 == 2'b10) && (got == 2'b01);
        end else begin
            read_ok = !got[0] &&
                      ((pend == 2'b01) && (stage1 == 2'b00) && (stage2 == 2'b00) ||
                       (pend == 2'b00) && (stage1 == 2'b01) && (stage2 == 2'b00) ||
                       (pend == 2'b00) && (stage1 == 2'b00) && (stage2 == 2'b01));
        end
    end

    always_comb begin
        if (!rst) begin
            // the port answers only the engine
            assert (req1_valid == u_replay.own1_mine_reg);
            assert (req2_valid == u_replay.own2_mine_reg);

            // every answer is a hit, so nothing waits for a fill
            assert (u_replay.fill_wait_reg == 2'b00);

            // a squash is followed by its flush
            assert (squash_last == u_replay.wait_flush_reg);
            assert (!squash_last || (!busy && moved &&
                                     (squash_last_tag == base_tag + TAG_W'(checked) - 8'd1)));

            // the entry under replay stays at the check pointer
            assert (!busy || (!moved && win_valid[0] && win_done[0] &&
                              (u_replay.rpl_tag_reg == base_tag + TAG_W'(checked)) &&
                              (u_replay.rpl_sq_pos_reg == sq_pos[chk_idx])));
            assert ((u_replay.state_reg == 2'd1) || (stage1 == 2'b00) && (stage2 == 2'b00));
            assert ((u_replay.state_reg != 2'd1) || read_ok);
            assert ((u_replay.state_reg != 2'd1) || pend[0] || head_ready);
            assert ((u_replay.state_reg < 2'd2) || head_ready);

            // cycles already spent against the steps left
            if (head_ready && !moved) begin
                assert (busy || squash_last || (wait_count == 4'd0));
                assert ((u_replay.state_reg != 2'd1) || ({1'b0, wait_count} <= lo_step));
                assert ((u_replay.state_reg != 2'd2) || (wait_count <= 4'd5));
                assert ((u_replay.state_reg != 2'd3) || (wait_count <= 4'd6));
            end
        end
    end

endmodule
