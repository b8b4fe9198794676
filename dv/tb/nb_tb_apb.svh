// ============================================================================
// nb_tb_apb.svh : APB master and register map
// ============================================================================

class nb_tb_apb;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam bit [11:0] REG_ID          = 12'h000;
  localparam bit [11:0] REG_MODE        = 12'h004;
  localparam bit [11:0] REG_FILTER      = 12'h008;
  localparam bit [11:0] REG_PRED_CTRL   = 12'h00C;
  localparam bit [11:0] REG_PRED_CLEAR  = 12'h010;
  localparam bit [11:0] REG_CNT_CTRL    = 12'h014;
  localparam bit [11:0] REG_CNT_BASE    = 12'h100;
  localparam bit [31:0] ID_VALUE        = 32'h4E42_0104;
  localparam int        MODE_REQ        = 0;
  localparam int        MODE_ACTIVE     = 1;
  localparam int        MODE_PENDING    = 2;
  localparam bit [31:0] CNT_CLEAR       = 32'h1;
  localparam int        TIMEOUT         = 2000;

  virtual nb_lsu_if vif;

  function new(virtual nb_lsu_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.s_apb_psel    = 1'b0;
    vif.s_apb_penable = 1'b0;
    vif.s_apb_pwrite  = 1'b0;
    vif.s_apb_paddr   = '0;
    vif.s_apb_pwdata  = '0;
  endfunction

  // A write of TSO mode, which a block in reset must ignore
  function void drive_noise();
    vif.s_apb_psel    = 1'b1;
    vif.s_apb_penable = 1'b1;
    vif.s_apb_pwrite  = 1'b1;
    vif.s_apb_paddr   = REG_MODE;
    vif.s_apb_pwdata  = 32'h1;
  endfunction

  // Starts in the current cycle when called just after a clock edge
  task transfer(bit write, bit [11:0] address, bit [31:0] wdata, output bit [31:0] rdata,
                output bit error, input bit now = 1'b0);
    int waited;
    if (!now) begin
      @(posedge vif.clk);
      #1;
    end
    vif.s_apb_psel    = 1'b1;
    vif.s_apb_penable = 1'b0;
    vif.s_apb_pwrite  = write;
    vif.s_apb_paddr   = address;
    vif.s_apb_pwdata  = wdata;
    @(posedge vif.clk);
    #1;
    vif.s_apb_penable = 1'b1;
    waited = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.s_apb_pready === 1'b1) break;
      waited++;
      if (waited > TIMEOUT) $fatal(1, "APB: no pready at address %h", address);
      @(posedge vif.clk);
      #1;
    end
    rdata = vif.s_apb_prdata;
    error = vif.s_apb_pslverr;
    @(posedge vif.clk);
    #1;
    drive_idle();
  endtask

  task write(bit [11:0] address, bit [31:0] data, input bit now = 1'b0);
    bit [31:0] rdata;
    bit        error;
    transfer(1'b1, address, data, rdata, error, now);
    if (error) nb_tb_fail($sformatf("APB: write to %h refused", address));
  endtask

  task read(bit [11:0] address, output bit [31:0] data, input bit now = 1'b0);
    bit error;
    transfer(1'b0, address, '0, data, error, now);
    if (error) nb_tb_fail($sformatf("APB: read of %h refused", address));
  endtask

  task read_counter(int index, output longint unsigned value);
    bit [31:0] word;
    read(REG_CNT_BASE + 12'(4 * index), word);
    value = word;
  endtask

endclass
