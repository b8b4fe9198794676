// ============================================================================
// nb_tb_prog.svh : run knobs, memory ops, generator and reference
// ============================================================================

// ----------------------------------------------------------------------------
// Run knobs
// ----------------------------------------------------------------------------
class nb_tb_cfg;

  string            test_name          = "random";

  rand int unsigned num_ops;
  rand int unsigned load_pct;
  rand int unsigned pool_size;
  rand int unsigned aligned_pct;
  rand int unsigned line_cross_pct;
  rand int unsigned page_cross_pct;
  rand int unsigned alias_pct;
  rand int unsigned io_pct;
  rand int unsigned fault_pct;
  rand int unsigned noncanonical_pct;
  rand int unsigned atomic_pct;
  rand int unsigned fence_pct;
  rand int unsigned misaligned_atomic_pct;

  rand int unsigned alloc_idle_pct;
  rand int unsigned issue_delay_max;
  rand int unsigned issue_idle_pct;
  rand int unsigned commit_idle_pct;
  rand int unsigned flush_per_mille;
  rand int unsigned gap_max;
  rand int unsigned wrong_path_pct;

  rand int unsigned l1_warm_pct;
  rand int unsigned l1_retry_pct;
  rand int unsigned l1_mshrs;
  rand int unsigned l1_fill_delay_max;
  rand int unsigned l1_inv_per_mille;
  rand int unsigned l1_uncached_miss_pct;

  rand int unsigned tlb_miss_pct;
  rand int unsigned walk_delay_max;

  rand bit          mode;
  rand bit [1:0]    filter;

  int unsigned      reset_count        = 0;
  int unsigned      io_atomic_pct      = 0;
  int unsigned      split_flush_pct    = 0;
  bit               trace              = 0;
  longint           cycle_limit        = 0;
  bit               alloc_every_cycle  = 0;
  bit               achk               = 0;
  int unsigned      achk_toggle        = 0;

  constraint c_ops {
    soft num_ops inside {[400 : 3000]};
    soft load_pct inside {[30 : 75]};
    soft pool_size inside {[2 : 24]};
    soft aligned_pct inside {[40 : 95]};
    soft line_cross_pct inside {[0 : 12]};
    soft page_cross_pct inside {[0 : 4]};
    soft alias_pct inside {[0 : 10]};
    soft io_pct inside {[0 : 2]};
    soft fault_pct == 0;
    soft noncanonical_pct == 0;
    soft atomic_pct inside {[0 : 3]};
    soft fence_pct inside {[0 : 2]};
    soft misaligned_atomic_pct == 0;
  }

  constraint c_core {
    soft alloc_idle_pct inside {[0 : 40]};
    soft issue_delay_max inside {[0 : 12]};
    soft issue_idle_pct inside {[0 : 30]};
    soft commit_idle_pct inside {[0 : 30]};
    soft flush_per_mille inside {[0 : 15]};
    soft gap_max inside {[0 : 2]};
    soft wrong_path_pct inside {[0 : 8]};
  }

  constraint c_l1d {
    soft l1_warm_pct inside {[0 : 100]};
    soft l1_retry_pct inside {[0 : 5]};
    soft l1_mshrs inside {[2 : 16]};
    soft l1_fill_delay_max inside {[2 : 40]};
    soft l1_inv_per_mille inside {[0 : 40]};
    soft l1_uncached_miss_pct inside {[25 : 100]};
  }

  constraint c_tlb {
    soft tlb_miss_pct inside {[0 : 10]};
    soft walk_delay_max inside {[1 : 30]};
  }

  // Each test narrows the random knobs
  function bit pick(string test);
    test_name = test;
    case (test)
      "random":
        return this.randomize();
      "random_nrm":
        return this.randomize() with {
          filter == `NB_FILTER_NUS_NRM;
          atomic_pct inside {[1 : 3]};
          io_pct inside {[1 : 2]};
          l1_inv_per_mille inside {[5 : 40]};
        };
      "random_no_reorder":
        return this.randomize() with {
          filter == `NB_FILTER_NO_REORD;
          atomic_pct inside {[1 : 3]};
          io_pct inside {[1 : 2]};
          l1_inv_per_mille inside {[5 : 40]};
        };
      "random_replay_all":
        return this.randomize() with {
          filter == `NB_FILTER_ALL;
          atomic_pct inside {[1 : 3]};
          io_pct inside {[1 : 2]};
          l1_inv_per_mille inside {[5 : 40]};
        };
      "reset": begin
        reset_count = 3;
        return this.randomize() with { num_ops inside {[1500 : 3000]}; };
      end
      "faults": begin
        io_atomic_pct = 20;
        return this.randomize() with {
          fault_pct inside {[3 : 8]};
          noncanonical_pct inside {[1 : 3]};
          atomic_pct inside {[2 : 5]};
          misaligned_atomic_pct inside {[10 : 30]};
          page_cross_pct inside {[2 : 6]};
        };
      end
      "flush": begin
        split_flush_pct = 50;
        return this.randomize() with {
          flush_per_mille inside {[40 : 120]};
          wrong_path_pct inside {[5 : 25]};
          line_cross_pct inside {[10 : 30]};
          page_cross_pct inside {[2 : 6]};
          gap_max inside {[1 : 2]};
        };
      end
      "alloc_after_flush": begin
        alloc_every_cycle = 1;
        return this.randomize() with {
          flush_per_mille inside {[30 : 80]};
          wrong_path_pct inside {[5 : 25]};
          alloc_idle_pct == 0;
          commit_idle_pct inside {[0 : 10]};
        };
      end
      "prog":
        return this.randomize() with {
          io_pct == 0;
          fault_pct == 0;
          noncanonical_pct == 0;
          atomic_pct == 0;
          fence_pct == 0;
          wrong_path_pct == 0;
          flush_per_mille inside {[0 : 4]};
          issue_delay_max inside {[0 : 8]};
          l1_inv_per_mille == 0;
          l1_uncached_miss_pct == 0;
          filter == `NB_FILTER_NUS_NRS;
        };
      default: return 0;
    endcase
  endfunction

  // The address check is on for the rate targets and drawn from the knobs for random traffic,
  // so that the other draws of a seed stay as they were. A run that starts with the check
  // off always toggles it, so every random run has it on for a while.
  function void post_randomize();
    int unsigned draw;
    achk_toggle = 0;
    draw        = num_ops * 7 + load_pct * 13 + pool_size * 29 + issue_delay_max;
    if (test_name == "prog_rate" || test_name == "mp_target") achk = 1'b1;
    else if (random_traffic()) begin
      achk = draw[0];
      if (!achk || draw[1]) achk_toggle = 200 + (draw * 37) % 800;
    end else achk = 1'b0;
  endfunction

  function bit random_traffic();
    if (test_name.len() > 6 && test_name.substr(0, 5) == "litmus") return 1'b1;
    return test_name inside {"random", "random_nrm", "random_no_reorder", "random_replay_all",
                             "reset", "faults", "flush", "alloc_after_flush", "prog", "mp_random",
                             "mp_snoop", "mp_miss", "mp_noreorder", "mp_replay_all", "litmus"};
  endfunction

  function bit [31:0] filter_word();
    bit [31:0] word;
    word                      = {30'h0, filter};
    word[`NB_FILTER_ACHK_BIT] = achk;
    return word;
  endfunction

  // Plusargs override the drawn values
  function void override();
    string text;
    int    value;
    if ($value$plusargs("MODE=%s", text)) begin
      if (text == "tso") mode = `NB_MODE_TSO;
      else if (text == "rvwmo") mode = `NB_MODE_RVWMO;
      else $fatal(1, "unknown +MODE=%s", text);
    end
    if ($value$plusargs("FILTER=%d", value)) filter = value[1:0];
    if ($value$plusargs("ACHK=%d", value)) begin
      achk        = value[0];
      achk_toggle = 0;
    end
    if ($value$plusargs("ACHK_TOGGLE=%d", value)) achk_toggle = value;
    if ($value$plusargs("OPS=%d", value)) num_ops = value;
    if ($value$plusargs("FLUSH=%d", value)) flush_per_mille = value;
    if ($value$plusargs("WRONG_PATH=%d", value)) wrong_path_pct = value;
    if ($value$plusargs("INV=%d", value)) l1_inv_per_mille = value;
    if ($value$plusargs("ATOMIC=%d", value)) atomic_pct = value;
    if ($value$plusargs("FENCE=%d", value)) fence_pct = value;
    if ($value$plusargs("ISSUE_DELAY=%d", value)) issue_delay_max = value;
    if ($test$plusargs("TRACE")) trace = 1'b1;
    if ($value$plusargs("CYCLES=%d", value)) cycle_limit = value;
  endfunction

  function void print();
    $display("cfg: test %s mode %s filter %0d ops %0d loads %0d%% pool %0d",
             test_name, nb_tb_pick(mode, "tso", "rvwmo"), filter, num_ops, load_pct, pool_size);
    $display("cfg: cross line %0d%% page %0d%% alias %0d%% io %0d%% fault %0d%% noncanonical %0d%%",
             line_cross_pct, page_cross_pct, alias_pct, io_pct, fault_pct, noncanonical_pct);
    $display("cfg: address check %s at start%s", nb_tb_pick(achk, "on", "off"),
             nb_tb_pick(achk_toggle > 0, $sformatf(", toggled every %0d cycles", achk_toggle), ""));
    $display("cfg: atomics %0d%% (misaligned %0d%%, IO %0d%%) fences %0d%%", atomic_pct,
             misaligned_atomic_pct, io_atomic_pct, fence_pct);
    $display("cfg: wrong path %0d%% of allocation cycles, tag gaps up to %0d", wrong_path_pct,
             gap_max);
    $display("cfg: flush %0d/1000 inv %0d/1000 mshrs %0d retry %0d%% warm %0d%% tlb miss %0d%%",
             flush_per_mille, l1_inv_per_mille, l1_mshrs, l1_retry_pct, l1_warm_pct,
             tlb_miss_pct);
  endfunction

endclass

// ----------------------------------------------------------------------------
// One memory op of the program
// ----------------------------------------------------------------------------
class nb_tb_op;

  int        index;
  bit [2:0]  kind;
  bit [1:0]  size;
  bit        is_signed;
  bit [63:0] base;
  bit [63:0] offset;
  bit [63:0] data;
  bit [63:0] pc;
  bit [7:0]  func;
  bit        aq;
  bit        rl;

  // Expected outcome of translation, one cause and address for each half that faults
  bit        fault;
  bit [3:0]  fault_cause[$];
  bit [63:0] fault_vaddr[$];
  bit        io;

  // Another hart may write its bytes, so no single-hart reference holds for it
  bit        shared;

  function bit [63:0] vaddr();
    return base + offset;
  endfunction

  function int bytes();
    return 1 << size;
  endfunction

  function bit is_atomic();
    return kind inside {`NB_OP_LR, `NB_OP_SC, `NB_OP_AMO};
  endfunction

  function bit is_fence();
    return kind inside {`NB_OP_FENCE, `NB_OP_FENCE_TSO};
  endfunction

  function bit crosses_line();
    bit [63:0] last;
    last = vaddr() + bytes() - 1;
    return last[63:6] != vaddr() >> 6;
  endfunction

  function bit takes_lq();
    return kind != `NB_OP_STORE;
  endfunction

  function bit takes_sq();
    return kind inside {`NB_OP_STORE, `NB_OP_SC, `NB_OP_AMO, `NB_OP_FENCE_TSO};
  endfunction

  function bit uses_load_port();
    return kind inside {`NB_OP_LOAD, `NB_OP_LR};
  endfunction

  function bit uses_store_port();
    return kind inside {`NB_OP_STORE, `NB_OP_SC, `NB_OP_AMO};
  endfunction

  function bit is_load();
    return kind == `NB_OP_LOAD;
  endfunction

  // The oldest-fault register may show any listed fault
  function bit allows_fault(bit [3:0] cause, bit [63:0] vaddr);
    foreach (fault_cause[i])
      if (fault_cause[i] == cause && fault_vaddr[i] == vaddr) return 1'b1;
    return 1'b0;
  endfunction

  function string fault_list();
    string text;
    text = "";
    foreach (fault_cause[i])
      text = {text, nb_tb_pick(i == 0, "", " or "),
              $sformatf("cause %0d address %h", fault_cause[i], fault_vaddr[i])};
    return text;
  endfunction

  function string describe();
    string name;
    case (kind)
      `NB_OP_LOAD:      name = "load";
      `NB_OP_STORE:     name = "store";
      `NB_OP_LR:        name = "lr";
      `NB_OP_SC:        name = "sc";
      `NB_OP_AMO:       name = "amo";
      `NB_OP_FENCE:     name = "fence";
      default:          name = "fence.tso";
    endcase
    return $sformatf("op %0d %s%0d%s va %h", index, name, bytes(), nb_tb_pick(is_signed, "s", ""),
                     vaddr());
  endfunction

endclass

// ----------------------------------------------------------------------------
// Program and page map generator
// ----------------------------------------------------------------------------
class nb_tb_gen;

  nb_tb_cfg     cfg;
  nb_tb_pagemap pagemap;

  bit [63:0]    region[$];
  bit [63:0]    alias_page;
  bit [63:0]    io_page;
  bit [63:0]    fault_region[2];
  bit [63:0]    pool[$];
  bit [`NB_PA_W-13:0] used_ppn[$];
  int           store_count;
  int           sc_countdown;
  bit [63:0]    sc_vaddr;
  bit [1:0]     sc_size;

  function new(nb_tb_cfg cfg);
    this.cfg     = cfg;
    pagemap      = new();
    store_count  = 0;
    sc_countdown = 0;
  endfunction

  // A salt moves the page without drawing more, so every later draw of the run stays
  function bit [`NB_PA_W-13:0] fresh_ppn(bit [`NB_PA_W-13:0] salt = '0);
    bit [`NB_PA_W-13:0] ppn;
    do begin
      ppn = {$urandom(), $urandom()} ^ salt;
    end while (ppn inside {used_ppn});
    used_ppn.push_back(ppn);
    return ppn;
  endfunction

  // Drawn as above, then moved to the set-index fold given by its low bits
  function bit [`NB_PA_W-13:0] fresh_ppn_folded(bit [`NB_TB_GRAN_SET_W-1:0] fold,
                                                bit [`NB_PA_W-13:0] salt = '0);
    bit [`NB_PA_W-13:0] ppn;
    do begin
      ppn = {$urandom(), $urandom()} ^ salt;
      ppn = ppn ^ nb_tb_pagemap::unfold(nb_tb_pagemap::fold(ppn) ^ fold);
    end while (ppn inside {used_ppn});
    used_ppn.push_back(ppn);
    return ppn;
  endfunction

  // Canonical page pair base, either half of the address space
  function bit [63:0] fresh_pair();
    bit [63:0] vaddr;
    do begin
      vaddr = {$urandom(), $urandom()};
      vaddr[11:0] = '0;
      vaddr[13:12] = 2'b00;
      vaddr[63:47] = vaddr[47] ? '1 : '0;
    end while (pagemap.pages.exists(vaddr[63:12]) || pagemap.pages.exists(vaddr[63:12] + 1));
    return vaddr;
  endfunction

  function void build_map();
    bit [63:0] vaddr;

    // Ordinary pages, the third one only for accesses that run off the second
    repeat (3) begin
      vaddr = fresh_pair();
      pagemap.map(vaddr[63:12], fresh_ppn(), 1'b0, `NB_TLB_OK);
      pagemap.map(vaddr[63:12] + 1, fresh_ppn(), 1'b0, `NB_TLB_OK);
      pagemap.map(vaddr[63:12] + 2, fresh_ppn(), 1'b0, `NB_TLB_OK);
      region.push_back(vaddr);
    end

    // Synonym of the first page
    alias_page = fresh_pair();
    pagemap.map(alias_page[63:12], pagemap.pages[region[0][63:12]].ppn, 1'b0, `NB_TLB_OK);

    // IO page
    io_page = fresh_pair();
    pagemap.map(io_page[63:12], fresh_ppn(), 1'b1, `NB_TLB_OK);

    // Good page followed by a page fault, and by an access fault
    for (int i = 0; i < 2; i++) begin
      fault_region[i] = fresh_pair();
      pagemap.map(fault_region[i][63:12], fresh_ppn(), 1'b0, `NB_TLB_OK);
      pagemap.map(fault_region[i][63:12] + 1, fresh_ppn(), 1'b0,
                  i == 0 ? `NB_TLB_PAGE : `NB_TLB_ACCESS);
    end

    // Hot addresses, so that ops alias
    for (int i = 0; i < cfg.pool_size; i++) begin
      vaddr = region[$urandom_range(region.size() - 1)];
      vaddr = vaddr + {$urandom_range(1), 12'h0} + {$urandom_range(63), 6'h0} +
              {$urandom_range(7), 3'h0};
      pool.push_back(vaddr);
    end
  endfunction

  function bit [1:0] pick_size();
    int roll;
    roll = $urandom_range(99);
    if (roll < 15) return `NB_SZ_BYTE;
    if (roll < 30) return `NB_SZ_HALF;
    if (roll < 60) return `NB_SZ_WORD;
    return `NB_SZ_DOUBLE;
  endfunction

  function bit [63:0] pick_vaddr(bit [1:0] size);
    int        roll;
    int        bytes;
    int        pool_index;
    bit [63:0] vaddr;

    bytes = 1 << size;
    roll  = $urandom_range(999);

    // IO accesses stay naturally aligned inside one line
    if (roll < cfg.io_pct * 10)
      return io_page + {$urandom_range(3), 6'h0} + ($urandom_range(63) & ~(bytes - 1));
    roll -= cfg.io_pct * 10;

    if (roll < cfg.fault_pct * 10) begin
      vaddr = fault_region[$urandom_range(1)] + 64'h1000;
      if ($urandom_range(1)) return vaddr - $urandom_range(bytes > 1 ? bytes - 1 : 1, 1);
      return vaddr + {$urandom_range(63), 6'h0} + $urandom_range(63);
    end
    roll -= cfg.fault_pct * 10;

    pool_index = $urandom_range(pool.size() - 1);
    vaddr = pool[pool_index];
    if ($urandom_range(99) < cfg.aligned_pct) vaddr = vaddr & ~64'(bytes - 1);
    else vaddr = vaddr + $urandom_range(7);

    if (bytes > 1 && $urandom_range(99) < cfg.line_cross_pct)
      vaddr = {vaddr[63:6], 6'h0} + 64 - $urandom_range(bytes - 1, 1);
    else if (bytes > 1 && $urandom_range(99) < cfg.page_cross_pct)
      vaddr = {vaddr[63:13], 13'h1000} - $urandom_range(bytes - 1, 1);

    // Synonym of the first page
    if (vaddr[63:12] == region[0][63:12] && (vaddr + bytes - 1) >> 12 == vaddr >> 12 &&
        $urandom_range(99) < cfg.alias_pct)
      vaddr = {alias_page[63:12], vaddr[11:0]};
    if ($urandom_range(999) < cfg.noncanonical_pct * 10) vaddr[62] = ~vaddr[62];
    return vaddr;
  endfunction

  function bit [3:0] cause_of(bit [1:0] fault, bit store);
    if (fault == `NB_TLB_PAGE) return store ? `NB_CAUSE_ST_PAGE : `NB_CAUSE_LD_PAGE;
    return store ? `NB_CAUSE_ST_ACCESS : `NB_CAUSE_LD_ACCESS;
  endfunction

  // The low half of a line-crossing access is listed first. When both halves fault, the
  // register may show either.
  function void expect_fault(nb_tb_op op);
    bit [`NB_PA_W-1:0] paddr;
    bit                io;
    bit [1:0]          fault;
    bit [63:0]         start[2];
    bit                store;
    int                halves;

    store    = op.kind != `NB_OP_LOAD && op.kind != `NB_OP_LR;
    op.fault = 1'b0;
    op.io    = 1'b0;
    op.fault_cause.delete();
    op.fault_vaddr.delete();
    if (op.is_fence()) return;
    if (op.is_atomic() && (op.vaddr() & 64'(op.bytes() - 1)) != 0) begin
      op.fault = 1'b1;
      op.fault_cause.push_back(store ? `NB_CAUSE_ST_MISALIGN : `NB_CAUSE_LD_MISALIGN);
      op.fault_vaddr.push_back(op.vaddr());
      return;
    end

    start[0] = op.vaddr();
    start[1] = {start[0][63:6] + 1, 6'h0};
    halves   = op.crosses_line() ? 2 : 1;
    for (int h = 0; h < halves; h++) begin
      if (!nb_tb_pagemap::canonical(start[h])) fault = `NB_TLB_PAGE;
      else pagemap.translate(start[h], paddr, io, fault);
      if (h == 0) op.io = io;
      if (fault != `NB_TLB_OK) begin
        op.fault = 1'b1;
        op.fault_cause.push_back(cause_of(fault, store));
        op.fault_vaddr.push_back(start[h]);
      end
    end

    // An atomic on an IO page that translated cleanly is an access fault
    if (op.is_atomic() && op.io && !op.fault) begin
      op.fault = 1'b1;
      op.fault_cause.push_back(store ? `NB_CAUSE_ST_ACCESS : `NB_CAUSE_LD_ACCESS);
      op.fault_vaddr.push_back(op.vaddr());
    end
  endfunction

  virtual function nb_tb_op make_op(int index);
    nb_tb_op   op;
    bit [63:0] vaddr;
    bit        take_sc;

    op           = new();
    op.index     = index;
    op.kind      = ($urandom_range(99) < cfg.load_pct) ? `NB_OP_LOAD : `NB_OP_STORE;
    op.size      = pick_size();
    op.is_signed = op.kind == `NB_OP_LOAD && op.size != `NB_SZ_DOUBLE && $urandom_range(1);
    op.func      = '0;
    vaddr        = pick_vaddr(op.size);

    // An SC follows a recent LR to the same address
    take_sc = 1'b0;
    if (sc_countdown > 0) begin
      sc_countdown--;
      take_sc = sc_countdown == 0;
    end
    if (take_sc) begin
      op.kind = `NB_OP_SC;
      op.size = sc_size;
      vaddr   = sc_vaddr;
    end else if ($urandom_range(99) < cfg.fence_pct) begin
      op.kind = $urandom_range(1) ? `NB_OP_FENCE : `NB_OP_FENCE_TSO;
      op.func = (op.kind == `NB_OP_FENCE) ? 8'($urandom_range(255, 1)) : 8'h33;
    end else if ($urandom_range(99) < cfg.atomic_pct) begin
      op.size = $urandom_range(1) ? `NB_SZ_DOUBLE : `NB_SZ_WORD;
      vaddr   = gen_atomic_vaddr(op.size);
      case ($urandom_range(2))
        0: begin
          op.kind      = `NB_OP_LR;
          sc_countdown = $urandom_range(3) ? $urandom_range(4, 1) : 0;
          sc_vaddr     = vaddr;
          sc_size      = op.size;
        end
        1: op.kind = `NB_OP_SC;
        default: begin
          op.kind = `NB_OP_AMO;
          op.func = 8'($urandom_range(`NB_AMO_MAXU));
        end
      endcase
    end
    if (op.is_atomic()) begin
      op.is_signed = op.size == `NB_SZ_WORD;
      op.aq        = $urandom_range(1);
      op.rl        = $urandom_range(1);
    end

    // Immediate offset, now and then a wide one
    if ($urandom_range(9) == 0) op.offset = {$urandom(), $urandom()};
    else op.offset = {{52{1'b0}}, 12'($urandom())};
    if (op.offset[11] && op.offset[63:12] == '0) op.offset[63:12] = '1;
    op.base = vaddr - op.offset;

    if (op.uses_store_port()) begin
      store_count++;
      op.data = 64'(store_count) * 64'hD6E8_FEB8_6659_FD93 ^ 64'h0123_4567_89AB_CDEF;
    end
    op.pc = 64'h8000_0000 + {$urandom_range(511), 2'b00};
    expect_fault(op);
    return op;
  endfunction

  // Naturally aligned in ordinary memory unless a misaligned or an IO one is wanted
  function bit [63:0] gen_atomic_vaddr(bit [1:0] size);
    bit [63:0] vaddr;
    if (cfg.io_atomic_pct > 0 && $urandom_range(99) < cfg.io_atomic_pct)
      return io_page + {$urandom_range(3), 6'h0} + ($urandom_range(63) & ~((1 << size) - 1));
    vaddr = pool[$urandom_range(pool.size() - 1)];
    vaddr = vaddr & ~64'((1 << size) - 1);
    if ($urandom_range(99) < cfg.misaligned_atomic_pct) vaddr = vaddr + $urandom_range(3, 1);
    return vaddr;
  endfunction

  function void build(ref nb_tb_op ops[$]);
    build_map();
    ops.delete();
    for (int i = 0; i < cfg.num_ops; i++) ops.push_back(make_op(i));
  endfunction

endclass

typedef class nb_tb_device;

// ----------------------------------------------------------------------------
// Reference: single-hart program order
// ----------------------------------------------------------------------------
class nb_tb_ref;

  nb_tb_mem     mem;
  nb_tb_pagemap pagemap;
  nb_tb_device  device;

  function new(nb_tb_pagemap pagemap);
    this.pagemap = pagemap;
    mem          = new();
  endfunction

  function bit [`NB_PA_W-1:0] paddr_of(bit [63:0] vaddr);
    bit [`NB_PA_W-1:0] paddr;
    bit                io;
    bit [1:0]          fault;
    pagemap.translate(vaddr, paddr, io, fault);
    return paddr;
  endfunction

  static function bit [63:0] extend(bit [63:0] value, bit [1:0] size, bit is_signed);
    case (size)
      `NB_SZ_BYTE:   return is_signed ? {{56{value[7]}}, value[7:0]} : {56'h0, value[7:0]};
      `NB_SZ_HALF:   return is_signed ? {{48{value[15]}}, value[15:0]} : {48'h0, value[15:0]};
      `NB_SZ_WORD:   return is_signed ? {{32{value[31]}}, value[31:0]} : {32'h0, value[31:0]};
      default:       return value;
    endcase
  endfunction

  // An IO load returns what its own device read returned
  function bit [63:0] load(nb_tb_op op);
    bit [63:0] value;
    value = '0;
    if (op.io && device != null)
      return extend(device.collect(paddr_of(op.vaddr()), op.bytes()), op.size, op.is_signed);
    for (int i = 0; i < op.bytes(); i++)
      value[8*i+:8] = mem.read(paddr_of(op.vaddr() + i));
    return extend(value, op.size, op.is_signed);
  endfunction

  function void store(nb_tb_op op);
    for (int i = 0; i < op.bytes(); i++)
      mem.write(paddr_of(op.vaddr() + i), op.data[8*i+:8]);
  endfunction

  // The reservation that an SC may use, as far as program order tells
  bit                  reserved;
  bit [`NB_LINE_W-1:0] reserved_line;

  function bit [63:0] load_reserved(nb_tb_op op);
    reserved      = 1'b1;
    reserved_line = paddr_of(op.vaddr()) >> 6;
    return load(op);
  endfunction

  // Success is the LSU's choice, but never without a reservation on the line
  function bit store_conditional(nb_tb_op op, bit [63:0] result, output string problem);
    problem = "";
    if (result > 1) problem = $sformatf("SC result %h", result);
    else if (result == 0 && !(reserved && reserved_line == paddr_of(op.vaddr()) >> 6))
      problem = "SC succeeded without a reservation on its line";
    else if (result == 0) store(op);
    reserved = 1'b0;
    return problem == "";
  endfunction

  function bit [63:0] amo(nb_tb_op op);
    bit [63:0] old;
    bit [63:0] operand;
    bit [63:0] result;
    nb_tb_op   update;
    bit        word;

    word    = op.size == `NB_SZ_WORD;
    old     = load(op);
    operand = word ? {{32{op.data[31]}}, op.data[31:0]} : op.data;
    if (word) old = {{32{old[31]}}, old[31:0]};
    case (op.func[3:0])
      `NB_AMO_SWAP: result = operand;
      `NB_AMO_ADD:  result = old + operand;
      `NB_AMO_AND:  result = old & operand;
      `NB_AMO_OR:   result = old | operand;
      `NB_AMO_XOR:  result = old ^ operand;
      `NB_AMO_MIN:  result = ($signed(old) < $signed(operand)) ? old : operand;
      `NB_AMO_MAX:  result = ($signed(old) > $signed(operand)) ? old : operand;
      `NB_AMO_MINU: result = (word ? old[31:0] < operand[31:0] : old < operand) ? old : operand;
      default:      result = (word ? old[31:0] > operand[31:0] : old > operand) ? old : operand;
    endcase
    update      = new();
    update.base = op.base;
    update.offset = op.offset;
    update.size = op.size;
    update.data = result;
    store(update);
    return extend(old, op.size, op.is_signed);
  endfunction

endclass
