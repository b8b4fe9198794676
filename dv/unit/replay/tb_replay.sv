// ============================================================================
// tb_replay.sv : replay and compare unit testbench
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_replay;

    // ========================================================================
    // Sizes
    // ========================================================================
    localparam LQD = 6;
    localparam SQD = 8;
    localparam EW = 3;
    localparam LIW = 3;
    localparam LPW = LIW + 1;
    localparam SIW = 3;
    localparam SPW = SIW + 1;
    localparam NBK = `NB_BUCKETS;
    localparam BKW = `NB_BUCKET_W;
    localparam SW = 5;
    localparam GIW = 3;
    localparam GTW = 45 - GIW;
    localparam GN = 1 << GIW;
    localparam MEM_BYTES = 8192;
    localparam LOAD_LINES = 64;
    localparam ERROR_LIMIT = 100;

    // ========================================================================
    // DUT connections
    // ========================================================================
    logic              clk = 1'b0;
    logic              rst;
    logic [       1:0] filter;
    logic              achk_en;
    logic              drain;
    logic              drn_fire;
    logic              drn_writes;
    logic [      41:0] drn_line;
    logic [      63:0] drn_mask;
    wire               seq_wrap;
    logic              s_ev_inv_valid;
    logic [      41:0] s_ev_inv_line;
    logic              s_ev_fill_valid;
    logic [       3:0] s_ev_fill_mshr;
    wire  [NBK*EW-1:0] snoop_epochs;
    wire  [    EW-1:0] fill_epoch;
    wire  [    EW-1:0] rpl_epoch;
    wire  [   NBK-1:0] snoop_wrap;
    wire               fill_wrap;
    wire               rpl_wrap;
    wire               any_wrap;
    logic [   LPW-1:0] lq_head_ptr;
    logic [   LPW-1:0] lq_tail_ptr;
    logic [   SPW-1:0] sq_head_ptr;
    logic [       7:0] head_tag;
    logic              flush_valid;
    logic [       7:0] flush_tag;
    logic [       2:0] commit_n;
    wire  [   LPW-1:0] rpl_ptr;
    wire  [   LPW-1:0] chk_ptr;
    wire  [       2:0] ready_n;
    logic [       3:0] win_valid;
    logic [       3:0] win_done;
    logic [       3:0] win_nocheck;
    logic [       3:0] win_reord;
    logic [       3:0] win_unres;
    logic [       3:0] win_wrapped;
    logic [       3:0] win_split;
    logic [  4*EW-1:0] win_snoop0;
    logic [  4*EW-1:0] win_snoop1;
    logic [ 4*BKW-1:0] win_bucket0;
    logic [ 4*BKW-1:0] win_bucket1;
    logic [  4*EW-1:0] win_fill;
    logic [  4*EW-1:0] win_rpl;
    logic [ 4*SPW-1:0] win_sq_pos;
    logic [ 4*SPW-1:0] win_bound;
    logic [ 4*GIW-1:0] win_gran0;
    logic [ 4*GIW-1:0] win_gran1;
    logic [       3:0] win_gran1_en;
    logic [ 4*GTW-1:0] win_tag0;
    logic [ 4*GTW-1:0] win_tag1;
    logic [       7:0] det_tag;
    logic [      47:0] det_pa;
    logic [      41:0] det_pa_hi;
    logic [       1:0] det_size;
    logic              det_signed;
    logic [   SPW-1:0] det_sq_pos;
    logic [      10:0] det_ssit;
    logic [      10:0] det_unres_ssit;
    wire               val_rd_en;
    wire  [   LIW-1:0] val_rd_idx;
    logic [      63:0] val_rd_data;
    wire               sbr_valid;
    wire  [      41:0] sbr_line;
    wire  [       2:0] sbr_dw;
    logic [     127:0] sbr_data;
    logic [      15:0] sbr_mask;
    wire               m_rp_req_valid;
    wire  [      47:0] m_rp_req_addr;
    wire  [       1:0] m_rp_req_kind;
    wire               m_rp_req_mshr_valid;
    wire  [       3:0] m_rp_req_mshr;
    logic              m_rp_resp_valid;
    logic [       1:0] m_rp_resp_code;
    logic [       3:0] m_rp_resp_mshr;
    logic [     127:0] m_rp_resp_data;
    logic              hop_rd_valid;
    wire               hop_rd_ready;
    logic [      47:0] hop_rd_addr;
    logic [       1:0] hop_rd_kind;
    logic              hop_rd_mshr_valid;
    logic [       3:0] hop_rd_mshr;
    wire               hop_resp_valid;
    wire  [       1:0] hop_resp_code;
    wire  [       3:0] hop_resp_mshr;
    wire  [     127:0] hop_resp_data;
    logic              hop_late_valid;
    logic [       7:0] hop_late_tag;
    logic [      63:0] hop_late_data;
    wire               m_late_valid;
    wire  [       7:0] m_late_tag;
    wire  [      63:0] m_late_data;
    wire               m_squash_valid;
    wire  [       7:0] m_squash_tag;
    wire               train_valid;
    wire  [      10:0] train_load_ssit;
    wire  [      10:0] train_store_ssit;
    wire               cnt_replay;
    wire               cnt_squash_unres;
    wire               cnt_squash_epoch;
    wire               cnt_squash_both;
    wire               cnt_squash_other;
    wire               cnt_replay_unres;
    wire               cnt_replay_epoch;
    wire  [       2:0] cnt_check_saved;

    always #5 clk = ~clk;

    // The check pointer is internal, so it is observed by name
    assign chk_ptr = dut.chk_ptr;

    nb_lsu_replay #(
        .LQ_DEPTH  (LQD),
        .SQ_DEPTH  (SQD),
        .EPOCH_W   (EW),
        .SEQ_W     (SW),
        .GRAN_SET_W(GIW)
    ) dut (
        .clk                (clk),
        .rst                (rst),
        .filter             (filter),
        .achk_en            (achk_en),
        .s_ev_inv_valid     (s_ev_inv_valid),
        .s_ev_inv_line      (s_ev_inv_line),
        .s_ev_fill_valid    (s_ev_fill_valid),
        .s_ev_fill_mshr     (s_ev_fill_mshr),
        .snoop_epochs       (snoop_epochs),
        .fill_epoch         (fill_epoch),
        .rpl_epoch          (rpl_epoch),
        .snoop_wrap         (snoop_wrap),
        .fill_wrap          (fill_wrap),
        .rpl_wrap           (rpl_wrap),
        .any_wrap           (any_wrap),
        .drain              (drain),
        .drn_fire           (drn_fire),
        .drn_writes         (drn_writes),
        .drn_line           (drn_line),
        .drn_mask           (drn_mask),
        .seq_wrap           (seq_wrap),
        .lq_head_ptr        (lq_head_ptr),
        .lq_tail_ptr        (lq_tail_ptr),
        .sq_head_ptr        (sq_head_ptr),
        .head_tag           (head_tag),
        .commit_n           (commit_n),
        .flush_valid        (flush_valid),
        .flush_tag          (flush_tag),
        .rpl_ptr            (rpl_ptr),
        .ready_n            (ready_n),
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
        .win_sq_pos         (win_sq_pos),
        .win_bound          (win_bound),
        .win_gran0          (win_gran0),
        .win_gran1          (win_gran1),
        .win_gran1_en       (win_gran1_en),
        .win_tag0           (win_tag0),
        .win_tag1           (win_tag1),
        .det_tag            (det_tag),
        .det_pa             (det_pa),
        .det_pa_hi          (det_pa_hi),
        .det_size           (det_size),
        .det_signed         (det_signed),
        .det_sq_pos         (det_sq_pos),
        .det_ssit           (det_ssit),
        .det_unres_ssit     (det_unres_ssit),
        .val_rd_en          (val_rd_en),
        .val_rd_idx         (val_rd_idx),
        .val_rd_data        (val_rd_data),
        .sbr_valid          (sbr_valid),
        .sbr_line           (sbr_line),
        .sbr_dw             (sbr_dw),
        .sbr_data           (sbr_data),
        .sbr_mask           (sbr_mask),
        .m_rp_req_valid     (m_rp_req_valid),
        .m_rp_req_addr      (m_rp_req_addr),
        .m_rp_req_kind      (m_rp_req_kind),
        .m_rp_req_mshr_valid(m_rp_req_mshr_valid),
        .m_rp_req_mshr      (m_rp_req_mshr),
        .m_rp_resp_valid    (m_rp_resp_valid),
        .m_rp_resp_code     (m_rp_resp_code),
        .m_rp_resp_mshr     (m_rp_resp_mshr),
        .m_rp_resp_data     (m_rp_resp_data),
        .hop_rd_valid       (hop_rd_valid),
        .hop_rd_ready       (hop_rd_ready),
        .hop_rd_addr        (hop_rd_addr),
        .hop_rd_kind        (hop_rd_kind),
        .hop_rd_mshr_valid  (hop_rd_mshr_valid),
        .hop_rd_mshr        (hop_rd_mshr),
        .hop_resp_valid     (hop_resp_valid),
        .hop_resp_code      (hop_resp_code),
        .hop_resp_mshr      (hop_resp_mshr),
        .hop_resp_data      (hop_resp_data),
        .hop_late_valid     (hop_late_valid),
        .hop_late_tag       (hop_late_tag),
        .hop_late_data      (hop_late_data),
        .m_late_valid       (m_late_valid),
        .m_late_tag         (m_late_tag),
        .m_late_data        (m_late_data),
        .m_squash_valid     (m_squash_valid),
        .m_squash_tag       (m_squash_tag),
        .train_valid        (train_valid),
        .train_load_ssit    (train_load_ssit),
        .train_store_ssit   (train_store_ssit),
        .cnt_replay         (cnt_replay),
        .cnt_squash_unres   (cnt_squash_unres),
        .cnt_squash_epoch   (cnt_squash_epoch),
        .cnt_squash_both    (cnt_squash_both),
        .cnt_squash_other   (cnt_squash_other),
        .cnt_replay_unres   (cnt_replay_unres),
        .cnt_replay_epoch   (cnt_replay_epoch),
        .cnt_check_saved    (cnt_check_saved)
    );

    // ========================================================================
    // Load queue model
    // ========================================================================
    bit             e_valid      [LQD];
    bit             e_done       [LQD];
    bit             e_stamped    [LQD];
    bit             e_nocheck    [LQD];
    bit             e_reord      [LQD];
    bit             e_unres      [LQD];
    bit             e_wrapped    [LQD];
    bit             e_seq_wrapped[LQD];
    bit             e_split      [LQD];
    bit             e_signed     [LQD];
    logic [    1:0] e_size       [LQD];
    logic [ EW-1:0] e_snoop0     [LQD];
    logic [ EW-1:0] e_snoop1     [LQD];
    logic [BKW-1:0] e_bucket0    [LQD];
    logic [BKW-1:0] e_bucket1    [LQD];
    logic [ EW-1:0] e_fill       [LQD];
    logic [ EW-1:0] e_rpl        [LQD];
    logic [    7:0] e_tag        [LQD];
    logic [   47:0] e_pa         [LQD];
    logic [   41:0] e_pa_hi      [LQD];
    logic [SPW-1:0] e_sq_pos     [LQD];
    logic [   10:0] e_ssit       [LQD];
    logic [   10:0] e_unres_ssit [LQD];
    logic [   63:0] e_value      [LQD];
    int             e_id         [LQD];
    logic [SPW-1:0] e_bound      [LQD];
    logic [   44:0] e_gran0      [LQD];
    logic [   44:0] e_gran1      [LQD];
    bit             e_gran1_en   [LQD];

    int             head_flat;
    int             tail_flat;
    int             sq_head_flat;
    int             sq_tail_flat;
    logic [    7:0] next_tag;
    int             next_id;

    // Epoch model
    logic [ EW-1:0] m_snoop      [NBK];
    logic [ EW-1:0] m_fill;
    logic [ EW-1:0] m_rpl;

    // Store numbers and granule table model, by set and way
    logic [ SW-1:0] m_seq;
    bit             m_way_valid  [ GN] [2];
    logic [GTW-1:0] m_way_tag    [ GN] [2];
    logic [ SW-1:0] m_way_num    [ GN] [2];
    logic [    7:0] m_way_bytes  [ GN] [2];
    bit             m_set_last   [ GN];
    bit             m_evict_valid[ GN];
    logic [ SW-1:0] m_evict_num  [ GN];
    int             m_wraps;
    int             m_evictions;

    // Directed drains, taken before random ones
    typedef struct {
        bit          writes;
        bit          split;
        logic [41:0] line;
        logic [63:0] mask;
        logic [63:0] mask_hi;
    } drn_t;
    drn_t        drn_queue          [        $];
    drn_t        drn_second;
    bit          drn_second_due;

    // Address check history: SQ head of the last three cycles, and loads
    // that saw the enable change while in the queue
    int          sqh_hist           [        3];
    int          rd_hist            [        2];
    bit          achk_moved         [int];
    int          last_achk_change;
    bit          prev_achk;
    int          prev_saved;
    int          n_saved;
    int          n_check_hits;
    int          n_evict_hits;

    // Memory and committed store buffer model
    logic [ 7:0] mem                [MEM_BYTES];
    logic [ 7:0] sb_byte            [MEM_BYTES];
    bit          sb_has             [MEM_BYTES];

    // Per load scoreboard, by allocation id
    bit          replayed           [int];
    bit          need_seen          [int];
    bit   [ 1:0] got_half           [int];
    logic [63:0] exp_raw            [int];
    int          arrival            [int];
    int          squash_cyc         [int];
    bit          passed             [int];
    bit          removed            [int];
    bit          hop_late_at        [int];

    // Events since each load executed, by allocation id
    bit          ev_snoop           [int];
    bit          ev_fill            [int];
    bit          ev_older           [int];

    // Throughput of the replay port
    int          n_req_cycles;
    int          last_filter_change;
    int          reads_of           [int];
    int          miss_id;

    int          cyc;
    int          errors;
    int          n_replays;
    int          n_squash;
    int          n_pass;
    int          n_hop;

    // ========================================================================
    // Knobs, in percent per cycle
    // ========================================================================
    int p_alloc, p_done, p_commit, p_inv, p_inv_write, p_fill_spur, p_hop_rd, p_hop_late;
    int p_miss, p_retry, p_flush, p_sq_adv, p_sb_write, p_sb_drain, p_corrupt;
    int p_reord, p_unres, p_split, p_nocheck, p_filter_change;
    int p_achk_change, p_drn_writes, p_drn_near;
    bit fill_hold;
    bit rob_flush_on_squash;

    // ========================================================================
    // Helpers
    // ========================================================================
    function automatic int idx_of(int flat);
        return flat % LQD;
    endfunction

    function automatic logic [LPW-1:0] lq_ptr(int flat);
        return {flat >= LQD, LIW'(flat % LQD)};
    endfunction

    function automatic int lq_flat(logic [LPW-1:0] ptr);
        return ptr[LPW-1] ? int'(ptr[LIW-1:0]) + LQD : int'(ptr[LIW-1:0]);
    endfunction

    function automatic logic [SPW-1:0] sq_ptr(int flat);
        return {flat >= SQD, SIW'(flat % SQD)};
    endfunction

    function automatic int lq_count();
        return (tail_flat - head_flat + 2 * LQD) % (2 * LQD);
    endfunction

    function automatic int sq_count();
        return (sq_tail_flat - sq_head_flat + 2 * SQD) % (2 * SQD);
    endfunction

    // snoop bucket: the line's number within its 4 KiB page
    function automatic logic [BKW-1:0] bucket_of_line(logic [41:0] line);
        return BKW'(line % 64);
    endfunction

    function automatic bit chance(int pct);
        return ($urandom_range(99) < pct);
    endfunction

    function automatic logic [7:0] seen_byte(int addr);
        return sb_has[addr] ? sb_byte[addr] : mem[addr];
    endfunction

    function automatic logic [63:0] extend(logic [63:0] raw, logic [1:0] size, bit sgn);
        case (size)
            2'd0:    return sgn ? {{56{raw[7]}}, raw[7:0]} : {56'b0, raw[7:0]};
            2'd1:    return sgn ? {{48{raw[15]}}, raw[15:0]} : {48'b0, raw[15:0]};
            2'd2:    return sgn ? {{32{raw[31]}}, raw[31:0]} : {32'b0, raw[31:0]};
            default: return raw;
        endcase
    endfunction

    // Byte address of load byte k, and which line half holds it
    function automatic int byte_addr(int i, int k, output int half);
        int off = int'(e_pa[i][5:0]) + k;
        if (off < 64) begin
            half = 0;
            return int'(e_pa[i][12:0]) + k;
        end
        half = 1;
        return int'(e_pa_hi[i][6:0]) * 64 + off - 64;
    endfunction

    function automatic logic [63:0] current_raw(int i);
        logic [63:0] raw = '0;
        int h;
        for (int k = 0; k < (1 << e_size[i]); k++) raw[k*8+:8] = seen_byte(byte_addr(i, k, h));
        return raw;
    endfunction

    // Set of a granule address, an XOR fold, and its tag
    function automatic logic [GIW-1:0] gran_set(logic [44:0] g);
        logic [GIW-1:0] x = '0;
        for (int j = 0; j < 45; j++) x[j%GIW] ^= g[j];
        return x;
    endfunction

    function automatic logic [GTW-1:0] gran_tag(logic [44:0] g);
        return g[44:GIW];
    endfunction

    // Byte address of the n-th other granule of the same set above addr,
    // at the same offset, within the load lines
    function automatic int set_mate(int addr, int n);
        int grans = LOAD_LINES * 8;
        int found = 0;
        for (int k = 1; k < grans; k++) begin
            int h = (addr / 8 + k) % grans;
            if (gran_set(45'(h)) == gran_set(45'(addr / 8))) begin
                found++;
                if (found == n) return h * 8 + addr % 8;
            end
        end
        return -1;
    endfunction

    // Bytes of the load in its first and second granule
    function automatic logic [15:0] load_bytes(int i);
        return ((16'd1 << (1 << e_size[i])) - 16'd1) << e_pa[i][2:0];
    endfunction

    function automatic bit in_bound(logic [SW-1:0] n, logic [SPW-1:0] bound);
        logic [SW-1:0] gap = m_seq - n;
        return (gap >= 1) && (int'(gap) <= int'(bound));
    endfunction

    // A store numbered inside the load's bound wrote one of its granules, and
    // with bytes, one of the bytes the load reads. The way test takes the
    // granule's own tag, and the evicted number of its set counts whatever
    // granule and bytes it came from.
    function automatic bit model_hit(int i, bit bytes, bit evicted = 1'b1);
        bit hit = 1'b0;
        for (int k = 0; k < 2; k++) begin
            logic [   44:0] g;
            logic [GIW-1:0] x;
            logic [   15:0] all;
            logic [    7:0] mine;
            if (k == 1 && !e_gran1_en[i]) continue;
            g    = k ? e_gran1[i] : e_gran0[i];
            x    = gran_set(g);
            all  = load_bytes(i);
            mine = bytes ? all[k*8+:8] : 8'hFF;
            for (int w = 0; w < 2; w++) begin
                if (m_way_valid[x][w] && m_way_tag[x][w] == gran_tag(g) && |(m_way_bytes[x][w] & mine) &&
                    in_bound(m_way_num[x][w], e_bound[i]))
                    hit = 1'b1;
            end
            if (evicted && m_evict_valid[x] && in_bound(m_evict_num[x], e_bound[i])) hit = 1'b1;
        end
        return hit;
    endfunction

    // A store pass writes one granule with the current number
    task automatic table_write(logic [44:0] g, logic [7:0] bytes);
        logic [GIW-1:0] x = gran_set(g);
        int             w = -1;
        int             block = $clog2(SQD);
        int             gap_w = (SW - block < 4) ? SW - block : 4;
        bit             keep;
        for (int k = 0; k < 2; k++) if (m_way_valid[x][k] && m_way_tag[x][k] == gran_tag(g)) w = k;
        keep = (w >= 0);
        if (w < 0) begin
            if (!m_way_valid[x][0]) w = 0;
            else if (!m_way_valid[x][1]) w = 1;
            else w = !m_set_last[x];
            if (m_way_valid[x][w]) begin
                m_evict_valid[x] = 1'b1;
                m_evict_num[x]   = m_way_num[x][w];
                m_evictions++;
            end
        end

        // bytes two blocks behind the new number are dropped
        if (keep && gap_w >= 2) keep = (((m_seq >> block) - (m_way_num[x][w] >> block)) % (1 << gap_w)) < 2;
        m_way_bytes[x][w] = (keep ? m_way_bytes[x][w] : 8'h00) | bytes;
        m_way_valid[x][w] = 1'b1;
        m_way_tag[x][w]   = gran_tag(g);
        m_way_num[x][w]   = m_seq;
        m_set_last[x]     = w[0];
    endtask

    // Unresolved term after the address check. The strict model takes only
    // the wrap of the store number, because an epoch wrap after the select
    // does not reach the carried term, and takes the check as on for a load
    // that saw the enable change. A load compares bytes when it was first in
    // the window at its lookup, and whole granules otherwise, so the byte
    // form is the least and the granule form the most the design replays.
    function automatic bit model_unres(int i, bit check, bit wrapped, bit bytes);
        return e_unres[i] && (!check || wrapped || model_hit(i, bytes));
    endfunction

    // Replay need from the filter table, on the events seen since the load
    // executed. The design may replay more (stamps that wrapped, reads that
    // were sent again), never less.
    function automatic bit model_need_strict(int i);
        int id = e_id[i];
        bit reordered = e_reord[i] || (ev_older.exists(id) && ev_older[id]);
        bit snooped = ev_snoop.exists(id) && ev_snoop[id];
        bit filled = ev_fill.exists(id) && ev_fill[id];
        bit unres = model_unres(i, achk_en || achk_moved.exists(id), e_seq_wrapped[i], 1'b1);
        if (e_nocheck[i]) return 1'b0;
        case (filter)
            `NB_FILTER_ALL:      return 1'b1;
            `NB_FILTER_NO_REORD: return reordered || unres;
            `NB_FILTER_NUS_NRM:  return unres || (reordered && filled);
            default:             return unres || (reordered && snooped);
        endcase
    endfunction

    // Replay need from the stamps, as the read pointer sees it
    function automatic bit model_need(int i);
        bit rpl_changed = e_wrapped[i] || (e_rpl[i] != m_rpl);
        bit reordered = e_reord[i] || rpl_changed;
        bit snooped = e_wrapped[i] || (e_snoop0[i] != m_snoop[e_bucket0[i]]) ||
                      (e_split[i] && (e_snoop1[i] != m_snoop[e_bucket1[i]]));
        bit filled = e_wrapped[i] || (e_fill[i] != m_fill);
        bit unres = model_unres(i, achk_en, e_wrapped[i], 1'b0);
        case (filter)
            `NB_FILTER_ALL:      return 1'b1;
            `NB_FILTER_NO_REORD: return reordered || unres;
            `NB_FILTER_NUS_NRM:  return unres || (reordered && filled);
            default:             return unres || (reordered && snooped);
        endcase
    endfunction

    // ========================================================================
    // Window and detail at the read pointer
    // ========================================================================
    always_comb begin
        automatic int base = lq_flat(rpl_ptr);
        automatic int i0 = idx_of(base);
        for (int w = 0; w < 4; w++) begin
            automatic int i = idx_of(base + w);
            win_valid[w]         = e_valid[i];
            win_done[w]          = e_done[i];
            win_nocheck[w]       = e_nocheck[i];
            win_reord[w]         = e_reord[i];
            win_unres[w]         = e_unres[i];
            win_wrapped[w]       = e_wrapped[i];
            win_split[w]         = e_split[i];
            win_snoop0[w*EW+:EW] = e_snoop0[i];
            win_snoop1[w*EW+:EW] = e_snoop1[i];
            win_bucket0[w*BKW+:BKW] = e_bucket0[i];
            win_bucket1[w*BKW+:BKW] = e_bucket1[i];
            win_fill[w*EW+:EW]   = e_fill[i];
            win_rpl[w*EW+:EW]    = e_rpl[i];
            win_sq_pos[w*SPW+:SPW] = e_sq_pos[i];
            win_bound[w*SPW+:SPW]  = e_bound[i];
            win_gran0[w*GIW+:GIW]  = gran_set(e_gran0[i]);
            win_gran1[w*GIW+:GIW]  = gran_set(e_gran1[i]);
            win_gran1_en[w]        = e_gran1_en[i];
            win_tag0[w*GTW+:GTW]   = gran_tag(e_gran0[i]);
            win_tag1[w*GTW+:GTW]   = gran_tag(e_gran1[i]);
        end
        det_tag        = e_tag[i0];
        det_pa         = e_pa[i0];
        det_pa_hi      = e_pa_hi[i0];
        det_size       = e_size[i0];
        det_signed     = e_signed[i0];
        det_sq_pos     = e_sq_pos[i0];
        det_ssit       = e_ssit[i0];
        det_unres_ssit = e_unres_ssit[i0];
    end

    always_comb begin
        lq_head_ptr = lq_ptr(head_flat);
        lq_tail_ptr = lq_ptr(tail_flat);
        sq_head_ptr = sq_ptr(sq_head_flat);
        head_tag    = (lq_count() != 0) ? e_tag[idx_of(head_flat)] : next_tag;
    end

    // ========================================================================
    // Entry creation
    // ========================================================================
    task automatic stamp(int i);
        ev_snoop[e_id[i]] = 1'b0;
        ev_fill[e_id[i]]  = 1'b0;
        ev_older[e_id[i]] = 1'b0;
        e_snoop0[i]       = m_snoop[e_bucket0[i]];
        e_snoop1[i]       = m_snoop[e_bucket1[i]];
        e_fill[i]         = m_fill;
        e_rpl[i]          = m_rpl;
        e_wrapped[i]      = 1'b0;
        e_seq_wrapped[i]  = 1'b0;
        e_stamped[i]      = 1'b1;
    endtask

    task automatic set_done(int i, bit corrupt);
        logic [63:0] raw = current_raw(i);
        if (!e_stamped[i]) stamp(i);
        if (corrupt) raw[$urandom_range((8<<e_size[i])-1)] ^= 1'b1;
        e_value[i] = extend(raw, e_size[i], e_signed[i]);
        e_done[i]  = 1'b1;
    endtask

    task automatic alloc(int size, bit split, bit nocheck, bit reord, bit unres, int stores, output int i);
        int n = 1 << size;
        int line = $urandom_range(LOAD_LINES - 2);
        int off;
        i = idx_of(tail_flat);
        if (split && n > 1) off = 64 - $urandom_range(n - 1, 1);
        else off = $urandom_range(64 - n);
        e_valid[i]      = 1'b1;
        e_done[i]       = 1'b0;
        e_stamped[i]    = 1'b0;
        e_nocheck[i]    = nocheck;
        e_reord[i]      = reord;
        e_unres[i]      = unres;
        e_wrapped[i]    = 1'b0;
        e_seq_wrapped[i] = 1'b0;
        e_split[i]      = split && (n > 1);
        e_size[i]       = size[1:0];
        e_signed[i]     = $urandom_range(1);
        e_pa[i]         = 48'(line * 64 + off);
        e_pa_hi[i]      = 42'(line + 1);
        e_bucket0[i]    = bucket_of_line(42'(line));
        e_bucket1[i]    = e_split[i] ? bucket_of_line(42'(line + 1)) : BKW'($urandom);
        e_tag[i]        = next_tag + 8'($urandom_range(1));
        next_tag        = e_tag[i] + 8'd1;
        e_sq_pos[i]     = sq_ptr(sq_tail_flat);
        e_ssit[i]       = 11'($urandom);
        e_unres_ssit[i] = 11'($urandom);
        e_id[i]         = next_id;
        e_bound[i]      = unres ? SPW'($urandom_range(SQD, 1)) : '0;
        e_gran0[i]      = e_pa[i][47:3];
        e_gran1_en[i]   = e_split[i] || (int'(e_pa[i][2:0]) + n > 8);
        e_gran1[i]      = e_split[i] ? {e_pa_hi[i], 3'b000} : (e_gran1_en[i] ? e_gran0[i] + 45'd1 : 45'($urandom));
        next_id++;
        tail_flat = (tail_flat + 1) % (2 * LQD);
        for (int s = 0; s < stores && sq_count() < SQD; s++) sq_tail_flat = (sq_tail_flat + 1) % (2 * SQD);
    endtask

    // A store of 1 to 8 bytes, often near a load in the queue
    function automatic drn_t random_drain();
        drn_t d;
        int size = 1 << $urandom_range(3);
        int line = $urandom_range(LOAD_LINES - 2);
        int off = $urandom_range(63);
        logic [127:0] m;
        if (lq_count() != 0 && chance(p_drn_near)) begin
            int j = idx_of(head_flat + $urandom_range(lq_count() - 1));
            int a = int'(e_pa[j][12:0]) + $urandom_range(15) - 8;
            if (a < 0) a = 0;
            line = a / 64;
            off  = a % 64;
        end
        m         = ((128'd1 << size) - 128'd1) << off;
        d.writes  = chance(p_drn_writes);
        d.split   = (off + size > 64);
        d.line    = 42'(line);
        d.mask    = m[63:0];
        d.mask_hi = m[127:64];
        return d;
    endfunction

    // A directed store that writes the given bytes
    function automatic drn_t store_at(int addr, int size, bit writes = 1'b1);
        drn_t d;
        logic [127:0] m = ((128'd1 << size) - 128'd1) << (addr % 64);
        d.writes  = writes;
        d.split   = ((addr % 64) + size > 64);
        d.line    = 42'(addr / 64);
        d.mask    = m[63:0];
        d.mask_hi = m[127:64];
        return d;
    endfunction

    task automatic set_achk(bit value);
        if (achk_en !== value) begin
            achk_en          = value;
            last_achk_change = cyc;
            for (int i = 0; i < LQD; i++) if (e_valid[i]) achk_moved[e_id[i]] = 1'b1;
        end
    endtask

    // ========================================================================
    // Cycle engine
    // ========================================================================
    typedef struct {
        bit           valid;
        bit           mine;
        bit           hop;
        bit           uncached;
        int           id;
        int           half;
        logic [1:0]   code;
        logic [3:0]   mshr;
        logic [127:0] data;
        logic [63:0]  exp;
        bit           void_;
    } resp_t;

    resp_t         resp_pipe        [  4];
    logic  [127:0] sb_next_data;
    logic  [ 15:0] sb_next_mask;
    bit            sb_next_valid;
    bit            val_next_valid;
    logic  [ 63:0] val_next_data;

    int            fill_due_cyc     [  $];
    logic  [  3:0] fill_due_mshr    [  $];

    // previous-cycle view for the pass check
    int            prev_chk_flat;
    bit            prev_flush;
    bit            prev_wait;
    bit            prev_squash;
    int            prev_ids         [  4];
    bit            prev_need        [  4];
    bit            prev_ok          [  4];
    bit            prev_nocheck     [  4];
    bit            prev_split       [  4];
    bit    [  1:0] prev_got         [  4];
    int            prev_arrival     [  4];
    bit            prev_unres       [  4];
    int            prev_pos         [  4];
    bit            unres_sel        [int];
    bit            unres_wide       [int];
    bit            taken_ids        [int];
    int            pass_cyc         [int];
    bit            prev_taken;
    bit            prev_stamped     [LQD];
    int            prev_stamped_id  [LQD];
    int            last_req_cyc;
    int            last_req_id;
    int            n_taken;
    logic  [ 63:0] prev_prem        [  4];
    logic  [ 63:0] prev_val         [  4];

    // squash handling by the ROB model
    bit            tb_wait;
    logic  [  7:0] wait_tag;
    int            sq_flush_at;
    logic  [  7:0] sq_flush_tag;
    bit            sq_flush_pending;
    bit            alloc_block;

    // directed injection for the next cycle
    bit            inj_flush;
    logic  [  7:0] inj_flush_tag;

    // The carried unresolved term lies between the byte and granule forms
    function automatic bit sel_matches(int id, logic value);
        if (!unres_sel.exists(id)) return 1'b0;
        return (value === unres_sel[id]) || (value === unres_wide[id]);
    endfunction

    // Stop at the error limit, because a fault that breaks a check in every
    // cycle would otherwise run on to the wall-clock limit
    task automatic fail(string msg);
        errors++;
        $error("cycle %0d: %s", cyc, msg);
        if (errors >= ERROR_LIMIT) $fatal(1, "FAIL tb_replay: stopped at %0d errors", errors);
    endtask

    function automatic logic [127:0] l1d_window(logic [47:0] addr);
        logic [127:0] d;
        int base = int'(addr[12:0]) & ~7;
        for (int b = 0; b < 16; b++) begin
            if ((int'(addr[5:3]) * 8 + b) < 64) d[b*8+:8] = mem[base+b];
            else d[b*8+:8] = 8'($urandom);
        end
        return d;
    endfunction

    // ------------------------------------------------------------------------
    // Sample and check the cycle that just ended
    // ------------------------------------------------------------------------
    bit samp_mine_req;
    bit samp_taken;
    bit samp_fill;
    bit samp_val_rd_en;
    int samp_val_rd_idx;

    task automatic check_cycle();
        int chk_flat = lq_flat(chk_ptr);
        int ci = idx_of(chk_flat);
        int rd_flat = lq_flat(rpl_ptr);
        bit mine_req = m_rp_req_valid && !hop_rd_valid;
        int depth_chk = (chk_flat - head_flat + 2 * LQD) % (2 * LQD);
        int depth_rd = (rd_flat - head_flat + 2 * LQD) % (2 * LQD);
        bit wrap_exp[NBK];
        bit fill_wrap_exp;
        bit rpl_wrap_exp;
        int inv_bucket;
        int ready_exp;

        samp_mine_req   = mine_req;
        samp_taken      = dut.rpl_taken;
        samp_val_rd_en  = val_rd_en;
        samp_val_rd_idx = int'(val_rd_idx);
        sqh_hist[2]     = sqh_hist[1];
        sqh_hist[1]     = sqh_hist[0];
        sqh_hist[0]     = sq_head_flat;

        // Unresolved term of a load taken by the select stage in this cycle,
        // from the model, as the compare stage will carry it
        if (dut.rq_free && dut.r0_load) begin
            int si = idx_of(rd_flat);
            unres_sel[e_id[si]]  = model_unres(si, achk_en, e_wrapped[si], 1'b1);
            unres_wide[e_id[si]] = model_unres(si, achk_en, e_wrapped[si], 1'b0);
        end

        // store numbers, wrap and granule table
        if (seq_wrap !== (drain && (m_seq == {SW{1'b1}}))) fail("sequence wrap pulse");
        if (dut.u_store_window.seq_reg !== m_seq) fail("store sequence number");
        for (int x = 0; x < GN; x++) begin
            for (int w = 0; w < 2; w++) begin
                int at = 2 * x + w;
                if (dut.u_store_window.way_valid_reg[at] !== m_way_valid[x][w])
                    fail($sformatf("table valid set %0d way %0d", x, w));
                else if (m_way_valid[x][w] && dut.u_store_window.way_tag_reg[at] !== m_way_tag[x][w])
                    fail($sformatf("table tag set %0d way %0d", x, w));
                else if (m_way_valid[x][w] && dut.u_store_window.way_num_reg[at] !== m_way_num[x][w])
                    fail($sformatf("table number set %0d way %0d", x, w));
                else if (m_way_valid[x][w] && dut.u_store_window.way_bytes_reg[at] !== m_way_bytes[x][w])
                    fail($sformatf("table bytes set %0d way %0d", x, w));
            end
            // the last-written bit decides only while both ways are valid
            if (m_way_valid[x][0] && m_way_valid[x][1] && dut.u_store_window.set_last_reg[x] !== m_set_last[x])
                fail($sformatf("table last way of set %0d", x));
            if (dut.u_store_window.evict_valid_reg[x] !== m_evict_valid[x])
                fail($sformatf("evicted valid of set %0d", x));
            else if (m_evict_valid[x] && dut.u_store_window.evict_num_reg[x] !== m_evict_num[x])
                fail($sformatf("evicted number of set %0d", x));
        end

        // Lookup of the first window entry. The window is captured two cycles
        // ahead of its result, so the entry compares its own bytes only when
        // the read pointer has not moved since then, and whole granules when
        // it was further back in the window.
        if (dut.u_store_window.chk_valid[0] && depth_rd < lq_count()) begin
            int wi = idx_of(rd_flat);
            bit first = (rd_hist[1] == rd_flat);
            if (e_valid[wi] && dut.u_store_window.chk_hit[0] !== model_hit(wi, first))
                fail($sformatf("address check hit %0d of load %0d, expected %0d with %0s", dut.u_store_window.chk_hit[0],
                               e_id[wi], model_hit(wi, first), first ? "bytes" : "granules"));
            if (e_valid[wi] && model_hit(wi, first) && !model_hit(wi, first, 1'b0)) n_evict_hits++;
        end
        rd_hist[1] = rd_hist[0];
        rd_hist[0] = rd_flat;

        // replay cause counters of the load at compare
        if (cnt_replay) begin
            int rid = e_id[ci];
            if (!unres_sel.exists(rid)) fail("replay counted for a load never read");
            else begin
                if (!sel_matches(rid, cnt_replay_unres)) fail("replay cause unresolved");
                if (cnt_replay_epoch !== (!cnt_replay_unres && filter != `NB_FILTER_ALL)) fail("replay cause epoch");
            end
        end else if (cnt_replay_unres || cnt_replay_epoch) begin
            fail("replay cause without a replay");
        end

        // epochs and wrap pulses
        inv_bucket = bucket_of_line(s_ev_inv_line);
        for (int b = 0; b < NBK; b++) begin
            if (snoop_epochs[b*EW+:EW] !== m_snoop[b]) fail($sformatf("snoop epoch %0d", b));
            wrap_exp[b] = s_ev_inv_valid && (inv_bucket == b) && (m_snoop[b] == {EW{1'b1}});
            if (snoop_wrap[b] !== wrap_exp[b]) fail($sformatf("snoop wrap %0d", b));
        end
        // an uncached read answered hit counts as a fill
        begin
            resp_t r = resp_pipe[cyc%4];
            samp_fill = s_ev_fill_valid || (r.valid && r.hop && r.uncached && r.code == `NB_RESP_HIT);
        end
        fill_wrap_exp = samp_fill && (m_fill == {EW{1'b1}});
        rpl_wrap_exp  = samp_taken && (m_rpl == {EW{1'b1}});
        if (fill_epoch !== m_fill) fail("fill epoch");
        if (rpl_epoch !== m_rpl) fail("replay epoch");
        if (fill_wrap !== fill_wrap_exp) fail("fill wrap");
        if (rpl_wrap !== rpl_wrap_exp) fail("replay wrap");
        if (any_wrap !== ((|snoop_wrap) || fill_wrap_exp || rpl_wrap_exp)) fail("any wrap");

        // pointers inside the queue, and the commit-ready count
        if (depth_chk > depth_rd || depth_rd > lq_count()) fail("pointers out of order");
        ready_exp = (depth_chk > int'(commit_n)) ? depth_chk - int'(commit_n) : 0;
        if (ready_exp > 4) ready_exp = 4;
        if (int'(ready_n) != ready_exp) fail($sformatf("ready count %0d, expected %0d", ready_n, ready_exp));

        // replay port
        if (hop_rd_valid) begin
            if (hop_rd_ready !== 1'b1) fail("hop read not ready");
            if (!m_rp_req_valid || m_rp_req_addr !== hop_rd_addr || m_rp_req_kind !== hop_rd_kind ||
                m_rp_req_mshr_valid !== hop_rd_mshr_valid ||
                (hop_rd_mshr_valid && m_rp_req_mshr !== hop_rd_mshr))
                fail("head-op request not on the port");
            if (sbr_valid) fail("merge search with a head-op request");
        end
        if (sbr_valid !== mine_req) fail("merge search without own request");
        if (mine_req) begin
            int ri = int'(dut.rq_idx_reg);
            int id = e_id[ri];
            int rdepth = (ri - idx_of(head_flat) + LQD) % LQD;
            bit hi;
            n_req_cycles++;
            if (m_rp_req_kind !== `NB_RKIND_REPLAY || m_rp_req_mshr_valid) fail("replay request kind");
            if (!e_valid[ri] || !e_done[ri] || e_nocheck[ri] || rdepth >= lq_count())
                fail("replay of an entry not ready");
            if (rdepth < depth_chk) fail("replay of a load already checked");
            for (int k = 0; k < rdepth; k++)
            if (!e_done[idx_of(head_flat+k)]) fail("replay read past an entry not executed");
            if (sq_head_flat != lq_sq_flat(e_sq_pos[ri])) fail("replay before older stores left");
            if (tb_wait) fail("replay while waiting for the squash flush");
            // a split load's second read follows its first; a filter write
            // may have changed the decision since the read was chosen
            // an older read still in flight when this load was selected
            // counts as taken at the select
            // with the check on, a flagged load is selected only after the
            // SQ head reached its position in the cycle before
            if (e_unres[ri] && !e_nocheck[ri] && prev_achk && !achk_moved.exists(
                    id
                ) && sqh_hist[2] != lq_sq_flat(
                    e_sq_pos[ri]
                ))
                fail($sformatf("flagged load %0d read before its address check", id));
            if (!replayed.exists(
                    id
                ) && !model_need(
                    ri
                ) && cyc - last_filter_change > 2 && cyc - last_achk_change > 2 &&
                    !(last_req_id != id && cyc - last_req_cyc <= 6))
                fail("replay of a load that needs none");
            last_req_cyc = cyc;
            last_req_id  = id;
            hi = e_split[ri] && (m_rp_req_addr == {e_pa_hi[ri], 6'b0});
            if (!hi && m_rp_req_addr !== e_pa[ri]) fail("replay address");
            if (sbr_line !== m_rp_req_addr[47:6] || sbr_dw !== m_rp_req_addr[5:3]) fail("merge search line");
            if (!replayed.exists(id)) n_replays++;
            reads_of[id] = reads_of.exists(id) ? reads_of[id] + 1 : 1;
            replayed[id] = 1'b1;

            // Reads of younger loads sent earlier are now out of order
            for (int k = rdepth + 1; k < lq_count(); k++) begin
                int j = idx_of(head_flat + k);
                if (e_valid[j] && got_half.exists(e_id[j])) got_half.delete(e_id[j]);
            end
            for (int s = 0; s < 4; s++) begin
                if (resp_pipe[s].valid && resp_pipe[s].mine) begin
                    for (int k = rdepth + 1; k < lq_count(); k++)
                    if (e_id[idx_of(head_flat+k)] == resp_pipe[s].id) resp_pipe[s].void_ = 1'b1;
                end
            end

            begin
                resp_t r;
                logic [63:0] raw = '0;
                int h;
                r.valid = 1'b1;
                r.mine  = 1'b1;
                r.hop   = 1'b0;
                r.uncached = 1'b0;
                r.void_ = 1'b0;
                r.id    = id;
                r.half  = hi;
                r.mshr  = 4'($urandom);
                if (id == miss_id) begin
                    r.code  = `NB_RESP_MISS;
                    miss_id = -1;
                end else if (chance(p_miss)) r.code = `NB_RESP_MISS;
                else if (chance(p_retry)) r.code = `NB_RESP_RETRY;
                else r.code = `NB_RESP_HIT;
                r.data = l1d_window(m_rp_req_addr);
                for (int k = 0; k < (1 << e_size[ri]); k++) begin
                    int a = byte_addr(ri, k, h);
                    if (h == int'(hi)) raw[k*8+:8] = seen_byte(a);
                end
                r.exp                = raw;
                resp_pipe[(cyc+2)%4] = r;
            end
            // store buffer bytes as seen in the request cycle
            sb_next_valid = 1'b1;
            for (int b = 0; b < 16; b++) begin
                int a = int'(m_rp_req_addr[12:0]) & ~7;
                if ((int'(m_rp_req_addr[5:3]) * 8 + b) < 64) begin
                    sb_next_mask[b]      = sb_has[a+b];
                    sb_next_data[b*8+:8] = sb_has[a+b] ? sb_byte[a+b] : 8'($urandom);
                end else begin
                    sb_next_mask[b]      = $urandom_range(1);
                    sb_next_data[b*8+:8] = 8'($urandom);
                end
            end
        end else begin
            sb_next_valid = 1'b0;
        end
        if (hop_rd_valid && m_rp_req_valid) begin
            resp_t r;
            r.valid              = 1'b1;
            r.mine               = 1'b0;
            r.hop                = 1'b1;
            r.uncached           = (hop_rd_kind == `NB_RKIND_UNCACHED);
            r.void_              = 1'b0;
            r.id                 = -1;
            r.half               = 0;
            r.code               = 2'($urandom_range(2));
            r.mshr               = 4'($urandom);
            r.data               = {$urandom, $urandom, $urandom, $urandom};
            r.exp                = '0;
            resp_pipe[(cyc+2)%4] = r;
            n_hop++;
        end

        // responses of this cycle
        begin
            resp_t r = resp_pipe[cyc%4];
            if (r.valid && r.hop) begin
                if (hop_resp_valid !== 1'b1 || hop_resp_code !== r.code || hop_resp_mshr !== r.mshr ||
                    hop_resp_data !== r.data)
                    fail("head-op response");
            end else if (hop_resp_valid) begin
                fail("head-op response without request");
            end
            if (r.valid && r.mine && r.code == `NB_RESP_HIT && !r.void_ && !removed.exists(r.id)) begin
                bit [1:0] g = got_half.exists(r.id) ? got_half[r.id] : 2'b00;
                logic [63:0] raw = exp_raw.exists(r.id) ? exp_raw[r.id] : '0;
                int i = -1;
                int h;
                for (int k = 0; k < LQD; k++) if (e_valid[k] && e_id[k] == r.id) i = k;
                if (i >= 0) begin
                    for (int k = 0; k < (1 << e_size[i]); k++) begin
                        void'(byte_addr(i, k, h));
                        if (h == r.half) raw[k*8+:8] = r.exp[k*8+:8];
                    end
                end
                exp_raw[r.id]  = raw;
                g[r.half]      = 1'b1;
                got_half[r.id] = g;
                arrival[r.id]  = cyc;
            end
            if (r.valid && r.mine && r.code == `NB_RESP_MISS) begin
                fill_due_cyc.push_back(cyc + 1 + $urandom_range(6));
                fill_due_mshr.push_back(r.mshr);
            end
        end

        // late result and squash
        hop_late_at[cyc] = hop_late_valid;
        if (m_squash_valid) begin
            int id = e_id[ci];
            logic [63:0] exp_val;
            bit complete;
            int blocked = 0;
            n_squash++;
            if (hop_late_valid) fail("squash while the late port is taken");
            if (!m_late_valid || m_late_tag !== m_squash_tag) fail("squash without late result");
            if (!e_valid[ci] || e_tag[ci] !== m_squash_tag || depth_chk >= lq_count())
                fail("squash tag is not the checked entry");
            complete = got_half.exists(id) && got_half[id][0] && (!e_split[ci] || got_half[id][1]);
            if (!complete) fail("squash before replay data");
            exp_val = extend(exp_raw[id], e_size[ci], e_signed[ci]);
            if (exp_val == e_value[ci]) fail("squash on a matching value");
            if (m_late_data !== exp_val) fail($sformatf("late data %h, expected %h", m_late_data, exp_val));
            for (int c = arrival[id] + 1; c < cyc; c++) if (hop_late_at[c]) blocked++;
            if (cyc - arrival[id] > 2 + blocked) fail("squash later than two cycles after the data");
            if (!sel_matches(id, train_valid)) fail("training pulse");
            if (train_valid && (train_load_ssit !== e_ssit[ci] || train_store_ssit !== e_unres_ssit[ci]))
                fail("training indexes");
            if ((cnt_squash_unres + cnt_squash_epoch + cnt_squash_both + cnt_squash_other) != 1)
                fail("squash cause count");
            if ((cnt_squash_unres || cnt_squash_both) !== train_valid) fail("squash cause unresolved");
            squash_cyc[id] = cyc;
            if (rob_flush_on_squash) begin
                sq_flush_pending = 1'b1;
                sq_flush_at      = cyc + 1 + $urandom_range(3);
                sq_flush_tag     = e_tag[ci] + 8'd1;
                alloc_block      = 1'b1;
            end
        end else begin
            if (train_valid) fail("training without squash");
            if (cnt_squash_unres || cnt_squash_epoch || cnt_squash_both || cnt_squash_other)
                fail("squash count without squash");
            if (m_late_valid !== hop_late_valid) fail("late result without squash");
            if (hop_late_valid && (m_late_tag !== hop_late_tag || m_late_data !== hop_late_data))
                fail("head-op late result");
        end

        // The replay epoch counts exactly the reads taken at compare. A read
        // is taken only from the checked load with its data, and must be
        // taken when that load passes needing it.
        begin
            int adv = (chk_flat - prev_chk_flat + 2 * LQD) % (2 * LQD);
            bit complete0 = prev_got[0][0] && (!prev_split[0] || prev_got[0][1]);
            bit must_take = (adv >= 1) && (adv <= 4) && prev_ok[0] && !prev_nocheck[0] && prev_need[0] &&
                            complete0 && !removed.exists(
                prev_ids[0]
            ) && !(squash_cyc.exists(
                prev_ids[0]
            ) && squash_cyc[prev_ids[0]] != cyc - 1);
            if (prev_taken && !(prev_ok[0] && !prev_nocheck[0] && complete0))
                fail("replay epoch counted a read without replay data");
            if (prev_taken && adv > 1 && adv <= 4) fail("replay epoch counted with a multi-load pass");
            if (must_take && !prev_taken && !squash_cyc.exists(prev_ids[0]))
                fail($sformatf("load %0d passed on its replay without counting it", prev_ids[0]));
            // the taken read is performed after every load executed before
            // the compare, which now counts as reordered
            if (prev_taken) begin
                n_taken++;
                taken_ids[prev_ids[0]] = 1'b1;
                for (int i = 0; i < LQD; i++) begin
                    if (prev_stamped[i] && e_valid[i] && e_id[i] == prev_stamped_id[i] &&
                        prev_stamped_id[i] != prev_ids[0])
                        ev_older[e_id[i]] = 1'b1;
                end
            end
        end

        // passes decided in the previous cycle
        begin
            int adv = (chk_flat - prev_chk_flat + 2 * LQD) % (2 * LQD);
            int saved_exp = 0;
            bit saved_known = 1'b1;
            if (adv > 4) begin
                if (!prev_flush) fail("check pointer moved back without a flush");
                saved_known = 1'b0;
            end else begin
                if (prev_wait && adv != 0 && !prev_flush) fail("pass while waiting for the squash flush");
                if (prev_squash && adv > 1) fail("younger entry passed with the squash");
                for (int w = 0; w < adv; w++) begin
                    int id = prev_ids[w];
                    n_pass++;
                    if (!prev_ok[w]) fail("passed an entry that was not done");
                    if (!prev_nocheck[w] && !removed.exists(id)) begin
                        bit complete = prev_got[w][0] && (!prev_split[w] || prev_got[w][1]);
                        if (prev_need[w] && !complete) fail($sformatf("load %0d passed without an ordered replay", id));
                        if (prev_need[w] && complete && prev_val[w] != prev_prem[w] && !(squash_cyc.exists(
                                id
                            ) && squash_cyc[id] == cyc - 1))
                            fail($sformatf("load %0d passed on a mismatch", id));
                        if (complete && prev_arrival[w] > cyc - 1) fail("passed before replay data");
                        if (squash_cyc.exists(id) && squash_cyc[id] != cyc - 1)
                            fail("squashed load passed other than the cycle after the squash");
                    end
                    // the check decides a flagged load a cycle after the SQ
                    // head reached it, and counts it when no replay was needed
                    if (!prev_nocheck[w] && prev_unres[w]) begin
                        if (achk_moved.exists(id)) saved_known = 1'b0;
                        else if (prev_achk && !removed.exists(id) && sqh_hist[2] != prev_pos[w])
                            fail($sformatf("flagged load %0d passed before its address check", id));
                        if (prev_ok[w] && !taken_ids.exists(id)) saved_exp++;
                    end
                    passed[id] = 1'b1;
                    pass_cyc[id] = cyc;
                end
            end
            // a flush in the decision cycle may remove loads counted there
            if (prev_flush) saved_known = 1'b0;
            if (saved_known && int'(prev_saved) != saved_exp)
                fail($sformatf("check saved count %0d, expected %0d", prev_saved, saved_exp));
            n_saved += saved_exp;
        end

        // snapshot for the next pass check
        prev_chk_flat = chk_flat;
        prev_achk     = achk_en;
        prev_saved    = int'(cnt_check_saved);
        prev_taken    = samp_taken;
        for (int i = 0; i < LQD; i++) begin
            int depth_i = (i - idx_of(chk_flat) + LQD) % LQD;
            prev_stamped[i]    = e_valid[i] && e_stamped[i] && (depth_chk + depth_i) < lq_count() && depth_i > 0;
            prev_stamped_id[i] = e_id[i];
        end
        prev_flush    = flush_valid;
        prev_wait     = tb_wait;
        prev_squash   = m_squash_valid;
        for (int w = 0; w < 4; w++) begin
            int i = idx_of(chk_flat + w);
            int id = e_id[i];
            bit in_queue = (depth_chk + w) < lq_count();
            prev_ids[w]     = id;
            prev_ok[w]      = in_queue && e_valid[i] && e_done[i];
            prev_nocheck[w] = e_nocheck[i];
            prev_need[w]    = model_need_strict(i);
            prev_split[w]   = e_split[i];
            prev_got[w]     = got_half.exists(id) ? got_half[id] : 2'b00;
            prev_arrival[w] = arrival.exists(id) ? arrival[id] : 0;
            prev_prem[w]    = e_value[i];
            prev_val[w]     = exp_raw.exists(id) ? extend(exp_raw[id], e_size[i], e_signed[i]) : '0;
            prev_unres[w]   = e_unres[i];
            prev_pos[w]     = lq_sq_flat(e_sq_pos[i]);
        end

        // the squash flush wait ends with a flush of every younger entry
        if (tb_wait && flush_valid && (8'(flush_tag - head_tag) <= 8'(wait_tag - head_tag))) tb_wait = 1'b0;
        if (m_squash_valid && !flush_valid) begin
            tb_wait  = (lq_count() > depth_chk + 1);
            wait_tag = m_squash_tag + 8'd1;
        end
    endtask

    function automatic int lq_sq_flat(logic [SPW-1:0] ptr);
        return ptr[SPW-1] ? int'(ptr[SIW-1:0]) + SQD : int'(ptr[SIW-1:0]);
    endfunction

    // ------------------------------------------------------------------------
    // Apply the cycle's state changes and drive the next cycle
    // ------------------------------------------------------------------------
    task automatic advance();
        bit mine_req = samp_mine_req;
        bit wrapped_now = 1'b0;
        logic [BKW-1:0] inv_b = bucket_of_line(s_ev_inv_line);

        // epochs
        if (s_ev_inv_valid) begin
            if (m_snoop[inv_b] == {EW{1'b1}}) wrapped_now = 1'b1;
            m_snoop[inv_b] = m_snoop[inv_b] + 1'b1;
        end
        if (samp_fill) begin
            if (m_fill == {EW{1'b1}}) wrapped_now = 1'b1;
            m_fill = m_fill + 1'b1;
        end
        if (samp_taken) begin
            if (m_rpl == {EW{1'b1}}) wrapped_now = 1'b1;
            m_rpl = m_rpl + 1'b1;
        end

        // a store pass writes its granules with the current number, and the
        // last pass of an entry takes the next number; a wrap clears the table
        if (drn_fire && drn_writes) begin
            for (int g = 0; g < 8; g++) if (|drn_mask[g*8+:8]) table_write({drn_line, 3'(g)}, drn_mask[g*8+:8]);
        end
        if (drain) begin
            if (m_seq == {SW{1'b1}}) begin
                wrapped_now = 1'b1;
                for (int i = 0; i < LQD; i++) if (e_valid[i] && e_stamped[i]) e_seq_wrapped[i] = 1'b1;
                m_wraps++;
                for (int x = 0; x < GN; x++) begin
                    m_way_valid[x]   = '{0, 0};
                    m_evict_valid[x] = 1'b0;
                end
            end
            m_seq        = m_seq + 1'b1;
            sq_head_flat = (sq_head_flat + 1) % (2 * SQD);
        end
        if (wrapped_now) for (int i = 0; i < LQD; i++) if (e_valid[i] && e_stamped[i]) e_wrapped[i] = 1'b1;

        // events seen by executed loads
        for (int i = 0; i < LQD; i++) begin
            if (e_valid[i] && e_stamped[i]) begin
                if (s_ev_inv_valid && (inv_b == e_bucket0[i] || (e_split[i] && inv_b == e_bucket1[i])))
                    ev_snoop[e_id[i]] = 1'b1;
                if (s_ev_fill_valid) ev_fill[e_id[i]] = 1'b1;
            end
        end

        // premature value and merge data for the next cycle
        val_next_valid = samp_val_rd_en;
        val_next_data  = e_value[samp_val_rd_idx];

        // flush
        if (flush_valid) begin
            int keep = 0;
            int cnt = lq_count();
            bit stop = 1'b0;
            logic [7:0] fage = flush_tag - head_tag;
            for (int k = 0; k < cnt; k++) begin
                int i = idx_of(head_flat + k);
                logic [7:0] eage = e_tag[i] - head_tag;
                if (stop || eage >= fage) begin
                    stop             = 1'b1;
                    removed[e_id[i]] = 1'b1;
                    e_valid[i]       = 1'b0;
                end else begin
                    keep++;
                end
            end
            tail_flat = (head_flat + keep) % (2 * LQD);
            next_tag  = flush_tag;
            if (keep > 0) sq_tail_flat = lq_sq_flat(e_sq_pos[idx_of(head_flat+keep-1)]) + $urandom_range(1);
            else sq_tail_flat = sq_head_flat;
            sq_tail_flat = sq_tail_flat % (2 * SQD);
            if (((sq_tail_flat - sq_head_flat + 2 * SQD) % (2 * SQD)) > SQD)
                sq_tail_flat = (sq_tail_flat + 2 * SQD - 1) % (2 * SQD);
        end

        cyc++;
    endtask

    // ------------------------------------------------------------------------
    // Random activity of the next cycle
    // ------------------------------------------------------------------------
    task automatic drive();
        int chk_flat = lq_flat(chk_ptr);
        int depth_chk = (chk_flat - head_flat + 2 * LQD) % (2 * LQD);
        bit flushed_last = flush_valid;

        // L1D response
        begin
            resp_t r = resp_pipe[cyc%4];
            m_rp_resp_valid            = r.valid;
            m_rp_resp_code             = r.code;
            m_rp_resp_mshr             = r.mshr;
            m_rp_resp_data             = r.data;
            resp_pipe[(cyc+3)%4].valid = 1'b0;
        end
        sbr_data    = sb_next_valid ? sb_next_data : 128'($urandom);
        sbr_mask    = sb_next_valid ? sb_next_mask : 16'($urandom);
        val_rd_data = val_next_valid ? val_next_data : 64'($urandom);

        // commits before the check pointer, never in a flush cycle, and none
        // between a squash and its flush so that the flush tag stays younger
        // than the head tag
        if (!flushed_last && !sq_flush_pending) begin
            int n = 0;
            while (n < depth_chk && n < 2 && chance(
                p_commit
            )) begin
                e_valid[idx_of(head_flat)] = 1'b0;
                head_flat                  = (head_flat + 1) % (2 * LQD);
                n++;
            end
        end

        // Older stores leave the store queue, one pass a cycle. The head
        // moves in the cycle after the last pass of an entry.
        drain      = 1'b0;
        drn_fire   = 1'b0;
        drn_writes = 1'b0;
        drn_line   = {$urandom, $urandom};
        drn_mask   = {$urandom, $urandom};
        if (drn_second_due) begin
            drn_second_due = 1'b0;
            drn_fire       = 1'b1;
            drain          = 1'b1;
            drn_writes     = drn_second.writes;
            drn_line       = drn_second.line + 42'd1;
            drn_mask       = drn_second.mask_hi;
        end else if (chance(p_sq_adv)) begin
            int limit = (lq_count() != 0) ? lq_sq_flat(e_sq_pos[idx_of(head_flat)]) : sq_tail_flat;
            if (sq_head_flat != limit && sq_count() != 0) begin
                drn_t d = (drn_queue.size() != 0) ? drn_queue.pop_front() : random_drain();
                drn_fire   = 1'b1;
                drn_writes = d.writes;
                drn_line   = d.line;
                drn_mask   = d.mask;
                if (d.split) begin
                    drn_second     = d;
                    drn_second_due = 1'b1;
                end else begin
                    drain = 1'b1;
                end
                if (chance(p_sb_write)) begin
                    int a = $urandom_range(LOAD_LINES * 64 - 8);
                    for (int b = 0; b < $urandom_range(8, 1); b++) begin
                        sb_has[a+b]  = 1'b1;
                        sb_byte[a+b] = 8'($urandom);
                    end
                end
            end
        end
        if (chance(p_sb_drain)) begin
            int line = $urandom_range(LOAD_LINES - 1);
            for (int b = 0; b < 64; b++) begin
                if (sb_has[line*64+b]) mem[line*64+b] = sb_byte[line*64+b];
                sb_has[line*64+b] = 1'b0;
            end
        end

        // loads execute
        for (int k = depth_chk; k < lq_count(); k++) begin
            int i = idx_of(head_flat + k);
            if (e_valid[i] && !e_done[i] && chance(p_done)) set_done(i, chance(p_corrupt));
        end

        // allocation, not in the cycle after a flush
        if (!flushed_last && !alloc_block && lq_count() < LQD && chance(p_alloc)) begin
            int i;
            alloc($urandom_range(3), chance(p_split), chance(p_nocheck), chance(p_reord), chance(p_unres),
                  $urandom_range(2), i);
        end

        // events
        s_ev_inv_valid = chance(p_inv);
        s_ev_inv_line  = {$urandom, $urandom};
        if (s_ev_inv_valid && chance(p_inv_write)) begin
            int line = int'(s_ev_inv_line[5:0]);
            for (int b = 0; b < 8; b++) mem[line*64+$urandom_range(63)] = 8'($urandom);
        end
        s_ev_fill_valid = 1'b0;
        s_ev_fill_mshr  = 4'($urandom);
        if (!fill_hold && fill_due_cyc.size() != 0 && fill_due_cyc[0] <= cyc) begin
            s_ev_fill_valid = 1'b1;
            s_ev_fill_mshr  = fill_due_mshr[0];
            void'(fill_due_cyc.pop_front());
            void'(fill_due_mshr.pop_front());
        end else if (chance(p_fill_spur)) begin
            s_ev_fill_valid = 1'b1;
        end

        // head-op traffic
        hop_rd_valid      = chance(p_hop_rd) && hop_rd_ready;
        hop_rd_addr       = 48'(4096 + $urandom_range(4095));
        hop_rd_kind       = 2'($urandom_range(2));
        hop_rd_mshr_valid = $urandom_range(1);
        hop_rd_mshr       = 4'($urandom);
        hop_late_valid    = chance(p_hop_late);
        hop_late_tag      = 8'($urandom);
        hop_late_data     = {$urandom, $urandom};

        // flushes: the squash flush of the ROB model, or a random one
        flush_valid       = 1'b0;
        flush_tag         = 8'($urandom);
        if (sq_flush_pending && cyc >= sq_flush_at) begin
            sq_flush_pending = 1'b0;
            alloc_block      = 1'b0;
            if (lq_count() != 0 && (flush_tag_age(sq_flush_tag) < flush_tag_age(next_tag))) begin
                flush_valid = 1'b1;
                flush_tag   = sq_flush_tag;
            end else begin
                tb_wait = 1'b0;
            end
        end else if (!sq_flush_pending && !tb_wait && lq_count() > 1 && chance(p_flush)) begin
            int j = $urandom_range(lq_count(), 1);
            // often aim at the load under check, to hit replays in flight
            if (depth_chk > 0 && depth_chk < lq_count() && chance(50)) j = depth_chk;
            flush_valid = 1'b1;
            flush_tag   = (j == lq_count()) ? next_tag : e_tag[idx_of(head_flat+j)];
        end
        if (inj_flush) begin
            flush_valid = 1'b1;
            flush_tag   = inj_flush_tag;
            inj_flush   = 1'b0;
        end

        commit_n = 3'($urandom_range(4));
        if (chance(p_achk_change)) set_achk(!achk_en);
        if (chance(p_filter_change)) begin
            filter             = 2'($urandom);
            last_filter_change = cyc;
        end
    endtask

    function automatic logic [7:0] flush_tag_age(logic [7:0] t);
        return t - head_tag;
    endfunction

    bit engine_on;

    initial begin
        forever begin
            @(posedge clk);
            if (engine_on) begin
                check_cycle();
                #1;
                advance();
                drive();
            end
        end
    end

    // ========================================================================
    // Test control
    // ========================================================================
    task automatic quiet();
        p_alloc             = 0;
        p_done              = 0;
        p_commit            = 60;
        p_inv               = 0;
        p_inv_write         = 0;
        p_fill_spur         = 0;
        p_hop_rd            = 0;
        p_hop_late          = 0;
        p_miss              = 0;
        p_retry             = 0;
        p_flush             = 0;
        p_sq_adv            = 100;
        p_sb_write          = 0;
        p_sb_drain          = 0;
        p_corrupt           = 0;
        p_reord             = 0;
        p_unres             = 0;
        p_split             = 0;
        p_nocheck           = 0;
        p_filter_change     = 0;
        p_achk_change       = 0;
        p_drn_writes        = 0;
        p_drn_near          = 0;
        fill_hold           = 0;
        rob_flush_on_squash = 1;
    endtask

    task automatic step(int n = 1);
        repeat (n) begin
            @(posedge clk);
            #2;
        end
    endtask

    task automatic wait_passed(int id, int limit = 200);
        int n = 0;
        while (!passed.exists(
            id
        ) && !removed.exists(
            id
        ) && n < limit) begin
            step();
            n++;
        end
        if (n >= limit) fail($sformatf("load %0d never passed", id));
    endtask

    task automatic wait_empty(int limit = 400);
        int n = 0;
        while ((lq_count() != 0 || sq_flush_pending || tb_wait) && n < limit) begin
            step();
            n++;
        end
        if (n >= limit) begin
            int ci = idx_of(lq_flat(chk_ptr));
            fail($sformatf(
                 "queue did not drain: count %0d head %0d tail %0d chk %0d valid %0d done %0d sq_head %0d sq_pos %0d wait %0d pend %0d",
                 lq_count(),
                 head_flat,
                 tail_flat,
                 lq_flat(
                     chk_ptr
                 ),
                 e_valid[ci],
                 e_done[ci],
                 sq_head_flat,
                 lq_sq_flat(
                     e_sq_pos[ci]
                 ),
                 tb_wait,
                 sq_flush_pending
                 ));
        end
    endtask

    task automatic reset_store_model();
        m_seq = '0;
        for (int x = 0; x < GN; x++) begin
            m_way_valid[x]   = '{0, 0};
            m_way_tag[x]     = '{'0, '0};
            m_way_num[x]     = '{'0, '0};
            m_way_bytes[x]   = '{'0, '0};
            m_set_last[x]    = 1'b0;
            m_evict_valid[x] = 1'b0;
            m_evict_num[x]   = '0;
        end
        drn_queue.delete();
        drn_second_due = 1'b0;
        drain          = 1'b0;
        drn_fire       = 1'b0;
        drn_writes     = 1'b0;
        drn_line       = '0;
        drn_mask       = '0;
        sqh_hist       = '{0, 0, 0};
        rd_hist        = '{-1, -1};
        prev_saved     = 0;
    endtask

    task automatic do_reset();
        engine_on = 1'b0;
        rst       = 1'b1;
        filter    = `NB_FILTER_NUS_NRS;
        achk_en   = 1'b0;
        prev_achk = 1'b0;
        last_achk_change = -10;
        m_wraps   = 0;
        reset_store_model();
        for (int i = 0; i < LQD; i++) begin
            e_valid[i]      = 0;
            e_done[i]       = 0;
            e_stamped[i]    = 0;
            e_nocheck[i]    = 0;
            e_reord[i]      = 0;
            e_unres[i]      = 0;
            e_wrapped[i]    = 0;
            e_split[i]      = 0;
            e_signed[i]     = 0;
            e_size[i]       = 0;
            e_snoop0[i]     = 0;
            e_snoop1[i]     = 0;
            e_bucket0[i]    = 0;
            e_bucket1[i]    = 0;
            e_fill[i]       = 0;
            e_rpl[i]        = 0;
            e_tag[i]        = 0;
            e_pa[i]         = 0;
            e_pa_hi[i]      = 0;
            e_sq_pos[i]     = 0;
            e_ssit[i]       = 0;
            e_unres_ssit[i] = 0;
            e_value[i]      = 0;
            e_id[i]         = -1;
            e_bound[i]      = 0;
            e_gran0[i]      = 0;
            e_gran1[i]      = 0;
            e_gran1_en[i]   = 0;
        end
        head_flat    = 0;
        tail_flat    = 0;
        sq_head_flat = 0;
        sq_tail_flat = 0;
        next_tag     = 8'($urandom);
        next_id      = 0;
        for (int b = 0; b < NBK; b++) m_snoop[b] = '0;
        m_fill = '0;
        m_rpl  = '0;
        prev_taken   = 1'b0;
        last_req_cyc = -100;
        last_req_id  = -1;
        for (int a = 0; a < MEM_BYTES; a++) begin
            mem[a]     = 8'($urandom);
            sb_has[a]  = 1'b0;
            sb_byte[a] = 8'h00;
        end
        for (int s = 0; s < 4; s++) resp_pipe[s].valid = 1'b0;
        sb_next_valid  = 0;
        val_next_valid = 0;
        fill_due_cyc.delete();
        fill_due_mshr.delete();
        prev_flush         = 1;
        prev_wait          = 0;
        prev_squash        = 0;
        prev_chk_flat      = 0;
        tb_wait            = 0;
        sq_flush_pending   = 0;
        alloc_block        = 0;
        inj_flush          = 0;
        s_ev_inv_valid     = 0;
        s_ev_inv_line      = '0;
        s_ev_fill_valid    = 0;
        s_ev_fill_mshr     = '0;
        flush_valid        = 0;
        flush_tag          = '0;
        commit_n           = '0;
        last_filter_change = -10;
        miss_id            = -1;
        hop_rd_valid       = 0;
        hop_rd_addr        = '0;
        hop_rd_kind        = '0;
        hop_rd_mshr_valid  = 0;
        hop_rd_mshr        = '0;
        hop_late_valid     = 0;
        hop_late_tag       = '0;
        hop_late_data      = '0;
        m_rp_resp_valid    = 0;
        m_rp_resp_code     = '0;
        m_rp_resp_mshr     = '0;
        m_rp_resp_data     = '0;
        sbr_data           = '0;
        sbr_mask           = '0;
        val_rd_data        = '0;
        quiet();
        repeat (3) @(posedge clk);
        #1;
        check_idle("during reset");
        rst = 1'b0;
        @(posedge clk);
        #1;
        cyc       = 0;
        engine_on = 1'b1;
        @(posedge clk);
        #2;
    endtask

    // ------------------------------------------------------------------------
    // Filter decision tables
    // ------------------------------------------------------------------------
    // Bit {reordered, unresolved, snoop changed, fill changed} of each table
    // gives the replay decision of that row.
    localparam logic [15:0] TABLE_ALL = 16'hffff;
    localparam logic [15:0] TABLE_NO_REORD = 16'hfff0;
    localparam logic [15:0] TABLE_NRS = 16'hfcf0;
    localparam logic [15:0] TABLE_NRM = 16'hfaf0;

    // Move the counters a load stamps away from their wrap, so that the one
    // event of a table row cannot mark the load wrapped
    task automatic clear_of_wrap(int i);
        while (m_fill >= EW'((1 << EW) - 2)) begin
            s_ev_fill_valid = 1'b1;
            step();
        end
        while (m_snoop[e_bucket0[i]] >= EW'((1 << EW) - 2) ||
               (e_split[i] && m_snoop[e_bucket1[i]] >= EW'((1 << EW) - 2))) begin
            s_ev_inv_valid = 1'b1;
            s_ev_inv_line  = (m_snoop[e_bucket0[i]] >= EW'((1 << EW) - 2)) ? {36'b0, 6'(e_pa[i][11:6])} : e_pa_hi[i];
            step();
        end
    endtask

    task automatic one_row(bit reord, bit unres, bit snoop, bit fill, bit wrap, bit split_hi, bit expect_replay,
                           string name);
        int i, id;
        alloc(split_hi ? 3 : $urandom_range(3), split_hi, 0, reord, unres, 0, i);
        id = e_id[i];
        clear_of_wrap(i);
        stamp(i);
        step();
        if (snoop) begin
            s_ev_inv_valid = 1'b1;
            s_ev_inv_line  = split_hi ? e_pa_hi[i] : {$urandom, 4'h0, 6'(e_pa[i][11:6])};
        end
        if (fill) begin
            s_ev_fill_valid = 1'b1;
            s_ev_fill_mshr  = 4'($urandom);
        end
        step();
        if (wrap) e_wrapped[i] = 1'b1;
        set_done(i, 0);
        wait_passed(id);
        if (replayed.exists(id) !== expect_replay)
            fail($sformatf(
                 "%s: filter %0d reord %0d unres %0d snoop %0d fill %0d wrap %0d replayed %0d",
                 name,
                 filter,
                 reord,
                 unres,
                 snoop,
                 fill,
                 wrap,
                 replayed.exists(
                     id
                 )
                 ));
    endtask

    task automatic test_filter_tables();
        logic [15:0] table_bits[4];
        table_bits[`NB_FILTER_NUS_NRS]  = TABLE_NRS;
        table_bits[`NB_FILTER_NUS_NRM]  = TABLE_NRM;
        table_bits[`NB_FILTER_NO_REORD] = TABLE_NO_REORD;
        table_bits[`NB_FILTER_ALL]      = TABLE_ALL;
        quiet();
        for (int f = 0; f < 4; f++) begin
            filter = 2'(f);
            for (int row = 0; row < 16; row++) begin
                one_row(row[3], row[2], row[1], row[0], 0, 0, table_bits[f][row], "table");
            end
            // wrapped reads as changed, and as reordered
            one_row(1, 0, 0, 0, 1, 0, 1'b1, "wrapped");
            one_row(0, 0, 0, 0, 1, 0, 1'b1, "wrapped, in order");
            // a split load sees an invalidation of its second line
            one_row(1, 0, 1, 0, 0, 1, (f != `NB_FILTER_NUS_NRM), "second line");
        end
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // A load that executed before an older load's replay counts as reordered
    // ------------------------------------------------------------------------
    task automatic test_older_replay(logic [1:0] f);
        int a, b, c, ida, idb, idc, n;
        quiet();
        filter = f;
        alloc(3, 0, 0, 0, 1, 0, a);
        alloc(2, 0, 0, 0, 0, 0, b);
        alloc(2, 0, 0, 0, 0, 0, c);
        ida = e_id[a];
        idb = e_id[b];
        idc = e_id[c];
        stamp(b);
        set_done(b, 0);
        s_ev_inv_valid = 1'b1;
        s_ev_inv_line  = {36'b0, 6'(e_pa[b][11:6])};
        step();
        set_done(a, 0);
        n = 0;
        while (!replayed.exists(
            idb
        ) && n < 100) begin
            step();
            n++;
        end
        if (!replayed.exists(idb)) fail("load executed before an older replay was not replayed");
        // a load executed while an older read is in flight may count that read
        wait_passed(idb);
        clear_of_wrap(c);
        stamp(c);
        s_ev_inv_valid = 1'b1;
        s_ev_inv_line  = {36'b0, 6'(e_pa[c][11:6])};
        step();
        set_done(c, 0);
        wait_passed(idc);
        if (!replayed.exists(ida)) fail("unresolved load not replayed");
        if (replayed.exists(idc)) fail("load executed after the older replays was replayed");
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // Only reads taken at compare count as older replays
    // ------------------------------------------------------------------------
    // Snoop on the bucket of load i, in a bucket that load a does not use
    task automatic snoop_only(int i, int a);
        if (e_bucket0[i] == e_bucket0[a]) e_bucket0[i] = e_bucket0[a] ^ BKW'(1);
        s_ev_inv_valid = 1'b1;
        s_ev_inv_line  = 42'(e_bucket0[i]);
        step();
    endtask

    // A read sent for a load that then needs none is dropped at compare, and
    // a younger load that executed before it is not reordered by it.
    task automatic test_dropped_read();
        int a, y, z, ida, idy, idz;
        logic [EW-1:0] epoch_before;
        quiet();
        p_commit = 0;
        filter   = `NB_FILTER_NO_REORD;
        alloc(2, 0, 0, 1, 0, 0, a);
        alloc(2, 0, 0, 0, 0, 0, y);
        alloc(2, 0, 0, 0, 0, 0, z);
        ida = e_id[a];
        idy = e_id[y];
        idz = e_id[z];
        stamp(y);
        stamp(z);
        snoop_only(y, a);
        snoop_only(z, a);
        epoch_before = rpl_epoch;
        set_done(a, 0);
        set_done(y, 0);
        while (!replayed.exists(ida)) step();
        // the filter write leaves the reordered load a with no snoop change
        filter             = `NB_FILTER_NUS_NRS;
        last_filter_change = cyc;
        wait_passed(ida);
        wait_passed(idy);
        if (rpl_epoch !== epoch_before) fail("dropped read advanced the replay epoch");
        step(4);
        set_done(z, 0);
        wait_passed(idz);
        if (replayed.exists(idz)) fail("load reordered by a dropped read alone");
        p_commit = 60;
        wait_empty();
    endtask

    // A read that missed is sent again, and the read sent again is the one
    // performed. Loads that executed before it are reordered, later ones not.
    task automatic test_resent_read();
        int a, z0, z1, z2, ida, id0, id1, id2;
        int taken_before;
        quiet();
        p_commit = 0;
        filter   = `NB_FILTER_NUS_NRS;
        alloc(2, 0, 0, 0, 1, 0, a);
        alloc(2, 0, 0, 0, 0, 0, z0);
        alloc(2, 0, 0, 0, 0, 0, z1);
        alloc(2, 0, 0, 0, 0, 0, z2);
        ida = e_id[a];
        id0 = e_id[z0];
        id1 = e_id[z1];
        id2 = e_id[z2];
        stamp(z0);
        snoop_only(z0, a);
        miss_id      = ida;
        taken_before = n_taken;
        set_done(a, 0);
        while (!replayed.exists(ida)) step();
        // executed after the first read, before the read sent again
        stamp(z1);
        snoop_only(z1, a);
        while (reads_of[ida] < 2) step();
        wait_passed(ida);
        if (n_taken != taken_before + 1) fail("missed read counted, or read sent again not counted");
        set_done(z0, 0);
        set_done(z1, 0);
        wait_passed(id1);
        // executed after every older read was taken
        stamp(z2);
        snoop_only(z2, a);
        set_done(z2, 0);
        wait_passed(id2);
        if (!replayed.exists(id0)) fail("load executed before a missed older read not replayed");
        if (!replayed.exists(id1)) fail("load executed before the read sent again not replayed");
        if (replayed.exists(id2)) fail("load executed after the taken read was replayed");
        p_commit = 60;
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // Mismatch: late result and squash, pass the cycle after, training
    // ------------------------------------------------------------------------
    task automatic test_mismatch(bit with_hop_late);
        int x, y, z, idx_, idy, idz;
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        alloc(3, 0, 0, 0, 1, 0, x);
        alloc(2, 0, 0, 1, 0, 0, y);
        alloc(0, 0, 0, 0, 0, 0, z);
        idx_ = e_id[x];
        idy  = e_id[y];
        idz  = e_id[z];
        set_done(y, 0);
        set_done(z, 0);
        set_done(x, 1);
        p_hop_late = with_hop_late ? 70 : 0;
        wait_passed(idx_);
        p_hop_late = 0;
        if (!squash_cyc.exists(idx_)) fail("mismatching load not squashed");
        wait_empty();
        if (!removed.exists(idy) || !removed.exists(idz)) fail("younger loads survived the squash");
        if (passed.exists(idy) || passed.exists(idz)) fail("younger load passed before the flush");
    endtask

    // ------------------------------------------------------------------------
    // Replay waits until older stores left the store queue
    // ------------------------------------------------------------------------
    task automatic test_sq_wait();
        int x, idx_, hold;
        quiet();
        filter       = `NB_FILTER_ALL;
        p_sq_adv     = 0;
        sq_tail_flat = (sq_tail_flat + 3) % (2 * SQD);
        alloc(2, 0, 0, 0, 0, 0, x);
        idx_ = e_id[x];
        set_done(x, 0);
        hold = 0;
        while (hold < 20) begin
            step();
            hold++;
            if (replayed.exists(idx_)) fail("replay issued with older stores in the queue");
        end
        p_sq_adv = 100;
        wait_passed(idx_);
        if (!replayed.exists(idx_)) fail("load not replayed after the stores left");
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // Flush of a load waiting for its replay fill
    // ------------------------------------------------------------------------
    task automatic test_flush_during_replay();
        int w, x, y, idw, idx_, idy, n;
        quiet();
        filter   = `NB_FILTER_ALL;
        p_commit = 0;
        alloc(3, 0, 1, 0, 0, 0, w);
        idw = e_id[w];
        set_done(w, 0);
        alloc(3, 1, 0, 0, 1, 0, x);
        idx_ = e_id[x];
        set_done(x, 1);
        p_miss    = 100;
        fill_hold = 1'b1;
        n         = 0;
        while (fill_due_cyc.size() == 0 && n < 50) begin
            step();
            n++;
        end
        if (fill_due_cyc.size() == 0) fail("no replay miss");
        inj_flush     = 1'b1;
        inj_flush_tag = e_tag[x];
        step(2);
        if (!removed.exists(idx_)) fail("flush did not remove the load");
        p_miss    = 0;
        fill_hold = 1'b0;
        step(12);
        if (squash_cyc.exists(idx_) || passed.exists(idx_)) fail("removed load was squashed or passed");
        p_commit = 60;
        alloc(1, 0, 0, 0, 1, 0, y);
        idy = e_id[y];
        set_done(y, 0);
        wait_passed(idy);
        if (!replayed.exists(idy)) fail("load after the flush not replayed");
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // Head-op reads keep the port, head-op results keep the late port
    // ------------------------------------------------------------------------
    task automatic test_hop_priority();
        int x, idx_, n;
        quiet();
        filter = `NB_FILTER_ALL;
        alloc(3, 0, 0, 0, 0, 0, x);
        idx_ = e_id[x];
        set_done(x, 1);
        p_hop_rd = 100;
        step(15);
        if (replayed.exists(idx_)) fail("replay issued while head-op reads were waiting");
        p_hop_rd   = 0;
        p_hop_late = 100;
        n          = 0;
        while (!got_half.exists(
            idx_
        ) && n < 40) begin
            step();
            n++;
        end
        step(8);
        if (squash_cyc.exists(idx_)) fail("squash while head-op results held the late port");
        p_hop_late = 0;
        wait_passed(idx_);
        if (!squash_cyc.exists(idx_)) fail("held mismatch never squashed");
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // Narrow counters wrap, and a wrapped stamp reads as changed
    // ------------------------------------------------------------------------
    task automatic test_wrap();
        int x, idx_, pulses;
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        alloc(2, 0, 0, 1, 0, 0, x);
        idx_ = e_id[x];
        stamp(x);
        pulses = 0;
        for (int k = 0; k < (1 << EW); k++) begin
            s_ev_inv_valid  = 1'b1;
            s_ev_inv_line   = {$urandom, 4'h0, 6'(e_pa[x][11:6])};
            s_ev_fill_valid = 1'b1;
            #1;
            if (snoop_wrap[e_bucket0[x]]) pulses++;
            step();
        end
        if (pulses != 1) fail("bucket wrap did not pulse once");
        if (snoop_epochs[e_bucket0[x]*EW+:EW] !== e_snoop0[x]) fail("bucket did not return to the stamp");
        if (!e_wrapped[x]) fail("model did not mark the wrap");
        set_done(x, 0);
        wait_passed(idx_);
        if (!replayed.exists(idx_)) fail("load with a wrapped stamp not replayed");
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, then events and results in the first cycle after
    // ------------------------------------------------------------------------
    task automatic check_idle(string when);
        if (hop_rd_ready !== 1'b0) fail({"head-op ready ", when});
        if (m_rp_req_valid !== 1'b0 || sbr_valid !== 1'b0) fail({"replay request ", when});
        if (m_squash_valid !== 1'b0 || train_valid !== 1'b0) fail({"squash ", when});
        if (val_rd_en !== 1'b0 || cnt_replay !== 1'b0) fail({"replay start ", when});
        if (hop_resp_valid !== 1'b0) fail({"head-op response ", when});
        if (any_wrap !== 1'b0 || seq_wrap !== 1'b0) fail({"wrap pulse ", when});
        if (cnt_check_saved !== 3'd0 || cnt_replay_unres !== 1'b0 || cnt_replay_epoch !== 1'b0)
            fail({"check counters ", when});
    endtask

    task automatic mid_reset();
        int ci = idx_of(lq_flat(chk_ptr));
        engine_on = 1'b0;
        // leave a load ready to start a replay in the reset cycle
        filter    = `NB_FILTER_ALL;
        if (e_valid[ci] && !e_done[ci]) set_done(ci, 0);
        if (!e_valid[ci] && lq_count() < LQD) begin
            alloc(2, 0, 0, 0, 0, 0, ci);
            set_done(ci, 0);
            sq_head_flat = sq_tail_flat;
        end
        rst             = 1'b1;
        drain           = 1'b1;
        drn_fire        = 1'b1;
        drn_writes      = 1'b1;
        hop_rd_valid    = 1'b1;
        hop_late_valid  = 1'b1;
        s_ev_inv_valid  = 1'b1;
        s_ev_fill_valid = 1'b1;
        #1;
        check_idle("during reset");
        if (m_late_valid !== 1'b0) fail("late result during reset");
        @(posedge clk);
        #1;
        rst = 1'b0;
        cyc++;

        // model state after reset, memory and the L1D pipe are kept
        for (int i = 0; i < LQD; i++) begin
            if (e_valid[i]) removed[e_id[i]] = 1'b1;
            e_valid[i]   = 0;
            e_done[i]    = 0;
            e_stamped[i] = 0;
            e_id[i]      = -1;
        end
        head_flat    = 0;
        tail_flat    = 0;
        sq_head_flat = 0;
        sq_tail_flat = 0;
        for (int b = 0; b < NBK; b++) m_snoop[b] = '0;
        m_fill = '0;
        m_rpl  = '0;
        reset_store_model();
        prev_taken   = 1'b0;
        last_req_cyc = -100;
        last_req_id  = -1;
        for (int k = 0; k < 4; k++) begin
            resp_pipe[k].mine = 1'b0;
            resp_pipe[k].hop  = 1'b0;
        end
        sb_next_valid  = 0;
        val_next_valid = 0;
        fill_due_cyc.delete();
        fill_due_mshr.delete();
        prev_flush       = 1;
        prev_wait        = 0;
        prev_squash      = 0;
        prev_chk_flat    = 0;
        tb_wait          = 0;
        sq_flush_pending = 0;
        alloc_block      = 0;
        inj_flush        = 0;

        // first cycle after reset: a late response, events and a head-op result
        begin
            resp_t r = resp_pipe[cyc%4];
            m_rp_resp_valid = r.valid;
            m_rp_resp_code  = r.code;
            m_rp_resp_mshr  = r.mshr;
            m_rp_resp_data  = r.data;
        end
        s_ev_inv_valid  = 1'b1;
        s_ev_inv_line   = {$urandom, $urandom};
        s_ev_fill_valid = 1'b1;
        hop_rd_valid    = 1'b0;
        hop_late_valid  = 1'b1;
        hop_late_tag    = 8'($urandom);
        flush_valid     = 1'b0;
        #1;
        if (hop_rd_ready !== 1'b0) fail("head-op ready in the first cycle after reset");
        if (chk_ptr !== '0) fail("check pointer after reset");
        engine_on = 1'b1;
        step();
    endtask

    // ------------------------------------------------------------------------
    // Runs of replays
    // ------------------------------------------------------------------------
    // Keep the queue full of executed loads with no older stores
    task automatic fill_queue(int size = 3);
        int i;
        while (lq_count() < LQD && !alloc_block) begin
            alloc(size, 0, 0, 0, 0, 0, i);
            set_done(i, 0);
        end
    endtask

    task automatic run_loads(int n, output int ids[$]);
        int i;
        ids.delete();
        for (int k = 0; k < n; k++) begin
            alloc($urandom_range(3), 0, 0, 0, 0, 0, i);
            ids.push_back(e_id[i]);
        end
    endtask

    // One read per cycle on always-hitting loads
    task automatic test_back_to_back();
        int start_reads, cycles, ids[$];
        real rate;
        quiet();
        filter   = `NB_FILTER_ALL;
        p_commit = 100;
        fill_queue();
        step(20);
        start_reads = n_req_cycles;
        cycles      = 0;
        repeat (400) begin
            fill_queue();
            step();
            cycles++;
        end
        rate = real'(n_req_cycles - start_reads) / real'(cycles);
        $display("replay port: %0d reads in %0d cycles (%0.1f%%)", n_req_cycles - start_reads, cycles, 100.0 * rate);
        if (rate < 0.9) fail($sformatf("replay reads in %0.1f%% of cycles", 100.0 * rate));
        wait_empty();
    endtask

    // Two mismatches in a row, with younger reads in flight behind the first
    task automatic test_mismatch_run();
        int ids[$];
        int i0, i1;
        quiet();
        filter = `NB_FILTER_ALL;
        run_loads(5, ids);
        i0 = idx_of(head_flat);
        i1 = idx_of(head_flat + 1);
        set_done(i0, 1);
        set_done(i1, 1);
        for (int k = 2; k < 5; k++) set_done(idx_of(head_flat + k), 0);
        wait_passed(ids[0]);
        if (!squash_cyc.exists(ids[0])) fail("first mismatch not squashed");
        wait_empty();
        if (squash_cyc.exists(ids[1])) fail("second load squashed after the first squash");
        for (int k = 1; k < 5; k++) begin
            if (!removed.exists(ids[k])) fail("younger load survived the squash");
            if (passed.exists(ids[k])) fail("younger load passed before the flush");
        end
        if (!replayed.exists(ids[1]) || !replayed.exists(ids[2]))
            fail("no younger reads were in flight at the mismatch");
        // the corrupt load behind a squashed one mismatches again once it is
        // allocated anew, and is squashed on its own
        run_loads(2, ids);
        set_done(idx_of(head_flat), 1);
        set_done(idx_of(head_flat + 1), 1);
        wait_passed(ids[0]);
        wait_empty();
        if (!squash_cyc.exists(ids[0])) fail("back-to-back mismatch not squashed");
    endtask

    // A miss in the middle of a run stops the younger loads, which read again
    task automatic test_miss_in_run();
        int ids[$];
        quiet();
        filter = `NB_FILTER_ALL;
        run_loads(5, ids);
        miss_id = ids[1];
        for (int k = 0; k < 5; k++) set_done(idx_of(head_flat + k), 0);
        for (int k = 0; k < 5; k++) wait_passed(ids[k]);
        if (miss_id != -1) fail("the miss was not injected");
        if (reads_of[ids[1]] < 2) fail("missed load not read again");
        if (reads_of[ids[2]] < 2) fail("younger load not read again after the miss");
        if (reads_of[ids[0]] != 1) fail("older load read again");
        wait_empty();
    endtask

    // A flush at a middle load with reads in flight, then a squash
    task automatic test_flush_in_run();
        int ids[$];
        quiet();
        filter   = `NB_FILTER_ALL;
        p_commit = 0;
        run_loads(5, ids);
        for (int k = 0; k < 5; k++) set_done(idx_of(head_flat + k), 0);
        while (!replayed.exists(ids[3])) step();
        inj_flush     = 1'b1;
        inj_flush_tag = e_tag[idx_of(head_flat+2)];
        step(2);
        for (int k = 2; k < 5; k++) if (!removed.exists(ids[k])) fail("flush did not remove a load");
        wait_passed(ids[0]);
        wait_passed(ids[1]);
        step(10);
        for (int k = 2; k < 5; k++)
            if (passed.exists(ids[k]) || squash_cyc.exists(ids[k])) fail("removed load passed or squashed");
        p_commit = 60;
        wait_empty();
        // squash with reads in flight and a flush arriving with the squash
        run_loads(4, ids);
        set_done(idx_of(head_flat), 1);
        for (int k = 1; k < 4; k++) set_done(idx_of(head_flat + k), 1);
        wait_passed(ids[0]);
        wait_empty();
        for (int k = 1; k < 4; k++) if (squash_cyc.exists(ids[k])) fail("younger load squashed");
    endtask

    // A load that needs no replay between two that do
    task automatic test_skip_in_run();
        int ids[$];
        int i;
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        alloc(3, 0, 0, 0, 1, 0, i);
        ids.push_back(e_id[i]);
        alloc(2, 0, 0, 0, 0, 0, i);
        ids.push_back(e_id[i]);
        alloc(1, 0, 0, 0, 1, 0, i);
        ids.push_back(e_id[i]);
        alloc(0, 0, 0, 0, 0, 0, i);
        ids.push_back(e_id[i]);
        for (int k = 0; k < 4; k++) set_done(idx_of(head_flat + k), 0);
        for (int k = 0; k < 4; k++) wait_passed(ids[k]);
        if (!replayed.exists(ids[0]) || !replayed.exists(ids[2])) fail("unresolved load not replayed");
        if (replayed.exists(ids[1]) || replayed.exists(ids[3])) fail("load needing none was read");
        wait_empty();
    endtask

    // Loads needing none pass four per cycle while nothing is in flight
    task automatic test_fast_pass();
        int ids[$];
        int i, best, start_flat;
        quiet();
        filter   = `NB_FILTER_NUS_NRS;
        p_commit = 0;
        for (int k = 0; k < 4; k++) begin
            alloc($urandom_range(3), 0, 0, 0, 0, 0, i);
            ids.push_back(e_id[i]);
        end
        for (int k = 0; k < 4; k++) set_done(idx_of(head_flat + k), 0);
        best = 0;
        repeat (6) begin
            start_flat = lq_flat(chk_ptr);
            step();
            if ((lq_flat(chk_ptr) - start_flat + 2 * LQD) % (2 * LQD) > best)
                best = (lq_flat(chk_ptr) - start_flat + 2 * LQD) % (2 * LQD);
        end
        if (best != 4) fail($sformatf("at most %0d loads passed in a cycle", best));
        p_commit = 60;
        wait_empty();
    endtask

    // A head-op read takes the port in the middle of a run
    task automatic test_hop_in_run();
        int ids  [$];
        int hops;
        quiet();
        filter = `NB_FILTER_ALL;
        run_loads(5, ids);
        for (int k = 0; k < 5; k++) set_done(idx_of(head_flat + k), 0);
        while (!replayed.exists(ids[1])) step();
        hops     = n_hop;
        p_hop_rd = 100;
        step(3);
        p_hop_rd = 0;
        if (n_hop - hops < 2) fail("head-op reads did not take the port");
        for (int k = 0; k < 5; k++) wait_passed(ids[k]);
        for (int k = 0; k < 5; k++) if (!replayed.exists(ids[k])) fail("load in the run not replayed");
        wait_empty();
    endtask

    // ------------------------------------------------------------------------
    // Address check of the unresolved flag
    // ------------------------------------------------------------------------
    // Older stores for the next load, leaving the store queue in this order
    task automatic older_stores(drn_t stores[$]);
        foreach (stores[k]) begin
            drn_queue.push_back(stores[k]);
            sq_tail_flat = (sq_tail_flat + 1) % (2 * SQD);
        end
    endtask

    // One flagged load after the given stores, with a chosen bound and
    // address; returns whether it was replayed
    // Move the store number away from its wrap, so that the next n stores
    // cannot mark the loads behind them wrapped
    task automatic seq_clear_of_wrap(int n);
        drn_t stores[$];
        while (int'(m_seq) + n >= (1 << SW)) begin
            stores.delete();
            stores.push_back(store_at(3900, 8, 0));
            older_stores(stores);
            while (sq_count() != 0 || drn_second_due) step();
        end
    endtask

    // Stores that write nothing, enough that the next write to any entry
    // drops the bytes it holds
    task automatic age_table();
        drn_t stores[$];
        for (int k = 0; k < 2 * SQD; k++) stores.push_back(store_at(3900, 8, 0));
        while (stores.size() != 0) begin
            drn_t part[$];
            while (stores.size() != 0 && part.size() < SQD) part.push_back(stores.pop_front());
            older_stores(part);
            while (sq_count() != 0 || drn_second_due) step();
        end
    endtask

    // A line-crossing load reads its second half at hi_line, by default the
    // next line
    task automatic place_load(int i, int addr, int size, int bound, int hi_line = -1);
        e_pa[i]       = 48'(addr);
        e_pa_hi[i]    = 42'((hi_line < 0) ? addr / 64 + 1 : hi_line);
        e_split[i]    = ((addr % 64) + (1 << size) > 64);
        e_bucket0[i]  = bucket_of_line(42'(addr / 64));
        e_bucket1[i]  = bucket_of_line(e_pa_hi[i]);
        e_bound[i]    = SPW'(bound);
        e_gran0[i]    = e_pa[i][47:3];
        e_gran1_en[i] = e_split[i] || ((addr % 8) + (1 << size) > 8);
        e_gran1[i]    = e_split[i] ? {e_pa_hi[i], 3'b000} : e_gran0[i] + 45'd1;
    endtask

    task automatic check_case(drn_t stores[$], int bound, int addr, int size, bit wrap, string name, bit expect_replay,
                              int hi_line = -1);
        int i, id, saved_before;
        seq_clear_of_wrap(stores.size() + 1);
        older_stores(stores);
        alloc(size, 0, 0, 0, 1, 0, i);
        id = e_id[i];
        place_load(i, addr, size, bound, hi_line);
        clear_of_wrap(i);
        saved_before = n_saved;
        set_done(i, 0);
        if (wrap) e_wrapped[i] = 1'b1;
        wait_passed(id);
        if (replayed.exists(id) !== expect_replay)
            fail($sformatf("%s: check %0d replayed %0d, expected %0d", name, achk_en, replayed.exists(id), expect_replay
                 ));
        if ((n_saved - saved_before) != int'(achk_en && !expect_replay))
            fail($sformatf("%s: saved count moved by %0d", name, n_saved - saved_before));
        wait_empty();
    endtask

    task automatic test_check_decision();
        drn_t none[$];
        int base = 64 * 20 + 16;
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        for (int on = 0; on < 2; on++) begin
            // a granule no earlier store wrote
            int fresh = 64 * (30 + on);
            int straddle = 64 * (34 + on) + 16;
            set_achk(on[0]);
            // stores that write nothing, or bytes of other granules
            check_case('{store_at(base, 8, 0), store_at(base, 8, 0)}, 2, base, 3, 0, "no write", !on[0]);
            check_case('{store_at(base + 8, 8), store_at(base - 8, 8)}, 2, base, 3, 0, "neighbours", !on[0]);
            // a store inside the bound to the load's granule
            check_case('{store_at(base + 4, 1), store_at(base - 64, 4)}, 2, base, 3, 0, "inside bound", 1'b1);
            // the same store older than the bound
            check_case('{store_at(base + 4, 1), store_at(base - 64, 4)}, 1, base, 3, 0, "outside bound", !on[0]);
            // a store that writes only the second granule of a load across two
            check_case('{store_at(base + 8, 2)}, 1, base + 6, 2, 0, "second granule", 1'b1);
            // a line-crossing load and a store to the start of its second line
            check_case('{store_at(base + 48, 1)}, 1, base + 44, 3, 0, "second line", 1'b1);
            // the first load in the window compares bytes inside its granule
            age_table();
            check_case('{store_at(fresh + 6, 2)}, 1, fresh, 1, 0, "other bytes", !on[0]);
            age_table();
            check_case('{store_at(fresh + 1, 2)}, 1, fresh, 1, 0, "one byte shared", 1'b1);
            // the byte test also covers the second granule of a load that
            // crosses a granule or a line
            age_table();
            check_case('{store_at(straddle + 12, 4)}, 1, straddle + 4, 3, 0, "second granule other bytes", !on[0]);
            age_table();
            check_case('{store_at(straddle + 8, 4)}, 1, straddle + 4, 3, 0, "second granule same bytes", 1'b1);
            age_table();
            check_case('{store_at(64 * 37 + 4, 4)}, 1, 64 * 36 + 60, 3, 0, "second line other bytes", !on[0]);
            age_table();
            check_case('{store_at(64 * 37, 4)}, 1, 64 * 36 + 60, 3, 0, "second line same bytes", 1'b1);
            // bytes of an older store in the entry are kept while a load may
            // still reach them
            check_case('{store_at(base + 1, 1), store_at(base + 6, 1)}, 2, base, 1, 0, "kept bytes", 1'b1);
            // a wrapped load keeps the unresolved replay
            check_case(none, 1, base, 3, 1, "wrapped", 1'b1);
        end
        set_achk(0);
    endtask

    // Four flagged loads behind the same stores are decided together, each
    // on its own granules and tags
    task automatic test_check_group();
        int ids[4], at[4], i, first;
        bit   hit_of[4];
        drn_t stores[$];
        quiet();
        filter   = `NB_FILTER_NUS_NRS;
        p_commit = 0;
        set_achk(1);
        // the last round writes another granule of each load's set
        for (int round = 0; round < 4; round++) begin
            stores.delete();
            for (int k = 0; k < 4; k++) begin
                at[k]     = 64 * (8 + 4 * k + round) + 8 * k;
                hit_of[k] = (round == 0) ? k[0] : (round == 1) ? !k[0] : 1'b0;
                if (round == 3) stores.push_back(store_at(set_mate(at[k], 1) + 2, 2));
                else stores.push_back(store_at(hit_of[k] ? at[k] + 2 : 3800 + 8 * k, 2, hit_of[k]));
            end
            seq_clear_of_wrap(stores.size() + 1);
            p_sq_adv = 0;
            older_stores(stores);
            for (int k = 0; k < 4; k++) begin
                alloc(3, 0, 0, 0, 1, 0, i);
                ids[k] = e_id[i];
                place_load(i, at[k], 3, 4);
            end
            for (int k = 0; k < 4; k++) set_done(idx_of(head_flat + k), 0);
            step(3);
            p_sq_adv = 100;
            for (int k = 0; k < 4; k++) wait_passed(ids[k]);
            for (int k = 0; k < 4; k++)
            if (replayed.exists(ids[k]) !== hit_of[k])
                fail($sformatf("group round %0d load %0d replayed %0d", round, k, replayed.exists(ids[k])));
            if (round == 2) begin
                first = pass_cyc[ids[0]];
                for (int k = 1; k < 4; k++)
                if (pass_cyc[ids[k]] != first) fail("checked loads of one group passed in different cycles");
            end
            p_commit = 60;
            wait_empty();
            p_commit = 0;
        end
        p_commit = 60;
        set_achk(0);
    endtask

    // A flagged load waits, neither passed nor read, until its older stores
    // have left, and a younger load waits behind it
    task automatic test_check_wait();
        int x, y, idx_, idy, n;
        drn_t stores[$];
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        set_achk(1);
        seq_clear_of_wrap(4);
        p_sq_adv = 0;
        for (int k = 0; k < 3; k++) stores.push_back(store_at(4000 - 8 * k, 8, 0));
        older_stores(stores);
        alloc(3, 0, 0, 0, 1, 0, x);
        alloc(3, 0, 0, 0, 0, 0, y);
        place_load(x, 1024, 3, 3);
        idx_ = e_id[x];
        idy  = e_id[y];
        set_done(x, 0);
        set_done(y, 0);
        for (n = 0; n < 20; n++) begin
            step();
            if (passed.exists(idx_) || replayed.exists(idx_)) fail("flagged load decided with stores in the queue");
            if (passed.exists(idy)) fail("younger load passed a waiting load");
        end
        p_sq_adv = 100;
        wait_passed(idy);
        if (replayed.exists(idx_) || replayed.exists(idy)) fail("replay after a clean check");
        wait_empty();
        set_achk(0);
    endtask

    // The sequence number wraps: the table is cleared, even of the wrapping
    // store's own write, and a load in flight takes the unresolved replay
    task automatic test_seq_wrap();
        int x, idx_, wraps;
        drn_t stores[$];
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        set_achk(1);
        // bring the counter three short of its wrap
        while (m_seq != SW'((1 << SW) - 3)) begin
            stores.delete();
            stores.push_back(store_at(3000, 8));
            older_stores(stores);
            wait_empty();
            step(3);
        end
        wraps = m_wraps;
        // number 29 writes the load's granule, 30 nothing, 31 another granule
        // and wraps, 0 nothing; the load executes before the wrap
        stores.delete();
        stores.push_back(store_at(2048, 8));
        stores.push_back(store_at(2048, 8, 0));
        stores.push_back(store_at(2304, 8));
        stores.push_back(store_at(2048, 8, 0));
        p_sq_adv = 0;
        older_stores(stores);
        alloc(3, 0, 0, 0, 1, 0, x);
        idx_          = e_id[x];
        e_pa[x]       = 48'd2048;
        e_gran0[x]    = e_pa[x][47:3];
        e_gran1_en[x] = 1'b0;
        e_bound[x]    = 4;
        set_done(x, 0);
        step(2);
        p_sq_adv = 100;
        while (m_wraps == wraps) step();
        #1;
        if (dut.u_store_window.way_valid_reg !== '0 || dut.u_store_window.evict_valid_reg !== '0)
            fail("table not cleared by the wrap");
        if (!e_wrapped[x]) fail("load in flight not marked at the wrap");
        wait_passed(idx_);
        if (!replayed.exists(idx_)) fail("wrapped load not replayed");
        wait_empty();
        if (m_wraps != wraps + 1) fail("one wrap expected");
        set_achk(0);
    endtask

    // ------------------------------------------------------------------------
    // Sets of two tagged ways and the evicted number
    // ------------------------------------------------------------------------
    // Byte address of the granule of a line that falls in set x
    function automatic int line_gran(int line, logic [GIW-1:0] x);
        for (int j = 0; j < 8; j++) if (gran_set(45'(line * 8 + j)) == x) return line * 64 + 8 * j;
        return -1;
    endfunction

    // Case set-up check: the granule at addr left its set, and the set's
    // evicted number is the one given
    task automatic expect_evicted(int addr, int number, string name);
        logic [   44:0] g = 45'(addr / 8);
        logic [GIW-1:0] x = gran_set(g);
        bit             held = 1'b0;
        for (int w = 0; w < 2; w++) if (m_way_valid[x][w] && m_way_tag[x][w] == gran_tag(g)) held = 1'b1;
        if (held || !m_evict_valid[x] || m_evict_num[x] != SW'(number))
            fail($sformatf("%s: granule %0h not evicted with number %0d", name, g, number));
    endtask

    // Stores that write nothing until the counter reads n, through a wrap
    // when n is behind it
    task automatic seq_to(int n);
        drn_t stores[$];
        while (m_seq != SW'(n)) begin
            stores.delete();
            stores.push_back(store_at(3900, 8, 0));
            older_stores(stores);
            while (sq_count() != 0 || drn_second_due) step();
        end
    endtask

    task automatic test_check_sets();
        int a = 64 * 42 + 16;
        int crossing = 64 * 40 + 60;
        int far = 64 * 45 + 60;
        int unaligned = 64 * 47 + 14;
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        for (int on = 0; on < 2; on++) begin
            set_achk(on[0]);

            // other granules of the load's set, with its bytes, inside the bound
            check_case('{store_at(set_mate(a, 1), 8)}, 1, a, 3, 0, "same set, other tag", !on[0]);
            check_case('{store_at(set_mate(a, 1), 8), store_at(set_mate(a, 2), 8)}, 2, a, 3, 0,
                       "same set, two other tags", !on[0]);

            // Three granules of one set inside the bound evict the first, and
            // its number stays in the set. A byte test would miss the second
            // case, so the evicted number must count whatever bytes it had.
            check_case('{store_at(a, 8), store_at(set_mate(a, 1), 8), store_at(set_mate(a, 2), 8)}, 3, a, 3, 0,
                       "evicted inside bound", 1'b1);
            expect_evicted(a, int'(m_seq) - 3, "evicted inside bound");
            check_case('{store_at(a + 4, 4), store_at(set_mate(a, 1), 8), store_at(set_mate(a, 2), 8)}, 3, a, 1, 0,
                       "evicted inside bound, other bytes", 1'b1);
            expect_evicted(a, int'(m_seq) - 3, "evicted inside bound, other bytes");

            // the evicted way was written outside the bound
            check_case('{store_at(a, 8), store_at(set_mate(a, 1), 8), store_at(set_mate(a, 2), 8)}, 2, a, 3, 0,
                       "evicted outside bound", !on[0]);
            expect_evicted(a, int'(m_seq) - 3, "evicted outside bound");
            check_case('{store_at(a, 8), store_at(set_mate(a, 1), 8), store_at(set_mate(a, 2), 8)}, 2,
                       set_mate(a, 3), 3, 0, "evicted outside bound, fourth granule", !on[0]);

            // A line-crossing load whose granules fall in different sets.
            // Each store hits the set of one granule with the tag of the other.
            check_case('{store_at(line_gran(40, gran_set(45'(crossing / 8 + 1))), 4)}, 1, crossing, 3, 0,
                       "second granule set, first tag", !on[0]);
            check_case('{store_at(line_gran(41, gran_set(45'(crossing / 8))) + 4, 4)}, 1, crossing, 3, 0,
                       "first granule set, second tag", !on[0]);

            // The second half lies in line 53, whose first granule shares its
            // set with the first granule of the next line.
            check_case('{store_at(64 * 53, 4)}, 1, far, 3, 0, "second line elsewhere", 1'b1, 53);
            check_case('{store_at(64 * 46, 4)}, 1, far, 3, 0, "next line, second line elsewhere", !on[0], 53);

            // an unaligned load inside one line
            check_case('{store_at(set_mate(unaligned + 2, 1), 2)}, 1, unaligned, 2, 0,
                       "in-line second granule, other tag", !on[0]);
            check_case('{store_at(unaligned + 2, 2)}, 1, unaligned, 2, 0, "in-line second granule, own tag", 1'b1);
        end
        set_achk(0);
    endtask

    // A counter wrap clears the evicted numbers, so a number from before the
    // wrap never counts for a load after it
    task automatic test_evict_wrap();
        int a = 64 * 44 + 8;
        drn_t stores[$];
        drn_t none[$];
        quiet();
        filter = `NB_FILTER_NUS_NRS;
        set_achk(1);
        seq_to(20);
        stores = '{store_at(a, 8), store_at(set_mate(a, 1), 8), store_at(set_mate(a, 2), 8)};
        older_stores(stores);
        while (sq_count() != 0 || drn_second_due) step();
        expect_evicted(a, 20, "before the wrap");
        seq_to(0);
        #1;
        if (dut.u_store_window.evict_valid_reg !== '0) fail("evicted number kept over the wrap");

        // numbers 19 to 21 after the wrap, bound 3, so 20 would be inside
        seq_to(19);
        for (int k = 0; k < 3; k++) none.push_back(store_at(3900, 8, 0));
        check_case(none, 3, a, 3, 0, "evicted before the wrap", 1'b0);
        set_achk(0);
    endtask

    // ------------------------------------------------------------------------
    // Random traffic
    // ------------------------------------------------------------------------
    task automatic test_random(int cycles);
        quiet();
        p_alloc         = 60;
        p_done          = 40;
        p_commit        = 60;
        p_inv           = 8;
        p_inv_write     = 50;
        p_fill_spur     = 5;
        p_hop_rd        = 10;
        p_hop_late      = 10;
        p_miss          = 10;
        p_retry         = 10;
        p_flush         = 3;
        p_sq_adv        = 60;
        p_sb_write      = 50;
        p_sb_drain      = 20;
        p_corrupt       = 10;
        p_reord         = 40;
        p_unres         = 15;
        p_split         = 15;
        p_nocheck       = 10;
        p_filter_change = 1;
        p_achk_change   = 1;
        p_drn_writes    = 85;
        p_drn_near      = 50;
        step(cycles);
        quiet();
        p_done = 100;
        wait_empty(2000);
    endtask

    initial begin
        int seed_cycles;
        errors       = 0;
        n_replays    = 0;
        n_squash     = 0;
        n_pass       = 0;
        n_hop        = 0;
        n_taken      = 0;
        n_saved      = 0;
        m_evictions  = 0;
        n_evict_hits = 0;
        if (!$value$plusargs("cycles=%d", seed_cycles)) seed_cycles = 20000;
        do_reset();
        test_filter_tables();
        test_older_replay(`NB_FILTER_NUS_NRS);
        test_older_replay(`NB_FILTER_NO_REORD);
        test_dropped_read();
        test_resent_read();
        test_mismatch(0);
        test_mismatch(1);
        test_sq_wait();
        test_flush_during_replay();
        test_hop_priority();
        test_wrap();
        test_fast_pass();
        test_back_to_back();
        test_mismatch_run();
        test_miss_in_run();
        test_flush_in_run();
        test_skip_in_run();
        test_hop_in_run();
        test_check_decision();
        test_check_wait();
        test_check_group();
        test_seq_wrap();
        test_check_sets();
        test_evict_wrap();
        test_random(seed_cycles / 2);
        p_alloc    = 60;
        p_done     = 40;
        p_hop_rd   = 20;
        p_hop_late = 10;
        p_miss     = 10;
        p_retry    = 10;
        p_corrupt  = 20;
        p_unres    = 30;
        step(200);
        mid_reset();
        test_random(seed_cycles / 2);
        mid_reset();
        test_random(seed_cycles / 10);
        $display("replays %0d squashes %0d passes %0d head-op reads %0d", n_replays, n_squash, n_pass, n_hop);
        $display("address check: %0d loads saved, %0d sequence wraps", n_saved, m_wraps);
        $display("granule table: %0d evictions, %0d lookups hit only through an evicted number", m_evictions,
                 n_evict_hits);
        if (n_saved == 0 || m_wraps == 0 || m_evictions == 0 || n_evict_hits == 0) fail("address check not exercised");
        if (errors != 0) $fatal(1, "FAIL tb_replay: %0d errors", errors);
        $display("PASS tb_replay");
        $finish;
    end

    initial begin
        #50_000_000;
        $fatal(1, "FAIL tb_replay: timeout");
    end

endmodule
