// ============================================================================
// nb_lsu_regs.v : APB control and event counters
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_regs (
    input wire clk,
    input wire rst,

    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // configuration
    output wire                    mode,
    output wire [`NB_FILTER_W-1:0] filter,
    output wire                    achk_en,
    output wire                    pred_enable,
    output wire [            31:0] pred_clear_period,

    // mode change handshake
    output wire mode_hold,
    input  wire lq_empty,
    input  wire sq_empty,
    input  wire sb_empty,

    // event counters
    input wire [`NB_NUM_CNT*`NB_CNT_INC_W-1:0] cnt_inc
);

    // ========================================================================
    // Register map
    // ========================================================================
    localparam [11:0] ADDR_ID = 12'h000;
    localparam [11:0] ADDR_MODE = 12'h004;
    localparam [11:0] ADDR_FILTER = 12'h008;
    localparam [11:0] ADDR_PRED_CTRL = 12'h00C;
    localparam [11:0] ADDR_PRED_CLEAR = 12'h010;
    localparam [11:0] ADDR_CNT_CTRL = 12'h014;
    localparam [11:0] ADDR_CNT_BASE = 12'h100;

    localparam [31:0] ID_VALUE = 32'h4E42_0104;
    localparam [31:0] CLEAR_DEFAULT = 32'd65536;

    localparam MODE_REQ_BIT = 0;
    localparam MODE_ACTIVE_BIT = 1;
    localparam MODE_PEND_BIT = 2;
    localparam PRED_EN_BIT = 0;
    localparam CNT_CLEAR_BIT = 0;

    localparam NUM_CNT = `NB_NUM_CNT;
    localparam INC_W = `NB_CNT_INC_W;
    localparam CNT_SEL_W = 5;

    // ========================================================================
    // Address decode
    // ========================================================================
    wire setup_phase = s_apb_psel & ~s_apb_penable;
    wire access_phase = s_apb_psel & s_apb_penable;
    wire write_access = access_phase & s_apb_pwrite & ~rst;

    wire [CNT_SEL_W-1:0] cnt_sel = s_apb_paddr[CNT_SEL_W+1:2];
    wire                     in_cnt_block = (s_apb_paddr[11:CNT_SEL_W+2] ==
                                             ADDR_CNT_BASE[11:CNT_SEL_W+2]) &&
                                            (s_apb_paddr[1:0] == 2'b00) &&
                                            ({27'd0, cnt_sel} < NUM_CNT);

    wire hit_id = (s_apb_paddr == ADDR_ID);
    wire hit_mode = (s_apb_paddr == ADDR_MODE);
    wire hit_filter = (s_apb_paddr == ADDR_FILTER);
    wire hit_pred = (s_apb_paddr == ADDR_PRED_CTRL);
    wire hit_clear = (s_apb_paddr == ADDR_PRED_CLEAR);
    wire hit_cnt_ctrl = (s_apb_paddr == ADDR_CNT_CTRL);
    wire                     mapped       = hit_id | hit_mode | hit_filter | hit_pred |
                                            hit_clear | hit_cnt_ctrl | in_cnt_block;

    // ========================================================================
    // Control registers
    // ========================================================================
    reg mode_req_reg;
    reg mode_reg;
    reg mode_hold_reg;
    reg [`NB_FILTER_W-1:0] filter_reg;
    reg achk_reg;
    reg pred_enable_reg;
    reg [31:0] clear_period_reg;

    // The new mode is taken only once every queue has drained, and a write
    // back to the mode in force cancels a pending change.
    wire drained = lq_empty & sq_empty & sb_empty;
    wire mode_switch = mode_hold_reg & drained;
    wire mode_next = mode_switch ? mode_req_reg : mode_reg;
    wire mode_written = write_access & hit_mode;
    wire cnt_clear = write_access & hit_cnt_ctrl & s_apb_pwdata[CNT_CLEAR_BIT];

    always @(posedge clk) begin
        if (rst) begin
            mode_req_reg     <= `NB_MODE_RVWMO;
            mode_reg         <= `NB_MODE_RVWMO;
            mode_hold_reg    <= 1'b0;
            filter_reg       <= `NB_FILTER_NUS_NRS;
            achk_reg         <= 1'b0;
            pred_enable_reg  <= 1'b1;
            clear_period_reg <= CLEAR_DEFAULT;
        end else begin
            mode_reg <= mode_next;

            if (mode_written) begin
                mode_req_reg  <= s_apb_pwdata[MODE_REQ_BIT];
                mode_hold_reg <= (s_apb_pwdata[MODE_REQ_BIT] != mode_next);
            end else if (mode_switch) begin
                mode_hold_reg <= 1'b0;
            end

            if (write_access && hit_filter) begin
                filter_reg <= s_apb_pwdata[`NB_FILTER_W-1:0];
                achk_reg   <= s_apb_pwdata[`NB_FILTER_ACHK_BIT];
            end

            if (write_access && hit_pred) begin
                pred_enable_reg <= s_apb_pwdata[PRED_EN_BIT];
            end

            if (write_access && hit_clear) begin
                clear_period_reg <= s_apb_pwdata;
            end
        end
    end

    assign mode              = mode_reg;
    assign mode_hold         = mode_hold_reg;
    assign filter            = filter_reg;
    assign achk_en           = achk_reg;
    assign pred_enable       = pred_enable_reg;
    assign pred_clear_period = clear_period_reg;

    // ========================================================================
    // Event counters
    // ========================================================================
    wire [31:0] cnt_value[0:NUM_CNT-1];

    // Increments are registered a cycle ahead of the adders, because some
    // arrive late from the replay decision. A clear also drops the increment
    // of its own cycle, so it still wins over an event in that cycle.
    genvar counter;
    generate
        for (counter = 0; counter < NUM_CNT; counter = counter + 1) begin : g_cnt
            reg  [     31:0] count_reg;
            reg  [INC_W-1:0] inc_reg;
            wire [INC_W-1:0] inc = cnt_inc[counter*INC_W+:INC_W];

            always @(posedge clk) begin
                if (rst || cnt_clear) begin
                    inc_reg   <= {INC_W{1'b0}};
                    count_reg <= 32'd0;
                end else begin
                    inc_reg   <= inc;
                    count_reg <= count_reg + {{(32 - INC_W) {1'b0}}, inc_reg};
                end
            end

            assign cnt_value[counter] = count_reg;
        end
    endgenerate

    // ========================================================================
    // Read data
    // ========================================================================
    // Read data and the error flag are taken in the setup phase, so the
    // access phase completes at once with both from registers.
    reg [31:0] read_value;
    reg [31:0] prdata_reg;
    reg        pslverr_reg;

    integer cnt_index;
    always @(*) begin
        read_value = 32'd0;
        for (cnt_index = 0; cnt_index < NUM_CNT; cnt_index = cnt_index + 1) begin
            if (in_cnt_block && (cnt_sel == cnt_index[CNT_SEL_W-1:0])) begin
                read_value = cnt_value[cnt_index];
            end
        end
        if (hit_id) begin
            read_value = ID_VALUE;
        end
        if (hit_mode) begin
            read_value[MODE_REQ_BIT]    = mode_req_reg;
            read_value[MODE_ACTIVE_BIT] = mode_reg;
            read_value[MODE_PEND_BIT]   = mode_hold_reg;
        end
        if (hit_filter) begin
            read_value[`NB_FILTER_W-1:0] = filter_reg;
            read_value[`NB_FILTER_ACHK_BIT] = achk_reg;
        end
        if (hit_pred) begin
            read_value[PRED_EN_BIT] = pred_enable_reg;
        end
        if (hit_clear) begin
            read_value = clear_period_reg;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            prdata_reg  <= 32'd0;
            pslverr_reg <= 1'b0;
        end else if (setup_phase) begin
            prdata_reg  <= read_value;
            pslverr_reg <= ~mapped;
        end
    end

    assign s_apb_prdata  = prdata_reg;
    assign s_apb_pready  = ~rst;
    assign s_apb_pslverr = pslverr_reg & access_phase;

endmodule
