// ============================================================================
// nb_lsu_head_ops.v : fences, LR/SC, AMOs and IO loads at the head
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_head_ops #(
    parameter LOCK_TIMEOUT = 64
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          mode,
    input  wire                          sb_drained,

    // L1D events
    input  wire                          ev_inv_valid,
    input  wire [`NB_LINE_W-1:0]         ev_inv_line,
    input  wire                          ev_fill_valid,
    input  wire [`NB_MSHR_W-1:0]         ev_fill_mshr,

    // head entries of the load and store queues
    input  wire [`NB_TAG_W-1:0]          head_tag,
    input  wire                          lq_hd_valid,
    input  wire [`NB_TAG_W-1:0]          lq_hd_tag,
    input  wire [`NB_OP_W-1:0]           lq_hd_op,
    input  wire [`NB_FUNC_W-1:0]         lq_hd_func,
    input  wire [`NB_SIZE_W-1:0]         lq_hd_size,
    input  wire                          lq_hd_signed,
    input  wire [`NB_PA_W-1:0]           lq_hd_pa,
    input  wire                          lq_hd_io,
    input  wire                          lq_hd_wait,
    input  wire                          lq_hd_fault,
    input  wire                          sq_cm_valid,
    input  wire [`NB_PA_W-1:0]           sq_cm_pa,
    input  wire [`NB_XLEN-1:0]           sq_cm_data,
    input  wire                          sq_cm_resolved,
    input  wire                          sq_cm_data_ok,
    input  wire                          sq_cm_fault,
    input  wire                          sq_drained,

    // line write with unlock, taken in the cycle wr_send is high
    output wire                          wr_send,
    input  wire                          wr_allow,
    output wire                          wr_pending,
    output wire [`NB_LINE_W-1:0]         wr_line,
    output wire [2:0]                    wr_off,
    output wire [`NB_XLEN-1:0]           wr_data,
    output wire [`NB_LINE_BYTES-1:0]     wr_mask,
    output wire                          wr_ordered,
    input  wire                          wr_resp_valid,

    // replay-port reads and results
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

    output wire                          idle
);

    // FENCE predecessor and successor sets are not needed, because every
    // FENCE waits for the full drain.
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_func = &{1'b0, lq_hd_func[7:4]};
    /* verilator lint_on UNUSEDSIGNAL */

    // ========================================================================
    // States
    // ========================================================================
    localparam HS_W    = 4;
    localparam WS_W    = 2;
    localparam LS_W    = 2;
    localparam TIMER_W = $clog2(LOCK_TIMEOUT + 1);

    localparam [HS_W-1:0] HS_IDLE    = 4'd0;
    localparam [HS_W-1:0] HS_OPERAND = 4'd1;
    localparam [HS_W-1:0] HS_DRAIN   = 4'd2;
    localparam [HS_W-1:0] HS_UNLOCK  = 4'd3;
    localparam [HS_W-1:0] HS_READ    = 4'd4;
    localparam [HS_W-1:0] HS_RDWAIT  = 4'd5;
    localparam [HS_W-1:0] HS_RDFILL  = 4'd6;
    localparam [HS_W-1:0] HS_ALU     = 4'd7;
    localparam [HS_W-1:0] HS_WRITE   = 4'd8;
    localparam [HS_W-1:0] HS_RESULT  = 4'd9;
    localparam [HS_W-1:0] HS_DONE    = 4'd10;
    localparam [HS_W-1:0] HS_AMOWR   = 4'd11;

    localparam [WS_W-1:0] WS_IDLE    = 2'd0;
    localparam [WS_W-1:0] WS_SEND    = 2'd1;
    localparam [WS_W-1:0] WS_FLIGHT  = 2'd2;

    localparam [LS_W-1:0] LS_NONE    = 2'd0;
    localparam [LS_W-1:0] LS_HELD    = 2'd1;
    localparam [LS_W-1:0] LS_UNLOCK  = 2'd2;

    localparam [TIMER_W-1:0] TIMER_LOAD = LOCK_TIMEOUT - 1;

    // ========================================================================
    // Registers
    // ========================================================================
    reg  [HS_W-1:0]           state_reg;
    reg  [HS_W-1:0]           state_next;
    reg  [`NB_OP_W-1:0]       op_reg;
    reg  [`NB_OP_W-1:0]       op_next;
    reg  [`NB_TAG_W-1:0]      tag_reg;
    reg  [`NB_TAG_W-1:0]      tag_next;
    reg  [3:0]                func_reg;
    reg  [3:0]                func_next;
    reg  [`NB_SIZE_W-1:0]     size_reg;
    reg  [`NB_SIZE_W-1:0]     size_next;
    reg                       signed_reg;
    reg                       signed_next;
    reg  [`NB_PA_W-1:0]       pa_reg;
    reg  [`NB_PA_W-1:0]       pa_next;
    reg  [`NB_XLEN-1:0]       operand_reg;
    reg  [`NB_XLEN-1:0]       operand_next;
    reg  [`NB_XLEN-1:0]       value_reg;
    reg  [`NB_XLEN-1:0]       value_next;
    reg  [`NB_XLEN-1:0]       result_reg;
    reg  [`NB_XLEN-1:0]       result_next;
    reg                       done_valid_reg;
    reg                       done_valid_next;
    reg  [`NB_TAG_W-1:0]      done_tag_reg;

    reg                       rd_valid_reg;
    reg                       rd_valid_next;
    reg  [`NB_RKIND_W-1:0]    rd_kind_reg;
    reg  [`NB_RKIND_W-1:0]    rd_kind_next;
    reg                       rd_mshr_valid_reg;
    reg                       rd_mshr_valid_next;
    reg  [`NB_MSHR_W-1:0]     rd_mshr_reg;
    reg  [`NB_MSHR_W-1:0]     rd_mshr_next;

    reg  [LS_W-1:0]           lock_reg;
    reg  [LS_W-1:0]           lock_next;
    reg  [`NB_LINE_W-1:0]     lock_line_reg;
    reg  [`NB_LINE_W-1:0]     lock_line_next;
    reg  [TIMER_W-1:0]        timer_reg;
    reg  [TIMER_W-1:0]        timer_next;
    reg                       res_valid_reg;
    reg                       res_valid_next;
    reg  [`NB_LINE_W-1:0]     res_line_reg;
    reg  [`NB_LINE_W-1:0]     res_line_next;

    reg  [WS_W-1:0]           ws_reg;
    reg  [WS_W-1:0]           ws_next;
    reg  [`NB_LINE_W-1:0]     wr_line_reg;
    reg  [2:0]                wr_off_reg;
    reg  [`NB_XLEN-1:0]       wr_data_reg;
    reg  [`NB_LINE_BYTES-1:0] wr_mask_reg;
    reg                       wr_ordered_reg;

    // ========================================================================
    // Start condition
    // ========================================================================
    wire op_fence     = (lq_hd_op == `NB_OP_FENCE);
    wire op_fence_tso = (lq_hd_op == `NB_OP_FENCE_TSO);
    wire op_atomic    = (lq_hd_op == `NB_OP_SC) || (lq_hd_op == `NB_OP_AMO);
    wire op_lr        = (lq_hd_op == `NB_OP_LR);
    wire op_io_load   = (lq_hd_op == `NB_OP_LOAD) && lq_hd_io;

    // fences, SC and AMO never pass a load pipe, so they need no wait flag
    wire start_ok     = op_fence || op_fence_tso || op_atomic ||
                        ((op_lr || op_io_load) && (lq_hd_wait || lq_hd_fault));
    wire at_head      = lq_hd_valid && (lq_hd_tag == head_tag);
    wire already_done = done_valid_reg && (done_tag_reg == lq_hd_tag);
    wire start        = (state_reg == HS_IDLE) && at_head && start_ok && !already_done;

    // ========================================================================
    // Read value and AMO ALU
    // ========================================================================
    wire [`NB_LINE_W-1:0]     pa_line    = pa_reg[`NB_PA_W-1:`NB_LINE_OFF_W];
    reg  [`NB_XLEN-1:0]       resp_raw;
    reg  [3:0]                resp_byte;
    integer                   k;

    // access bytes start at the low three address bits of the window
    always @* begin
        for (k = 0; k < 8; k = k + 1) begin
            resp_byte           = k[3:0] + {1'b0, pa_reg[2:0]};
            resp_raw[8*k+:8]    = hop_resp_data[8*resp_byte+:8];
        end
    end

    reg  [`NB_XLEN-1:0]       resp_ext;

    always @* begin
        case (size_reg)
            `NB_SZ_BYTE:   resp_ext = {{56{signed_reg & resp_raw[7]}}, resp_raw[7:0]};
            `NB_SZ_HALF:   resp_ext = {{48{signed_reg & resp_raw[15]}}, resp_raw[15:0]};
            `NB_SZ_WORD:   resp_ext = {{32{signed_reg & resp_raw[31]}}, resp_raw[31:0]};
            default:       resp_ext = resp_raw;
        endcase
    end

    wire                      amo_word  = (size_reg == `NB_SZ_WORD);
    wire [`NB_XLEN-1:0]       alu_a     = amo_word ? {{32{value_reg[31]}}, value_reg[31:0]} : value_reg;
    wire [`NB_XLEN-1:0]       alu_b     = amo_word ? {{32{operand_reg[31]}}, operand_reg[31:0]} : operand_reg;
    wire [`NB_XLEN-1:0]       alu_ua    = amo_word ? {32'd0, value_reg[31:0]} : value_reg;
    wire [`NB_XLEN-1:0]       alu_ub    = amo_word ? {32'd0, operand_reg[31:0]} : operand_reg;
    wire                      alu_lt    = $signed(alu_a) < $signed(alu_b);
    wire                      alu_ltu   = alu_ua < alu_ub;

    reg  [`NB_XLEN-1:0]       alu_out;

    always @* begin
        case (func_reg)
            `NB_AMO_SWAP: alu_out = operand_reg;
            `NB_AMO_ADD:  alu_out = value_reg + operand_reg;
            `NB_AMO_AND:  alu_out = value_reg & operand_reg;
            `NB_AMO_OR:   alu_out = value_reg | operand_reg;
            `NB_AMO_XOR:  alu_out = value_reg ^ operand_reg;
            `NB_AMO_MIN:  alu_out = alu_lt ? value_reg : operand_reg;
            `NB_AMO_MAX:  alu_out = alu_lt ? operand_reg : value_reg;
            `NB_AMO_MINU: alu_out = alu_ltu ? value_reg : operand_reg;
            `NB_AMO_MAXU: alu_out = alu_ltu ? operand_reg : value_reg;
            default:      alu_out = operand_reg;
        endcase
    end

    // bytes of the access on the line
    reg  [7:0]                size_bytes;

    always @* begin
        case (size_reg)
            `NB_SZ_BYTE:   size_bytes = 8'h01;
            `NB_SZ_HALF:   size_bytes = 8'h03;
            `NB_SZ_WORD:   size_bytes = 8'h0f;
            default:       size_bytes = 8'hff;
        endcase
    end

    wire [`NB_LINE_BYTES-1:0] access_mask = {56'd0, size_bytes} << pa_reg[`NB_LINE_OFF_W-1:0];

    // ========================================================================
    // Sequencer
    // ========================================================================
    wire wr_idle      = (ws_reg == WS_IDLE);
    wire drained      = sq_drained && sb_drained && wr_idle && (lock_reg != LS_UNLOCK);
    wire inv_res      = ev_inv_valid && (ev_inv_line == res_line_reg);
    wire res_match    = res_valid_reg && !inv_res && (res_line_reg == pa_line);
    wire fill_rd      = ev_fill_valid && (ev_fill_mshr == rd_mshr_reg);
    wire lock_expire  = (lock_reg == LS_HELD) && (timer_reg == {TIMER_W{1'b0}});

    reg                       wr_load;
    reg  [`NB_LINE_W-1:0]     wr_load_line;
    reg  [2:0]                wr_load_off;
    reg  [`NB_XLEN-1:0]       wr_load_data;
    reg  [`NB_LINE_BYTES-1:0] wr_load_mask;
    reg                       wr_load_ordered;
    reg                       seq_unlock;
    reg                       seq_lock;

    always @* begin
        state_next         = state_reg;
        op_next            = op_reg;
        tag_next           = tag_reg;
        func_next          = func_reg;
        size_next          = size_reg;
        signed_next        = signed_reg;
        pa_next            = pa_reg;
        operand_next       = operand_reg;
        value_next         = value_reg;
        result_next        = result_reg;
        rd_valid_next      = rd_valid_reg;
        rd_kind_next       = rd_kind_reg;
        rd_mshr_valid_next = rd_mshr_valid_reg;
        rd_mshr_next       = rd_mshr_reg;
        done_valid_next    = done_valid_reg && lq_hd_valid && (lq_hd_tag == done_tag_reg);
        res_valid_next     = res_valid_reg && !inv_res;
        res_line_next      = res_line_reg;
        wr_load            = 1'b0;
        wr_load_line       = pa_line;
        wr_load_off        = pa_reg[2:0];
        wr_load_data       = operand_reg;
        wr_load_mask       = access_mask;
        wr_load_ordered    = (mode == `NB_MODE_TSO);
        seq_unlock         = 1'b0;
        seq_lock           = 1'b0;

        case (state_reg)
            HS_IDLE: begin
                if (start) begin
                    op_next     = lq_hd_op;
                    tag_next    = lq_hd_tag;
                    func_next   = lq_hd_func[3:0];
                    size_next   = lq_hd_size;
                    signed_next = lq_hd_signed || op_lr || (lq_hd_op == `NB_OP_AMO);
                    pa_next     = lq_hd_pa;
                    if (lq_hd_fault || op_fence_tso) begin
                        state_next = HS_DONE;
                    end else if (op_atomic) begin
                        state_next = HS_OPERAND;
                    end else begin
                        state_next = HS_DRAIN;
                    end
                end
            end

            HS_OPERAND: begin
                if (sq_cm_valid && sq_cm_resolved) begin
                    pa_next      = sq_cm_pa;
                    operand_next = sq_cm_data;
                    if (sq_cm_fault) begin
                        state_next = HS_DONE;
                    end else if (sq_cm_data_ok) begin
                        state_next = HS_DRAIN;
                    end
                end
            end

            HS_DRAIN: begin
                if (drained) begin
                    case (op_reg)
                        `NB_OP_FENCE: begin
                            state_next = HS_DONE;
                        end
                        `NB_OP_SC: begin
                            res_valid_next = 1'b0;
                            if (res_match) begin
                                wr_load     = 1'b1;
                                seq_unlock  = 1'b1;
                                result_next = {`NB_XLEN{1'b0}};
                                state_next  = HS_WRITE;
                            end else if (lock_reg == LS_HELD) begin
                                wr_load         = 1'b1;
                                wr_load_line    = lock_line_reg;
                                wr_load_mask    = {`NB_LINE_BYTES{1'b0}};
                                wr_load_ordered = 1'b0;
                                seq_unlock      = 1'b1;
                                result_next     = {{(`NB_XLEN - 1) {1'b0}}, 1'b1};
                                state_next      = HS_WRITE;
                            end else begin
                                result_next = {{(`NB_XLEN - 1) {1'b0}}, 1'b1};
                                state_next  = HS_RESULT;
                            end
                        end
                        `NB_OP_LOAD: begin
                            rd_valid_next      = 1'b1;
                            rd_kind_next       = `NB_RKIND_UNCACHED;
                            rd_mshr_valid_next = 1'b0;
                            state_next         = HS_READ;
                        end
                        default: begin
                            // LR and AMO release a held line before locking another
                            if (lock_reg == LS_HELD) begin
                                wr_load         = 1'b1;
                                wr_load_line    = lock_line_reg;
                                wr_load_mask    = {`NB_LINE_BYTES{1'b0}};
                                wr_load_ordered = 1'b0;
                                seq_unlock      = 1'b1;
                                res_valid_next  = 1'b0;
                                state_next      = HS_UNLOCK;
                            end else begin
                                rd_valid_next      = 1'b1;
                                rd_kind_next       = `NB_RKIND_LOCKED;
                                rd_mshr_valid_next = 1'b0;
                                state_next         = HS_READ;
                            end
                        end
                    endcase
                end
            end

            HS_UNLOCK: begin
                if (wr_idle && (lock_reg == LS_NONE)) begin
                    rd_valid_next      = 1'b1;
                    rd_kind_next       = `NB_RKIND_LOCKED;
                    rd_mshr_valid_next = 1'b0;
                    state_next         = HS_READ;
                end
            end

            HS_READ: begin
                if (hop_rd_ready) begin
                    rd_valid_next = 1'b0;
                    state_next    = HS_RDWAIT;
                end
            end

            HS_RDWAIT: begin
                if (hop_resp_valid) begin
                    case (hop_resp_code)
                        `NB_RESP_HIT: begin
                            value_next  = resp_raw;
                            result_next = resp_ext;
                            if (op_reg == `NB_OP_AMO) begin
                                state_next = HS_ALU;
                            end else begin
                                state_next = HS_RESULT;
                            end
                            if (op_reg == `NB_OP_LR) begin
                                seq_lock       = 1'b1;
                                res_valid_next = !(ev_inv_valid && (ev_inv_line == pa_line));
                                res_line_next  = pa_line;
                            end
                        end
                        `NB_RESP_MISS: begin
                            rd_mshr_next = hop_resp_mshr;
                            state_next   = HS_RDFILL;
                        end
                        default: begin
                            rd_valid_next = 1'b1;
                            state_next    = HS_READ;
                        end
                    endcase
                end
            end

            HS_RDFILL: begin
                if (fill_rd) begin
                    // an uncached read collects its data from the MSHR
                    rd_valid_next      = 1'b1;
                    rd_mshr_valid_next = (rd_kind_reg == `NB_RKIND_UNCACHED);
                    state_next         = HS_READ;
                end
            end

            // the new value is registered before the write to keep the
            // 64-bit add and compare off the line-write path
            HS_ALU: begin
                operand_next = alu_out;
                state_next   = HS_AMOWR;
            end

            HS_AMOWR: begin
                wr_load    = 1'b1;
                state_next = HS_WRITE;
            end

            HS_WRITE: begin
                if (wr_idle) begin
                    state_next = HS_RESULT;
                end
            end

            HS_RESULT, HS_DONE: begin
                done_valid_next = 1'b1;
                state_next      = HS_IDLE;
            end

            default: state_next = HS_IDLE;
        endcase
    end

    // ========================================================================
    // Lock and timeout
    // ========================================================================
    // The timeout unlock clears the reservation when it is queued, one cycle
    // ahead of the request, so no SC can pass on a line that is unlocked.
    wire timer_unlock = lock_expire && !seq_unlock && wr_idle;

    always @* begin
        lock_next      = lock_reg;
        lock_line_next = lock_line_reg;
        timer_next     = timer_reg;
        case (lock_reg)
            LS_NONE: begin
                if (seq_lock) begin
                    lock_next      = LS_HELD;
                    lock_line_next = pa_line;
                    timer_next     = TIMER_LOAD;
                end
            end
            LS_HELD: begin
                if (seq_unlock || timer_unlock) begin
                    lock_next = LS_UNLOCK;
                end else if (timer_reg != {TIMER_W{1'b0}}) begin
                    timer_next = timer_reg - 1'b1;
                end
            end
            default: begin
                if (wr_resp_valid) begin
                    lock_next = LS_NONE;
                end
            end
        endcase
    end

    // ========================================================================
    // Line-write slot
    // ========================================================================
    // Every head write carries an unlock of a line the L1D keeps writable,
    // so it is always done and needs no retry.
    wire slot_load = wr_load || timer_unlock;

    always @* begin
        ws_next = ws_reg;
        case (ws_reg)
            WS_IDLE: begin
                if (slot_load) begin
                    ws_next = WS_SEND;
                end
            end
            WS_SEND: begin
                if (wr_allow) begin
                    ws_next = WS_FLIGHT;
                end
            end
            default: begin
                if (wr_resp_valid) begin
                    ws_next = WS_IDLE;
                end
            end
        endcase
    end

    // ========================================================================
    // Register update
    // ========================================================================
    always @(posedge clk) begin
        if (rst) begin
            state_reg         <= HS_IDLE;
            done_valid_reg    <= 1'b0;
            rd_valid_reg      <= 1'b0;
            rd_kind_reg       <= `NB_RKIND_REPLAY;
            rd_mshr_valid_reg <= 1'b0;
            rd_mshr_reg       <= {`NB_MSHR_W{1'b0}};
            lock_reg          <= LS_NONE;
            timer_reg         <= {TIMER_W{1'b0}};
            res_valid_reg     <= 1'b0;
            ws_reg            <= WS_IDLE;
            op_reg            <= `NB_OP_LOAD;
        end else begin
            state_reg         <= state_next;
            done_valid_reg    <= done_valid_next;
            rd_valid_reg      <= rd_valid_next;
            rd_kind_reg       <= rd_kind_next;
            rd_mshr_valid_reg <= rd_mshr_valid_next;
            rd_mshr_reg       <= rd_mshr_next;
            lock_reg          <= lock_next;
            timer_reg         <= timer_next;
            res_valid_reg     <= res_valid_next && !timer_unlock;
            ws_reg            <= ws_next;
            op_reg            <= op_next;
        end
    end

    // operands, values and line-write fields carry no reset
    always @(posedge clk) begin
        tag_reg       <= tag_next;
        func_reg      <= func_next;
        size_reg      <= size_next;
        signed_reg    <= signed_next;
        pa_reg        <= pa_next;
        operand_reg   <= operand_next;
        value_reg     <= value_next;
        result_reg    <= result_next;
        lock_line_reg <= lock_line_next;
        res_line_reg  <= res_line_next;
        if (state_reg == HS_RESULT || state_reg == HS_DONE) begin
            done_tag_reg <= tag_reg;
        end
        if (ws_reg == WS_IDLE && slot_load) begin
            if (timer_unlock) begin
                wr_line_reg    <= lock_line_reg;
                wr_off_reg     <= 3'd0;
                wr_data_reg    <= {`NB_XLEN{1'b0}};
                wr_mask_reg    <= {`NB_LINE_BYTES{1'b0}};
                wr_ordered_reg <= 1'b0;
            end else begin
                wr_line_reg    <= wr_load_line;
                wr_off_reg     <= wr_load_off;
                wr_data_reg    <= wr_load_data;
                wr_mask_reg    <= wr_load_mask;
                wr_ordered_reg <= wr_load_ordered;
            end
        end
    end

    // ========================================================================
    // Outputs
    // ========================================================================
    // A faulting LR or IO load is commit-ready before the unit starts on it,
    // so the ROB can commit it in the start cycle. The done mark is given only
    // while the LQ head still holds the op, because after that commit the
    // head is a younger entry that has not executed.
    wire op_at_head = lq_hd_valid && (lq_hd_tag == tag_reg);

    assign wr_send           = (ws_reg == WS_SEND) && wr_allow;
    assign wr_pending        = (ws_reg == WS_SEND);
    assign wr_line           = wr_line_reg;
    assign wr_off            = wr_off_reg;
    assign wr_data           = wr_data_reg;
    assign wr_mask           = wr_mask_reg;
    assign wr_ordered        = wr_ordered_reg;

    assign hop_done          = ((state_reg == HS_RESULT) || (state_reg == HS_DONE)) && op_at_head;
    assign hop_rd_valid      = rd_valid_reg;
    assign hop_rd_addr       = pa_reg;
    assign hop_rd_kind       = rd_kind_reg;
    assign hop_rd_mshr_valid = rd_mshr_valid_reg;
    assign hop_rd_mshr       = rd_mshr_reg;
    assign hop_late_valid    = (state_reg == HS_RESULT);
    assign hop_late_tag      = tag_reg;
    assign hop_late_data     = result_reg;

    assign idle              = (state_reg == HS_IDLE) && wr_idle && (lock_reg == LS_NONE);

endmodule
