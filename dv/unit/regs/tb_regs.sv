// ============================================================================
// tb_regs.sv : directed APB test of the register block
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_regs;

    localparam NUM_CNT = `NB_NUM_CNT;
    localparam INC_W = `NB_CNT_INC_W;

    // register map as documented
    localparam [11:0] ID = 12'h000;
    localparam [11:0] MODE = 12'h004;
    localparam [11:0] FILTER = 12'h008;
    localparam [11:0] PRED_CTRL = 12'h00C;
    localparam [11:0] PRED_CLEAR = 12'h010;
    localparam [11:0] CNT_CTRL = 12'h014;
    localparam [11:0] CNT_BASE = 12'h100;
    localparam [31:0] ID_VALUE = 32'h4E42_0104;

    logic                     clk = 1'b0;
    logic                     rst = 1'b1;
    logic                     psel = 1'b0;
    logic                     penable = 1'b0;
    logic                     pwrite = 1'b0;
    logic [             11:0] paddr = '0;
    logic [             31:0] pwdata = '0;
    wire  [             31:0] prdata;
    wire                      pready;
    wire                      pslverr;
    wire                      mode;
    wire  [ `NB_FILTER_W-1:0] filter;
    wire                      achk_en;
    wire                      pred_enable;
    wire  [             31:0] pred_clear_period;
    wire                      mode_hold;
    logic                     lq_empty = 1'b1;
    logic                     sq_empty = 1'b1;
    logic                     sb_empty = 1'b1;
    logic [NUM_CNT*INC_W-1:0] cnt_inc = '0;

    nb_lsu_regs dut (
        .clk              (clk),
        .rst              (rst),
        .s_apb_psel       (psel),
        .s_apb_penable    (penable),
        .s_apb_pwrite     (pwrite),
        .s_apb_paddr      (paddr),
        .s_apb_pwdata     (pwdata),
        .s_apb_prdata     (prdata),
        .s_apb_pready     (pready),
        .s_apb_pslverr    (pslverr),
        .mode             (mode),
        .filter           (filter),
        .achk_en          (achk_en),
        .pred_enable      (pred_enable),
        .pred_clear_period(pred_clear_period),
        .mode_hold        (mode_hold),
        .lq_empty         (lq_empty),
        .sq_empty         (sq_empty),
        .sb_empty         (sb_empty),
        .cnt_inc          (cnt_inc)
    );

    always #5 clk = ~clk;

    int     errors = 0;
    longint expected   [NUM_CNT];

    task automatic fail(input string what);
        errors++;
        $display("%0t ERROR %s", $time, what);
    endtask

    // one APB transfer, setup then access
    task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                       output logic [31:0] rdata, output bit err);
        @(posedge clk);
        #1;
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = write;
        paddr   = addr;
        pwdata  = wdata;
        @(posedge clk);
        #1;
        penable = 1'b1;
        do begin
            @(posedge clk);
        end while (!pready);
        rdata = prdata;
        err   = pslverr;
        #1;
        psel    = 1'b0;
        penable = 1'b0;
    endtask

    task automatic read_expect(input logic [11:0] addr, input logic [31:0] value);
        logic [31:0] rdata;
        bit          err;
        apb(0, addr, 0, rdata, err);
        if (err) fail($sformatf("error reading %h", addr));
        if (rdata !== value) fail($sformatf("read %h gave %h, expected %h", addr, rdata, value));
    endtask

    task automatic write_ok(input logic [11:0] addr, input logic [31:0] value);
        logic [31:0] rdata;
        bit          err;
        apb(1, addr, value, rdata, err);
        if (err) fail($sformatf("error writing %h", addr));
    endtask

    task automatic expect_error(input bit write, input logic [11:0] addr);
        logic [31:0] rdata;
        bit          err;
        apb(write, addr, 32'hFFFF_FFFF, rdata, err);
        if (!err) fail($sformatf("no error at %h", addr));
    endtask

    task automatic check_defaults();
        read_expect(ID, ID_VALUE);
        read_expect(MODE, 32'h0);
        read_expect(FILTER, 32'h0);
        read_expect(PRED_CTRL, 32'h1);
        read_expect(PRED_CLEAR, 32'd65536);
        for (int i = 0; i < NUM_CNT; i++) read_expect(CNT_BASE + 12'(4 * i), 32'h0);
        if (mode !== 1'b0 || mode_hold !== 1'b0 || filter !== 2'd0 || achk_en !== 1'b0 ||
            pred_enable !== 1'b1 || pred_clear_period !== 32'd65536)
            fail("configuration outputs after reset");
    endtask

    initial begin
        logic [31:0] rdata;
        bit          err;

        // reset, with an access set up in the first cycle after it
        repeat (3) @(posedge clk);
        #1;
        if (pready !== 1'b0) fail("pready high in reset");
        rst    = 1'b0;
        psel   = 1'b1;
        pwrite = 1'b0;
        paddr  = ID;
        @(posedge clk);
        #1;
        penable = 1'b1;
        @(posedge clk);
        if (pready !== 1'b1 || prdata !== ID_VALUE || pslverr !== 1'b0)
            fail("access in the first cycle after reset");
        #1;
        psel    = 1'b0;
        penable = 1'b0;
        check_defaults();

        // unmapped and misaligned addresses
        expect_error(0, 12'h018);
        expect_error(1, 12'h0FC);
        expect_error(0, CNT_BASE + 12'(4 * NUM_CNT));
        expect_error(0, 12'h002);
        expect_error(1, 12'hFFC);
        read_expect(ID, ID_VALUE);

        // read-only registers ignore writes
        write_ok(ID, 32'h1234_5678);
        read_expect(ID, ID_VALUE);

        // filter and predictor settings take effect at once
        write_ok(FILTER, 32'h3);
        if (filter !== 2'd3 || achk_en !== 1'b0) fail("filter output");
        read_expect(FILTER, 32'h3);

        // address check bit beside the filter code, upper bits ignored
        write_ok(FILTER, 32'hFFFF_FFF5);
        if (filter !== 2'd1 || achk_en !== 1'b1) fail("check enable output");
        read_expect(FILTER, 32'h5);
        write_ok(FILTER, 32'h2);
        if (filter !== 2'd2 || achk_en !== 1'b0) fail("check enable cleared");
        read_expect(FILTER, 32'h2);
        write_ok(FILTER, 32'h4);
        @(posedge clk);
        if (achk_en !== 1'b1) fail("check enable set alone");
        write_ok(FILTER, 32'h3);
        write_ok(PRED_CTRL, 32'h0);
        if (pred_enable !== 1'b0) fail("pred enable output");
        write_ok(PRED_CLEAR, 32'd100);
        if (pred_clear_period !== 32'd100) fail("clear period output");
        read_expect(PRED_CLEAR, 32'd100);

        // mode change waits for every queue to drain
        lq_empty = 1'b0;
        write_ok(MODE, 32'h1);
        if (mode_hold !== 1'b1 || mode !== 1'b0) fail("mode change not held");
        read_expect(MODE, 32'h5);
        sq_empty = 1'b0;
        lq_empty = 1'b1;
        repeat (5) @(posedge clk);
        if (mode !== 1'b0) fail("mode changed with the store queue busy");
        #1;
        sq_empty = 1'b1;
        sb_empty = 1'b0;
        repeat (3) @(posedge clk);
        if (mode !== 1'b0 || mode_hold !== 1'b1) fail("mode changed with the store buffer busy");
        #1;
        sb_empty = 1'b1;
        @(posedge clk);
        #1;
        if (mode !== 1'b1 || mode_hold !== 1'b0) fail("mode not taken once drained");
        read_expect(MODE, 32'h3);

        // a write of the mode in force raises no hold
        write_ok(MODE, 32'h1);
        if (mode_hold !== 1'b0) fail("hold for an unchanged mode");

        // a pending change written back is cancelled
        lq_empty = 1'b0;
        write_ok(MODE, 32'h0);
        if (mode_hold !== 1'b1) fail("hold for a change back to RVWMO");
        write_ok(MODE, 32'h1);
        if (mode_hold !== 1'b0 || mode !== 1'b1) fail("cancelled change still held");
        lq_empty = 1'b1;
        write_ok(MODE, 32'h0);
        @(posedge clk);
        #1;
        if (mode !== 1'b0 || mode_hold !== 1'b0) fail("return to RVWMO");

        // counters follow their increments
        foreach (expected[i]) expected[i] = 0;
        for (int cycle = 0; cycle < 300; cycle++) begin
            @(posedge clk);
            #1;
            foreach (expected[i]) begin
                automatic logic [INC_W-1:0] inc = ($urandom % 3 == 0) ? INC_W'($urandom) : '0;
                cnt_inc[i*INC_W+:INC_W] = inc;
            end
            @(posedge clk);
            foreach (expected[i]) expected[i] += cnt_inc[i*INC_W+:INC_W];
            #1;
            cnt_inc = '0;
        end
        for (int i = 0; i < NUM_CNT; i++) read_expect(CNT_BASE + 12'(4 * i), 32'(expected[i]));

        // wrap at 32 bits
        dut.g_cnt[3].count_reg  = 32'hFFFF_FFFE;
        cnt_inc[3*INC_W+:INC_W] = 3'd5;
        @(posedge clk);
        #1;
        cnt_inc = '0;
        read_expect(CNT_BASE + 12'(4 * 3), 32'd3);

        // clear every counter
        write_ok(CNT_CTRL, 32'h1);
        for (int i = 0; i < NUM_CNT; i++) read_expect(CNT_BASE + 12'(4 * i), 32'h0);
        read_expect(CNT_CTRL, 32'h0);

        // reset in the middle of a transfer, with the check enabled
        write_ok(FILTER, 32'h6);
        @(posedge clk);
        #1;
        psel  = 1'b1;
        paddr = FILTER;
        rst   = 1'b1;
        @(posedge clk);
        #1;
        if (pready !== 1'b0) fail("pready during reset");
        penable = 1'b1;
        @(posedge clk);
        #1;
        psel    = 1'b0;
        penable = 1'b0;
        rst     = 1'b0;
        check_defaults();

        if (errors != 0) $fatal(1, "FAIL tb_regs with %0d errors", errors);
        $display("PASS tb_regs");
        $finish;
    end

endmodule
