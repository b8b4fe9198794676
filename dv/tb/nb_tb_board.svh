// ============================================================================
// nb_tb_board.svh : two-hart generator and graph scoreboard
// ============================================================================

// ----------------------------------------------------------------------------
// Store values unique per byte
// ----------------------------------------------------------------------------
// Every byte address keeps the set of values written to it so far, starting
// with its initial value, so that each loaded byte names exactly one store.
class nb_tb_values;

  bit [255:0] used[bit [`NB_PA_W-1:0]];

  function bit take(bit [`NB_PA_W-1:0] address[$], output bit [63:0] data);
    bit [255:0] seen[$];
    bit [7:0]   value[$];
    bit [7:0]   pick;
    int         tries;

    data = '0;
    foreach (address[i]) begin
      seen.push_back(used.exists(address[i]) ? used[address[i]] :
                     (256'(1) << nb_tb_mem::initial_byte(address[i])));
      if (&seen[i]) return 1'b0;
      pick  = $urandom();
      tries = 0;
      while (seen[i][pick] && tries < 256) begin
        pick++;
        tries++;
      end
      value.push_back(pick);
    end
    foreach (address[i]) begin
      used[address[i]] = seen[i] | (256'(1) << value[i]);
      data[8*i+:8]     = value[i];
    end
    return 1'b1;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Run of consecutive lines, contiguous in virtual memory
// ----------------------------------------------------------------------------
class nb_tb_area;
  bit [63:0] base;
  int        lines;

  function bit [63:0] line_address(int index);
    return base + 64'(index) * 64;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Program of one hart in a two-hart run
// ----------------------------------------------------------------------------
// Shared lines are read and written by both harts, private lines by one only.
// A line-crossing access stays within one kind of line. AMOs other than swap
// go to private lines only, because their result cannot be made unique. An
// access to a faulting page touches it with either half or both.
class nb_tb_mp_gen extends nb_tb_gen;

  bit [63:0]    fault_page[2];
  int           hart;
  nb_tb_values  values;
  nb_tb_area    shared_area;
  nb_tb_area    private_area;
  bit [63:0]    device_page;
  int unsigned  shared_pct;

  function new(nb_tb_cfg cfg, int hart, nb_tb_pagemap pagemap, nb_tb_values values,
               nb_tb_area shared_area, nb_tb_area private_area, bit [63:0] device_page,
               int unsigned shared_pct);
    super.new(cfg);
    this.hart         = hart;
    this.pagemap      = pagemap;
    this.values       = values;
    this.shared_area  = shared_area;
    this.private_area = private_area;
    this.device_page  = device_page;
    this.shared_pct   = shared_pct;
  endfunction

  function bit [63:0] area_vaddr(nb_tb_area area, bit [1:0] size, bit atomic);
    int        bytes;
    int        line;
    int        offset;
    bytes = 1 << size;
    if (!atomic && bytes > 1 && area.lines > 1 && $urandom_range(99) < cfg.line_cross_pct) begin
      line = $urandom_range(area.lines - 2);
      return area.line_address(line + 1) - $urandom_range(bytes - 1, 1);
    end
    line   = $urandom_range(area.lines - 1);
    offset = $urandom_range(63);
    if (atomic || $urandom_range(99) < cfg.aligned_pct) offset = offset & ~(bytes - 1);
    if (offset + bytes > 64) offset = 64 - bytes;
    return area.line_address(line) + offset;
  endfunction

  function bit [63:0] fault_vaddr(bit [1:0] size, bit atomic);
    int        bytes;
    bit [63:0] page;
    bytes = 1 << size;
    page  = fault_page[$urandom_range(1)];
    if (!atomic && bytes > 1)
      case ($urandom_range(2))
        0: return page - $urandom_range(bytes - 1, 1);
        1: return page + 64'h1000 - $urandom_range(bytes - 1, 1);
        default: ;
      endcase
    return page + ($urandom_range(4095) & (atomic ? ~(bytes - 1) : 32'hFFF));
  endfunction

  function void byte_addresses(bit [63:0] vaddr, int bytes, ref bit [`NB_PA_W-1:0] address[$]);
    bit                io;
    bit [1:0]          fault;
    bit [`NB_PA_W-1:0] paddr;
    address.delete();
    for (int i = 0; i < bytes; i++) begin
      pagemap.translate(vaddr + i, paddr, io, fault);
      address.push_back(paddr);
    end
  endfunction

  virtual function nb_tb_op make_op(int index);
    nb_tb_op           op;
    bit [63:0]         vaddr;
    bit                take_sc;
    bit                atomic;
    bit                device;
    bit [`NB_PA_W-1:0] address[$];

    op           = new();
    op.index     = index;
    op.kind      = ($urandom_range(99) < cfg.load_pct) ? `NB_OP_LOAD : `NB_OP_STORE;
    op.size      = pick_size();
    op.func      = '0;
    atomic       = 1'b0;

    // Kind first, an SC following a recent LR to the same address
    take_sc = 1'b0;
    if (sc_countdown > 0) begin
      sc_countdown--;
      take_sc = sc_countdown == 0;
    end
    if (take_sc) begin
      op.kind = `NB_OP_SC;
      op.size = sc_size;
      atomic  = 1'b1;
    end else if ($urandom_range(99) < cfg.fence_pct) begin
      op.kind = $urandom_range(1) ? `NB_OP_FENCE : `NB_OP_FENCE_TSO;
      op.func = (op.kind == `NB_OP_FENCE) ? 8'($urandom_range(255, 1)) : 8'h33;
    end else if ($urandom_range(99) < cfg.atomic_pct) begin
      op.size = $urandom_range(1) ? `NB_SZ_DOUBLE : `NB_SZ_WORD;
      atomic  = 1'b1;
      case ($urandom_range(2))
        0:       op.kind = `NB_OP_LR;
        1:       op.kind = `NB_OP_SC;
        default: op.kind = `NB_OP_AMO;
      endcase
    end
    op.is_signed = atomic ? op.size == `NB_SZ_WORD :
                   op.kind == `NB_OP_LOAD && op.size != `NB_SZ_DOUBLE && $urandom_range(1);

    // Address, with a fresh value for every store that can commit
    device    = !atomic && $urandom_range(999) < cfg.io_pct * 10;
    op.shared = !device && $urandom_range(99) < shared_pct;
    if (take_sc) begin
      vaddr     = sc_vaddr;
      op.shared = sc_vaddr >= shared_area.base &&
                  sc_vaddr < shared_area.line_address(shared_area.lines);
    end else if (device) begin
      vaddr = device_page + {$urandom_range(3), 6'h0} + ($urandom_range(63) & ~(op.bytes() - 1));
    end else if (index >= 0 && $urandom_range(999) < cfg.fault_pct * 10) begin
      vaddr     = fault_vaddr(op.size, atomic);
      op.shared = 1'b0;
    end else begin
      vaddr = area_vaddr(op.shared ? shared_area : private_area, op.size, atomic);
    end
    if (op.kind == `NB_OP_AMO) op.func = op.shared ? 8'(`NB_AMO_SWAP) : 8'($urandom_range(`NB_AMO_MAXU));
    if (op.kind == `NB_OP_LR) begin
      sc_countdown = $urandom_range(3) ? $urandom_range(4, 1) : 0;
      sc_vaddr     = vaddr;
      sc_size      = op.size;
    end
    if (atomic) begin
      op.aq = $urandom_range(1);
      op.rl = $urandom_range(1);
    end

    if ($urandom_range(9) == 0) op.offset = {$urandom(), $urandom()};
    else op.offset = {{52{1'b0}}, 12'($urandom())};
    if (op.offset[11] && op.offset[63:12] == '0) op.offset[63:12] = '1;
    op.base = vaddr - op.offset;

    if (op.uses_store_port()) begin
      op.data = {$urandom(), $urandom()};
      store_count++;
      if (index >= 0 && !(op.kind == `NB_OP_AMO && op.func != `NB_AMO_SWAP)) begin
        byte_addresses(vaddr, op.bytes(), address);
        // A byte out of fresh values turns the store into a load
        if (!values.take(address, op.data)) begin
          if (op.kind == `NB_OP_STORE) op.kind = `NB_OP_LOAD;
          else op.kind = `NB_OP_LR;
          if (op.kind == `NB_OP_LR) sc_countdown = 0;
        end
      end
    end
    op.pc = 64'h8000_0000 + 64'(hart) * 64'h1_0000 + {$urandom_range(511), 2'b00};
    expect_fault(op);
    return op;
  endfunction

  function void generate_ops(ref nb_tb_op ops[$]);
    ops.delete();
    for (int i = 0; i < cfg.num_ops; i++) ops.push_back(make_op(i));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Committed store part not yet seen in a line write
// ----------------------------------------------------------------------------
class nb_tb_pending_store;
  nb_tb_graph_op        node;
  bit [`NB_LINE_W-1:0]  line;
  bit [`NB_PA_W-1:0]    paddr;
  int                   bytes;
  bit [63:0]            value;
endclass

typedef class nb_tb_head_watch;

// ----------------------------------------------------------------------------
// Scoreboard: committed ops of every hart into the constraint graph
// ----------------------------------------------------------------------------
// A committed store stays pending until a line write of its hart carries one
// of its bytes. A reset loses the pending stores of its hart, so they leave the
// graph, together with the hart's loads that took a byte from one of them.
class nb_tb_board;

  nb_tb_graph          graph;
  nb_tb_pagemap        pagemap;
  nb_tb_mem            mem;
  bit                  touched[bit [`NB_PA_W-1:0]];
  int                  committed;
  nb_tb_pending_store  pending[int][$];
  int                  lost_stores;
  int                  lost_loads;

  function new(nb_tb_pagemap pagemap, nb_tb_mem mem);
    this.pagemap = pagemap;
    this.mem     = mem;
    graph        = new();
    committed    = 0;
  endfunction

  static function bit [63:0] amo_result(bit [7:0] func, bit [1:0] size, bit [63:0] old_value,
                                        bit [63:0] data);
    bit [63:0] old;
    bit [63:0] operand;
    bit        word;
    word    = size == `NB_SZ_WORD;
    old     = word ? {{32{old_value[31]}}, old_value[31:0]} : old_value;
    operand = word ? {{32{data[31]}}, data[31:0]} : data;
    case (func[3:0])
      `NB_AMO_SWAP: return operand;
      `NB_AMO_ADD:  return old + operand;
      `NB_AMO_AND:  return old & operand;
      `NB_AMO_OR:   return old | operand;
      `NB_AMO_XOR:  return old ^ operand;
      `NB_AMO_MIN:  return ($signed(old) < $signed(operand)) ? old : operand;
      `NB_AMO_MAX:  return ($signed(old) > $signed(operand)) ? old : operand;
      `NB_AMO_MINU: return (word ? old[31:0] < operand[31:0] : old < operand) ? old : operand;
      default:      return (word ? old[31:0] > operand[31:0] : old > operand) ? old : operand;
    endcase
  endfunction

  function bit [`NB_PA_W-1:0] paddr_of(bit [63:0] vaddr);
    bit                io;
    bit [1:0]          fault;
    bit [`NB_PA_W-1:0] paddr;
    pagemap.translate(vaddr, paddr, io, fault);
    return paddr;
  endfunction

  // A line-crossing access becomes one op per line, because its halves are
  // performed separately
  virtual function void commit(int hart, nb_tb_inst inst);
    nb_tb_op       op;
    nb_tb_graph_op node;
    bit [63:0]     loaded;
    bit [63:0]     stored;
    bit [63:0]     start;
    int            first;
    int            parts;
    int            bytes;
    int            shift;
    bit [`NB_PA_W-1:0] paddr;

    op = inst.op;
    committed++;

    // A device read returns the device's own value, which no store wrote, and the hart's
    // reference checks it
    if (op.io && op.kind == `NB_OP_LOAD) return;
    if (op.kind == `NB_OP_FENCE) begin
      void'(graph.fence(hart, op.func[7:4], op.func[3:0]));
      return;
    end
    if (op.kind == `NB_OP_FENCE_TSO) begin
      void'(graph.fence_tso(hart));
      return;
    end

    loaded = (inst.has_late || op.kind != `NB_OP_LOAD) ? inst.late_value : inst.value;
    stored = op.data;
    if (op.kind == `NB_OP_AMO) stored = amo_result(op.func, op.size, loaded, op.data);

    first = 64 - int'(op.vaddr() & 64'h3F);
    parts = (op.bytes() > first) ? 2 : 1;
    for (int p = 0; p < parts; p++) begin
      bytes = (parts == 1) ? op.bytes() : ((p == 0) ? first : op.bytes() - first);
      shift = (p == 0) ? 0 : first;
      start = op.vaddr() + shift;
      paddr = paddr_of(start);
      for (int i = 0; i < bytes; i++) touched[paddr + i] = 1'b1;
      case (op.kind)
        `NB_OP_LOAD:  node = graph.load(hart, paddr, bytes, loaded >> (8 * shift));
        `NB_OP_STORE: node = graph.store(hart, paddr, bytes, stored >> (8 * shift));
        `NB_OP_LR:    node = graph.lr(hart, paddr, bytes, loaded, op.aq, op.rl);
        `NB_OP_SC:    node = graph.sc(hart, paddr, bytes, stored, inst.late_value == 0, op.aq, op.rl);
        default:      node = graph.amo(hart, paddr, bytes, loaded, stored, op.aq, op.rl);
      endcase
      node.io = op.io;
      if (op.kind == `NB_OP_STORE) begin
        nb_tb_pending_store part;
        part       = new();
        part.node  = node;
        part.line  = paddr[`NB_PA_W-1:6];
        part.paddr = paddr;
        part.bytes = bytes;
        part.value = stored >> (8 * shift);
        pending[hart].push_back(part);
      end
    end
  endfunction

  // ------------------------------------------------------------------------
  // Line writes and resets
  // ------------------------------------------------------------------------
  // Stores to one line are written in age order and values are unique, so the
  // youngest pending store with a byte in the write marks every older one of
  // that line as performed.
  function void performed(int hart, bit [`NB_LINE_W-1:0] line, bit [63:0] mask, bit [511:0] data);
    int youngest;
    int offset;
    if (!pending.exists(hart)) return;
    youngest = -1;
    foreach (pending[hart][i]) begin
      nb_tb_pending_store part;
      part = pending[hart][i];
      if (part.line != line) continue;
      for (int b = 0; b < part.bytes; b++) begin
        offset = part.paddr[5:0] + b;
        if (mask[offset] && data[8*offset+:8] == part.value[8*b+:8]) youngest = i;
      end
    end
    for (int i = youngest; i >= 0; i--)
      if (pending[hart][i].line == line) pending[hart].delete(i);
  endfunction

  function void lost(int hart, longint cycle);
    bit            lost_byte[bit [`NB_PA_W+7:0]];
    nb_tb_graph_op readers[$];
    int            stores;
    if (!pending.exists(hart)) return;
    stores = pending[hart].size();
    foreach (pending[hart][i]) begin
      nb_tb_pending_store part;
      part = pending[hart][i];
      for (int b = 0; b < part.bytes; b++) lost_byte[{part.paddr + `NB_PA_W'(b), part.value[8*b+:8]}] = 1'b1;
      void'(graph.remove(part.node));
    end
    pending[hart].delete();
    lost_stores += stores;
    if (stores == 0) return;

    // Only the hart's own loads can have read a store that never left it
    foreach (graph.history[i]) begin
      nb_tb_graph_op op;
      op = graph.history[i];
      if (op.hart != hart || op.kind != NB_GRAPH_LOAD) continue;
      for (int b = 0; b < op.size; b++) begin
        bit [`NB_PA_W-1:0] address;
        address = op.address + longint'(b);
        if (lost_byte.exists({address, op.load_byte(address)})) begin
          readers.push_back(op);
          break;
        end
      end
    end
    foreach (readers[i]) void'(graph.remove(readers[i]));
    lost_loads += readers.size();
    $display("board: reset in cycle %0d loses %0d committed store parts of hart %0d and %0d loads that read them",
             cycle, stores, hart, readers.size());
  endfunction

  // An SC or AMO whose unlocking write was done before a reset stays in the history
  // although it never committed. An AMO read what its locked read returned, because the
  // lock kept the line until that write.
  function void cut(int hart, nb_tb_head_watch watch, output bit [63:0] old_value);
    nb_tb_op           op;
    bit [`NB_PA_W-1:0] paddr;
    bit [`NB_PA_W-1:0] start;
    bit [63:0]         stored;
    bit [63:0]         expected;
    bit [63:0]         bytes_of;
    int                bytes;

    op        = watch.inst.op;
    paddr     = watch.paddr;
    bytes     = op.bytes();
    bytes_of  = (bytes == 8) ? '1 : ((64'(1) << (8 * bytes)) - 64'(1));
    old_value = '0;
    stored    = '0;
    for (int i = 0; i < bytes; i++) stored[8*i+:8] = watch.write_data[8*(int'(paddr[5:0])+i)+:8];
    if (watch.write_mask != watch.op_mask)
      nb_tb_fail($sformatf("hart %0d: the line write of %s has mask %h, the access covers %h", hart,
                           op.describe(), watch.write_mask, watch.op_mask));

    if (op.kind == `NB_OP_SC) begin
      expected = op.data;
      if (watch.inst.has_late && watch.inst.late_value != 0)
        nb_tb_fail($sformatf("hart %0d: %s wrote its line and returned %h", hart, op.describe(),
                             watch.inst.late_value));
      void'(graph.sc(hart, paddr, bytes, stored, 1'b1, op.aq, op.rl));
    end else begin
      start = {watch.locked_address[`NB_PA_W-1:3], 3'b000};
      if (!watch.locked)
        nb_tb_fail($sformatf("hart %0d: %s wrote its line without a locked read", hart, op.describe()));
      else if (paddr < start || paddr + bytes > start + 16)
        nb_tb_fail($sformatf("hart %0d: the locked read of %h does not hold %s at PA %h", hart,
                             watch.locked_address, op.describe(), paddr));
      else
        for (int i = 0; i < bytes; i++) old_value[8*i+:8] = watch.locked_data[8*(int'(paddr - start)+i)+:8];
      old_value = nb_tb_ref::extend(old_value, op.size, op.is_signed);
      expected  = amo_result(op.func, op.size, old_value, op.data);
      if (watch.inst.has_late && watch.inst.late_value != old_value)
        nb_tb_fail($sformatf("hart %0d: %s returned %h, its locked read %h", hart, op.describe(),
                             watch.inst.late_value, old_value));
      void'(graph.amo(hart, paddr, bytes, old_value, stored, op.aq, op.rl));
    end
    if (((stored ^ expected) & bytes_of) != '0)
      nb_tb_fail($sformatf("hart %0d: %s wrote %h, expected %h", hart, op.describe(),
                           stored & bytes_of, expected & bytes_of));
    for (int i = 0; i < bytes; i++) touched[paddr + i] = 1'b1;
  endfunction

  // Memory before and after the run, for every byte an op touched
  function bit check(bit mode, string name);
    bit ok;
    foreach (touched[a]) begin
      graph.set_initial(a, 1, nb_tb_mem::initial_byte(a));
      graph.set_final(a, 1, mem.read(a));
    end
    ok = graph.check(mode == `NB_MODE_TSO ? NB_GRAPH_TSO : NB_GRAPH_RVWMO, name);
    $display("graph: %0d ops, %0d bytes, %0d nodes, %0d edges, %0d open reads, %0d splits, %0d steps, %s",
             graph.history.size(), touched.num(), graph.last_nodes, graph.last_edges,
             graph.last_open, graph.last_splits, graph.last_steps,
             nb_tb_pick(ok, "acyclic", "FAILED"));
    return ok;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Progress of a hart's head op, seen at its L1D ports
// ----------------------------------------------------------------------------
typedef enum int {
  NB_HEAD_NONE,
  NB_HEAD_WAITING,
  NB_HEAD_READ_SENT,
  NB_HEAD_LOCKED,
  NB_HEAD_DEVICE_READ,
  NB_HEAD_WRITE_SENT,
  NB_HEAD_WRITE_DONE,
  NB_HEAD_LATE
} nb_tb_head_state_e;

class nb_tb_port_request;
  longint               cycle;
  bit [1:0]             kind;
  bit                   collect;
  bit [`NB_PA_W-1:0]    address;
  bit [`NB_LINE_W-1:0]  line;
  bit [511:0]           data;
  bit [63:0]            mask;
  bit                   unlock;
endclass

// The replay read and line-write requests are matched with their answers two
// cycles later. Only an LR, SC, AMO or IO load at the head of the ROB window is
// followed, because these ops alone reach the L1D from the head.
class nb_tb_head_watch;

  virtual nb_lsu_if     vif;
  nb_tb_rob             rob;
  nb_tb_pagemap         pagemap;

  nb_tb_inst            inst;
  bit [`NB_PA_W-1:0]    paddr;
  bit [63:0]            op_mask;
  nb_tb_port_request    reads[$];
  nb_tb_port_request    writes[$];

  // What the head op has done so far
  bit                   read_sent;
  bit                   locked;
  bit [`NB_PA_W-1:0]    locked_address;
  bit [127:0]           locked_data;
  bit                   device_read;
  bit                   write_sent;
  bit                   write_done;
  bit [63:0]            write_mask;
  bit [511:0]           write_data;

  // A lock granted to any locked read, until a done write unlocks it
  bit                   lock_held;

  function new(virtual nb_lsu_if vif, nb_tb_rob rob, nb_tb_pagemap pagemap);
    this.vif     = vif;
    this.rob     = rob;
    this.pagemap = pagemap;
    reset();
  endfunction

  static function bit head_op(nb_tb_op op);
    return !op.fault && (op.is_atomic() || (op.io && op.kind == `NB_OP_LOAD));
  endfunction

  static function string state_name(nb_tb_head_state_e state);
    case (state)
      NB_HEAD_NONE:        return "none";
      NB_HEAD_WAITING:     return "waiting";
      NB_HEAD_READ_SENT:   return "read sent";
      NB_HEAD_LOCKED:      return "locked";
      NB_HEAD_DEVICE_READ: return "device read";
      NB_HEAD_WRITE_SENT:  return "write sent";
      NB_HEAD_WRITE_DONE:  return "write done";
      default:             return "late result";
    endcase
  endfunction

  function string kind_name();
    if (inst == null) return "";
    case (inst.op.kind)
      `NB_OP_LR: return "LR";
      `NB_OP_SC: return "SC";
      `NB_OP_AMO: return "AMO";
      default: return "IO";
    endcase
  endfunction

  function void forget();
    read_sent   = 1'b0;
    locked      = 1'b0;
    device_read = 1'b0;
    write_sent  = 1'b0;
    write_done  = 1'b0;
  endfunction

  // Everything in flight is lost, as in the L1D model
  function void reset();
    inst      = null;
    lock_held = 1'b0;
    reads.delete();
    writes.delete();
    forget();
  endfunction

  function nb_tb_head_state_e state();
    if (inst == null) return NB_HEAD_NONE;
    if (inst.has_late) return NB_HEAD_LATE;
    if (write_done) return NB_HEAD_WRITE_DONE;
    if (write_sent) return NB_HEAD_WRITE_SENT;
    if (device_read) return NB_HEAD_DEVICE_READ;
    if (locked) return NB_HEAD_LOCKED;
    if (read_sent) return NB_HEAD_READ_SENT;
    return NB_HEAD_WAITING;
  endfunction

  function bit started();
    return state() > NB_HEAD_WAITING;
  endfunction

  function void follow_head();
    nb_tb_inst head;
    bit        io;
    bit [1:0]  fault;
    head = (rob.window.size() > 0) ? rob.window[0] : null;
    if (head != null && !head_op(head.op)) head = null;
    if (head == inst) return;
    inst = head;
    forget();
    if (inst == null) return;
    pagemap.translate(inst.op.vaddr(), paddr, io, fault);
    op_mask = ((64'(1) << inst.op.bytes()) - 64'(1)) << paddr[5:0];
  endfunction

  // Called at the end of every cycle out of reset, after the ROB model has sampled
  function void sample(longint cycle);
    nb_tb_port_request request;
    bit                to_head;
    follow_head();

    // Answers to the requests of two cycles ago
    while (reads.size() > 0 && reads[0].cycle + 2 < cycle) void'(reads.pop_front());
    if (reads.size() > 0 && reads[0].cycle + 2 == cycle) begin
      request = reads.pop_front();
      to_head = inst != null && request.address[`NB_PA_W-1:6] == paddr[`NB_PA_W-1:6];
      if (vif.m_l1rp_resp_valid && request.kind == `NB_RKIND_LOCKED &&
          vif.m_l1rp_resp_code == `NB_RESP_HIT)
        lock_held = 1'b1;
      if (vif.m_l1rp_resp_valid && to_head) begin
        if (request.kind == `NB_RKIND_LOCKED && vif.m_l1rp_resp_code == `NB_RESP_HIT &&
            inst.op.kind != `NB_OP_SC) begin
          locked         = 1'b1;
          locked_address = request.address;
          locked_data    = vif.m_l1rp_resp_data;
        end
        if (request.kind == `NB_RKIND_UNCACHED && !request.collect && inst.op.io &&
            vif.m_l1rp_resp_code inside {`NB_RESP_HIT, `NB_RESP_MISS})
          device_read = 1'b1;
      end
    end
    while (writes.size() > 0 && writes[0].cycle + 2 < cycle) void'(writes.pop_front());
    if (writes.size() > 0 && writes[0].cycle + 2 == cycle) begin
      request = writes.pop_front();
      if (vif.m_l1wr_resp_valid && vif.m_l1wr_resp_code == `NB_WRESP_DONE && request.unlock)
        lock_held = 1'b0;
      if (vif.m_l1wr_resp_valid && vif.m_l1wr_resp_code == `NB_WRESP_DONE && head_write(request)) begin
        write_done = 1'b1;
        write_mask = request.mask;
        write_data = request.data;
      end
    end

    // Requests of this cycle
    if (vif.m_l1rp_req_valid) begin
      request         = new();
      request.cycle   = cycle;
      request.kind    = vif.m_l1rp_req_kind;
      request.collect = vif.m_l1rp_req_mshr_valid;
      request.address = vif.m_l1rp_req_addr;
      reads.push_back(request);
      if (inst != null && request.address[`NB_PA_W-1:6] == paddr[`NB_PA_W-1:6] &&
          (request.kind == `NB_RKIND_LOCKED && inst.op.kind != `NB_OP_SC ||
           request.kind == `NB_RKIND_UNCACHED && inst.op.io && !request.collect))
        read_sent = 1'b1;
    end
    if (vif.m_l1wr_req_valid) begin
      request        = new();
      request.cycle  = cycle;
      request.line   = vif.m_l1wr_req_line;
      request.data   = vif.m_l1wr_req_data;
      request.mask   = vif.m_l1wr_req_mask;
      request.unlock = vif.m_l1wr_req_unlock;
      writes.push_back(request);
      if (head_write(request)) write_sent = 1'b1;
    end
  endfunction

  // The unlocking write of an SC or AMO carries bytes of its access
  function bit head_write(nb_tb_port_request request);
    return inst != null && inst.op.kind inside {`NB_OP_SC, `NB_OP_AMO} && request.unlock &&
           request.line == paddr[`NB_PA_W-1:6] && (request.mask & op_mask) != '0;
  endfunction

endclass
