// ============================================================================
// nb_tb_graph.svh : constraint-graph consistency checker for multi-hart runs
// ============================================================================

// ----------------------------------------------------------------------------
// Operation kinds, modes and fence sets
// ----------------------------------------------------------------------------
typedef enum int {
  NB_GRAPH_LOAD,
  NB_GRAPH_STORE,
  NB_GRAPH_AMO,
  NB_GRAPH_LR,
  NB_GRAPH_SC,
  NB_GRAPH_FENCE,
  NB_GRAPH_FENCE_TSO
} nb_tb_graph_kind_e;

typedef enum int {
  NB_GRAPH_RVWMO,
  NB_GRAPH_TSO
} nb_tb_graph_mode_e;

// FENCE encoding order, I O R W from bit 3 down
localparam bit [3:0] NB_GRAPH_SET_W  = 4'b0001;
localparam bit [3:0] NB_GRAPH_SET_R  = 4'b0010;
localparam bit [3:0] NB_GRAPH_SET_O  = 4'b0100;
localparam bit [3:0] NB_GRAPH_SET_I  = 4'b1000;
localparam bit [3:0] NB_GRAPH_SET_RW = 4'b0011;

// ----------------------------------------------------------------------------
// One committed memory operation
// ----------------------------------------------------------------------------
class nb_tb_graph_op;

  nb_tb_graph_kind_e kind;
  int                hart;
  int                index;
  longint unsigned   address;
  int                size;
  bit [63:0]         load_value;
  bit [63:0]         store_value;
  bit                success;
  bit                aq;
  bit                rl;
  bit [3:0]          pred;
  bit [3:0]          succ;
  bit                io;

  function bit reads();
    return kind inside {NB_GRAPH_LOAD, NB_GRAPH_LR, NB_GRAPH_AMO};
  endfunction

  function bit writes();
    return (kind inside {NB_GRAPH_STORE, NB_GRAPH_AMO}) || (kind == NB_GRAPH_SC && success);
  endfunction

  function bit covers(longint unsigned byte_address);
    return byte_address >= address && byte_address < address + longint'(size);
  endfunction

  function byte unsigned load_byte(longint unsigned byte_address);
    return load_value[8 * int'(byte_address - address) +: 8];
  endfunction

  function byte unsigned store_byte(longint unsigned byte_address);
    return store_value[8 * int'(byte_address - address) +: 8];
  endfunction

  static function string pick(bit condition, string when_set, string when_clear);
    if (condition) return when_set;
    return when_clear;
  endfunction

  static function string set_name(bit [3:0] set);
    string text;
    text = "";
    if (set[3]) text = {text, "i"};
    if (set[2]) text = {text, "o"};
    if (set[1]) text = {text, "r"};
    if (set[0]) text = {text, "w"};
    return text;
  endfunction

  function string describe();
    string text;
    string annotation;
    annotation = {pick(aq, ".aq", ""), pick(rl, ".rl", "")};
    case (kind)
      NB_GRAPH_LOAD:      text = $sformatf("ld [%0h]+%0d -> %0h", address, size, load_value);
      NB_GRAPH_STORE:     text = $sformatf("st [%0h]+%0d <- %0h", address, size, store_value);
      NB_GRAPH_AMO:       text = $sformatf("amo%s [%0h]+%0d %0h -> %0h", annotation, address, size,
                                           load_value, store_value);
      NB_GRAPH_LR:        text = $sformatf("lr%s [%0h]+%0d -> %0h", annotation, address, size, load_value);
      NB_GRAPH_SC:        text = $sformatf("sc%s [%0h]+%0d <- %0h %s", annotation, address, size,
                                           store_value, pick(success, "ok", "failed"));
      NB_GRAPH_FENCE:     text = $sformatf("fence %s,%s", set_name(pred), set_name(succ));
      NB_GRAPH_FENCE_TSO: text = "fence.tso";
      default:            text = "?";
    endcase
    return $sformatf("hart %0d #%0d %s%s", hart, index, text, pick(io, " io", ""));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Checker
// ----------------------------------------------------------------------------
// Every byte is a location of its own, so accesses of any size and alignment
// mix freely. Coherence is a relation between whole stores, because the
// global memory order is one order of operations; it is kept once per pair of
// overlapping stores and applied on every byte they share.
class nb_tb_graph;

  localparam int INIT       = -1;
  localparam int UNBOUND    = -2;

  localparam int NODE_OP    = 0;
  localparam int NODE_FENCE = 1;
  localparam int NODE_GATE  = 2;
  localparam int NODE_FINAL = 3;

  localparam int EDGE_PPO   = 0;
  localparam int EDGE_RF    = 1;
  localparam int EDGE_CO    = 2;
  localparam int EDGE_FR    = 3;

  localparam longint unsigned BYTE_MASK = 64'h0000_FFFF_FFFF_FFFF;

  // Knobs
  int unsigned       search_budget = 20000;
  bit                bind_latest   = 0;
  bit                quiet         = 0;

  // History
  nb_tb_graph_op     history[$];
  int                hart_length[int];
  byte unsigned      initial_bytes[longint unsigned];
  byte unsigned      final_bytes[longint unsigned];

  // Result of the last check
  string             failure;
  string             failure_cycle[$];
  int unsigned       last_nodes;
  int unsigned       last_edges;
  int unsigned       last_steps;
  int unsigned       last_open;
  int unsigned       last_splits;

  // Nodes
  protected bit                  tso;
  protected int                  node_type[$];
  protected int                  node_op[$];
  protected bit                  node_store[$];
  protected string               node_label[$];
  protected int                  op_node[$];
  protected int                  final_node;

  // Edges, static part first, then binding, then coherence
  protected int                  edge_from[$];
  protected int                  edge_to[$];
  protected int                  edge_kind[$];
  protected int                  static_mark;
  protected int                  binding_mark;
  protected bit                  edge_seen[longint];

  // Locations and per-hart order state
  protected int                  location_stores[longint unsigned][$];
  protected int                  last_store_at[longint];
  protected int                  loads_since[longint][$];
  protected int                  hart_byte_ops[longint][$];
  protected int                  prior_store[longint];
  protected int                  gate_in[int];
  protected int                  gate_out[int];
  protected int                  since_gate[int][$];
  protected int                  last_load[int];
  protected int                  last_store[int];
  protected int                  last_rcsc[int];
  protected int                  pending_lr[int];
  protected int                  pair_lr[$];
  protected int                  pair_sc[$];
  protected int                  store_pair_a[$];
  protected int                  store_pair_b[$];

  // Read segments: bytes of one reader that share their candidate stores
  protected int                  segment_node[$];
  protected int                  segment_byte_first[$];
  protected int                  segment_byte_count[$];
  protected longint unsigned     segment_bytes[$];
  protected int                  segment_candidate_first[$];
  protected int                  segment_candidate_count[$];
  protected int                  segment_candidates[$];
  protected int                  segment_choice[$];
  protected bit                  segment_bound[$];
  protected int                  byte_segment[longint];
  protected int                  open_segments[$];

  // Binding products
  protected int                  readers_node[int][$];
  protected longint unsigned     readers_byte[int][$];
  protected int                  binding_co_a[$];
  protected int                  binding_co_b[$];

  // Coherence facts
  protected int                  co_a[$];
  protected int                  co_b[$];
  protected bit                  co_known[longint];
  protected bit                  co_lean[$];
  protected int                  fact_edge_owner[$];
  protected int                  fact_edge_from[$];
  protected int                  fact_edge_to[$];
  protected int                  fact_edge_kind[$];

  // Graph views
  protected int                  csr_start[];
  protected int                  csr_target[];
  protected int                  order[];
  protected int                  position[];
  protected longint unsigned     reach[];
  protected int                  words;
  protected int                  pending[longint];
  protected int                  current[longint];
  protected int                  conflict_first;
  protected int                  conflict_second;
  protected int unsigned         budget;
  protected bit                  budget_hit;

  // ==========================================================================
  // History entry
  // ==========================================================================
  function void clear();
    history.delete();
    hart_length.delete();
    initial_bytes.delete();
    final_bytes.delete();
  endfunction

  function nb_tb_graph_op add(nb_tb_graph_kind_e kind, int hart, longint unsigned address, int size,
                              bit [63:0] load_value, bit [63:0] store_value);
    nb_tb_graph_op op;
    op             = new();
    op.kind        = kind;
    op.hart        = hart;
    op.address     = address & BYTE_MASK;
    op.size        = size;
    op.load_value  = load_value;
    op.store_value = store_value;
    op.success     = 1'b1;
    if (!hart_length.exists(hart)) hart_length[hart] = 0;
    op.index       = hart_length[hart];
    hart_length[hart]++;
    history.push_back(op);
    return op;
  endfunction

  // An operation taken back before the check, such as a store that a reset lost, leaves no
  // node and no edge. The indices of the others keep their gaps.
  function bit remove(nb_tb_graph_op op);
    foreach (history[i])
      if (history[i] == op) begin
        history.delete(i);
        return 1'b1;
      end
    return 1'b0;
  endfunction

  function nb_tb_graph_op load(int hart, longint unsigned address, int size, bit [63:0] value);
    return add(NB_GRAPH_LOAD, hart, address, size, value, '0);
  endfunction

  function nb_tb_graph_op store(int hart, longint unsigned address, int size, bit [63:0] value);
    return add(NB_GRAPH_STORE, hart, address, size, '0, value);
  endfunction

  function nb_tb_graph_op amo(int hart, longint unsigned address, int size, bit [63:0] old_value,
                              bit [63:0] new_value, bit aq = 0, bit rl = 0);
    nb_tb_graph_op op;
    op    = add(NB_GRAPH_AMO, hart, address, size, old_value, new_value);
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  function nb_tb_graph_op lr(int hart, longint unsigned address, int size, bit [63:0] value,
                             bit aq = 0, bit rl = 0);
    nb_tb_graph_op op;
    op    = add(NB_GRAPH_LR, hart, address, size, value, '0);
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  function nb_tb_graph_op sc(int hart, longint unsigned address, int size, bit [63:0] value,
                             bit success, bit aq = 0, bit rl = 0);
    nb_tb_graph_op op;
    op         = add(NB_GRAPH_SC, hart, address, size, '0, value);
    op.success = success;
    op.aq      = aq;
    op.rl      = rl;
    return op;
  endfunction

  function nb_tb_graph_op fence(int hart, bit [3:0] pred, bit [3:0] succ);
    nb_tb_graph_op op;
    op      = add(NB_GRAPH_FENCE, hart, 0, 0, '0, '0);
    op.pred = pred;
    op.succ = succ;
    return op;
  endfunction

  function nb_tb_graph_op fence_tso(int hart);
    return add(NB_GRAPH_FENCE_TSO, hart, 0, 0, '0, '0);
  endfunction

  // Untouched bytes start at zero
  function void set_initial(longint unsigned address, int size, bit [63:0] value);
    for (int i = 0; i < size; i++) initial_bytes[byte_at(address, i)] = value[8 * i +: 8];
  endfunction

  function void set_final(longint unsigned address, int size, bit [63:0] value);
    for (int i = 0; i < size; i++) final_bytes[byte_at(address, i)] = value[8 * i +: 8];
  endfunction

  static function longint unsigned byte_at(longint unsigned start, int offset);
    return (start + longint'(offset)) & BYTE_MASK;
  endfunction

  function byte unsigned initial_byte(longint unsigned byte_address);
    return initial_bytes.exists(byte_address) ? initial_bytes[byte_address] : 8'h00;
  endfunction

  // ==========================================================================
  // Check
  // ==========================================================================
  function bit check(nb_tb_graph_mode_e mode, string name = "history");
    bit ok;
    tso         = (mode == NB_GRAPH_TSO);
    failure     = "";
    budget      = search_budget;
    budget_hit  = 1'b0;
    last_splits = 0;
    failure_cycle.delete();
    reset_state();

    build_nodes();
    build_order();
    if (failure == "") build_segments();

    ok = 1'b0;
    if (failure == "") begin
      ok = bind_search(0);
      if (!ok && budget_hit)
        failure = $sformatf("search budget of %0d steps exhausted before a verdict", search_budget);
      else if (!ok)
        failure = pick(open_segments.size() == 0, "cycle in the constraint graph",
                       "every read-from candidate leaves a cycle");
    end

    last_nodes = node_type.size();
    last_edges = edge_from.size();
    last_steps = search_budget - budget;
    last_open  = open_segments.size();
    if (!ok && !quiet) report(mode, name);
    return ok;
  endfunction

  function void report(nb_tb_graph_mode_e mode, string name);
    $display("graph check %s (%s): %s", name, mode_name(mode), failure);
    foreach (failure_cycle[i]) $display("  %s", failure_cycle[i]);
  endfunction

  protected function void reset_state();
    node_type.delete();
    node_op.delete();
    node_store.delete();
    node_label.delete();
    op_node.delete();
    final_node = -1;
    edge_from.delete();
    edge_to.delete();
    edge_kind.delete();
    edge_seen.delete();
    static_mark  = 0;
    binding_mark = 0;
    location_stores.delete();
    last_store_at.delete();
    loads_since.delete();
    hart_byte_ops.delete();
    prior_store.delete();
    gate_in.delete();
    gate_out.delete();
    since_gate.delete();
    last_load.delete();
    last_store.delete();
    last_rcsc.delete();
    pending_lr.delete();
    pair_lr.delete();
    pair_sc.delete();
    store_pair_a.delete();
    store_pair_b.delete();
    segment_node.delete();
    segment_byte_first.delete();
    segment_byte_count.delete();
    segment_bytes.delete();
    segment_candidate_first.delete();
    segment_candidate_count.delete();
    segment_candidates.delete();
    segment_choice.delete();
    segment_bound.delete();
    byte_segment.delete();
    open_segments.delete();
    co_a.delete();
    co_b.delete();
    co_known.delete();
    co_lean.delete();
    fact_edge_owner.delete();
    fact_edge_from.delete();
    fact_edge_to.delete();
    fact_edge_kind.delete();
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  protected function longint byte_key(int owner, longint unsigned byte_address);
    return (longint'(owner) << 48) | longint'(byte_address & BYTE_MASK);
  endfunction

  protected function longint pair_key(int a, int b);
    return (longint'(a) << 32) | longint'(b);
  endfunction

  protected function int new_node(int kind, int op_index, string label);
    node_type.push_back(kind);
    node_op.push_back(op_index);
    if (kind == NODE_OP) node_store.push_back(history[op_index].writes());
    else                 node_store.push_back(1'b0);
    node_label.push_back(label);
    return node_type.size() - 1;
  endfunction

  protected function nb_tb_graph_op op_of(int node);
    return history[node_op[node]];
  endfunction

  protected function bit node_writes(int node);
    return node_store[node];
  endfunction

  protected function void add_edge(int from, int to, int kind);
    longint key;
    if (from < 0 || to < 0 || from == to) return;
    key = pair_key(from, to);
    if (edge_seen.exists(key)) return;
    edge_seen[key] = 1'b1;
    edge_from.push_back(from);
    edge_to.push_back(to);
    edge_kind.push_back(kind);
  endfunction

  // Drops every edge past mark, with its dedup entry
  protected function void truncate_edges(int mark);
    while (edge_from.size() > mark) begin
      if (edge_from.size() <= binding_mark)
        edge_seen.delete(pair_key(edge_from[edge_from.size() - 1], edge_to[edge_to.size() - 1]));
      void'(edge_from.pop_back());
      void'(edge_to.pop_back());
      void'(edge_kind.pop_back());
    end
  endfunction

  protected function bit spend();
    if (budget == 0) begin
      budget_hit = 1'b1;
      return 1'b0;
    end
    budget--;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Nodes and locations
  // ==========================================================================
  protected function void build_nodes();
    foreach (history[i]) begin
      nb_tb_graph_op op;
      int            node;
      op   = history[i];
      node = -1;
      if (op.reads() || op.writes()) begin
        node = new_node(NODE_OP, i, "");
        if (op.writes())
          for (int b = 0; b < op.size; b++) location_stores[byte_at(op.address, b)].push_back(node);
      end
      op_node.push_back(node);
    end

    // Final memory acts as one more reader, after everything
    if (final_bytes.num() > 0) begin
      final_node = new_node(NODE_FINAL, -1, "final memory");
      foreach (node_type[n]) if (node_writes(n)) add_edge(n, final_node, EDGE_PPO);
    end

    // Pairs of overlapping stores, each once
    begin
      bit seen[longint];
      foreach (location_stores[x]) begin
        for (int j = 0; j < location_stores[x].size(); j++)
          for (int k = j + 1; k < location_stores[x].size(); k++) begin
            int a;
            int b;
            a = location_stores[x][j];
            b = location_stores[x][k];
            if (!seen.exists(pair_key(a, b))) begin
              seen[pair_key(a, b)] = 1'b1;
              store_pair_a.push_back(a);
              store_pair_b.push_back(b);
            end
          end
      end
    end
  endfunction

  // ==========================================================================
  // Preserved program order
  // ==========================================================================
  // Rules that need dependency information (RVWMO rules 9 to 13) are not
  // applied, because a commit stream carries none. Fences and annotations use
  // gate nodes: an in-gate collects every earlier op of one class and an
  // out-gate fans out to every later op of one class, so the edge count stays
  // linear in the history length.
  protected function int class_key(int hart, int cls);
    return hart * 4 + cls;
  endfunction

  protected function bit [3:0] classes_of(nb_tb_graph_op op);
    bit [3:0] set;
    set = '0;
    if (op.reads())  set |= op.io ? NB_GRAPH_SET_I : NB_GRAPH_SET_R;
    if (op.writes()) set |= op.io ? NB_GRAPH_SET_O : NB_GRAPH_SET_W;
    return set;
  endfunction

  protected function int gate_before(int hart, int cls);
    int key;
    int gate;
    key = class_key(hart, cls);
    if (!since_gate.exists(key) || since_gate[key].size() == 0)
      return gate_in.exists(key) ? gate_in[key] : -1;
    gate = new_node(NODE_GATE, -1, $sformatf("hart %0d gate before", hart));
    for (int i = 0; i < since_gate[key].size(); i++) add_edge(since_gate[key][i], gate, EDGE_PPO);
    if (gate_in.exists(key)) add_edge(gate_in[key], gate, EDGE_PPO);
    gate_in[key] = gate;
    since_gate[key].delete();
    return gate;
  endfunction

  protected function void open_after(int hart, int cls, int source);
    int key;
    int gate;
    key  = class_key(hart, cls);
    gate = new_node(NODE_GATE, -1, $sformatf("hart %0d gate after", hart));
    add_edge(source, gate, EDGE_PPO);
    if (gate_out.exists(key)) add_edge(gate_out[key], gate, EDGE_PPO);
    gate_out[key] = gate;
  endfunction

  protected function void add_fence(int hart, bit [3:0] pred, bit [3:0] succ, string label);
    int node;
    node = new_node(NODE_FENCE, -1, label);
    for (int c = 0; c < 4; c++)
      if (pred[c]) add_edge(gate_before(hart, c), node, EDGE_PPO);
    for (int c = 0; c < 4; c++)
      if (succ[c]) open_after(hart, c, node);
  endfunction

  protected function void build_order();
    foreach (history[i]) begin
      nb_tb_graph_op op;
      int            h;
      int            n;
      bit [3:0]      cls;
      bit            acquires;
      bit            releases;
      op = history[i];
      h  = op.hart;
      n  = op_node[i];

      if (op.kind == NB_GRAPH_FENCE) begin
        add_fence(h, op.pred, op.succ, op.describe());
        continue;
      end
      if (op.kind == NB_GRAPH_FENCE_TSO) begin
        add_fence(h, NB_GRAPH_SET_R, NB_GRAPH_SET_RW, {op.describe(), " r,rw"});
        add_fence(h, NB_GRAPH_SET_W, NB_GRAPH_SET_W, {op.describe(), " w,w"});
        continue;
      end
      if (op.kind == NB_GRAPH_SC && !op.success) begin
        pending_lr[h] = -1;
        continue;
      end

      cls      = classes_of(op);
      acquires = op.aq || (tso && op.kind == NB_GRAPH_AMO);
      releases = op.rl || (tso && op.kind == NB_GRAPH_AMO);

      // Fences and acquires before this op
      for (int c = 0; c < 4; c++)
        if (cls[c] && gate_out.exists(class_key(h, c))) add_edge(gate_out[class_key(h, c)], n, EDGE_PPO);

      // Release: every earlier op
      if (releases)
        for (int c = 0; c < 4; c++) add_edge(gate_before(h, c), n, EDGE_PPO);

      // Both RCsc annotated
      if (acquires || releases) begin
        if (last_rcsc.exists(h)) add_edge(last_rcsc[h], n, EDGE_PPO);
        last_rcsc[h] = n;
      end

      // TSO: every pair except store then load
      if (tso) begin
        if (last_load.exists(h)) add_edge(last_load[h], n, EDGE_PPO);
        if (op.writes() && last_store.exists(h)) add_edge(last_store[h], n, EDGE_PPO);
      end

      // Same address, younger op is a store
      if (op.writes())
        for (int b = 0; b < op.size; b++) begin
          longint key;
          key = byte_key(h, byte_at(op.address, b));
          if (last_store_at.exists(key)) add_edge(last_store_at[key], n, EDGE_PPO);
          if (loads_since.exists(key))
            for (int j = 0; j < loads_since[key].size(); j++) add_edge(loads_since[key][j], n, EDGE_PPO);
        end

      // LR and SC pairing
      if (op.kind == NB_GRAPH_SC) begin
        if (!pending_lr.exists(h) || pending_lr[h] < 0) begin
          failure = $sformatf("successful SC without a paired LR: %s", op.describe());
          return;
        end
        add_edge(pending_lr[h], n, EDGE_PPO);
        pair_lr.push_back(pending_lr[h]);
        pair_sc.push_back(n);
        pending_lr[h] = -1;
      end

      // Bookkeeping for later ops
      for (int c = 0; c < 4; c++) if (cls[c]) since_gate[class_key(h, c)].push_back(n);
      for (int b = 0; b < op.size; b++) begin
        longint key;
        key = byte_key(h, byte_at(op.address, b));
        if (op.reads())
          prior_store[byte_key(n, byte_at(op.address, b))] = last_store_at.exists(key) ? last_store_at[key]
                                                                                       : -1;
        hart_byte_ops[key].push_back(n);
        if (op.writes()) begin
          last_store_at[key] = n;
          loads_since[key].delete();
        end else begin
          loads_since[key].push_back(n);
        end
      end
      if (tso) begin
        if (op.reads())  last_load[h]  = n;
        if (op.writes()) last_store[h] = n;
      end
      if (op.kind == NB_GRAPH_LR) pending_lr[h] = n;

      // Acquire: every later op
      if (acquires)
        for (int c = 0; c < 4; c++) open_after(h, c, n);
    end
    static_mark = edge_from.size();
  endfunction

  // ==========================================================================
  // Read-from candidates
  // ==========================================================================
  // A byte may read a store of another hart, or the latest earlier store of
  // its own hart, or the initial value when its own hart has not written the
  // byte. Any other own store is out of reach, so it is never offered.
  protected function void build_segments();
    foreach (node_type[n]) begin
      longint unsigned bytes[$];
      string           group_keys[$];
      int              group_first[$];
      bytes.delete();
      group_keys.delete();
      group_first.delete();
      if (node_type[n] == NODE_OP && !op_of(n).reads()) continue;
      if (node_type[n] != NODE_OP && node_type[n] != NODE_FINAL) continue;

      if (node_type[n] == NODE_FINAL) foreach (final_bytes[x]) bytes.push_back(x);
      else for (int b = 0; b < op_of(n).size; b++) bytes.push_back(byte_at(op_of(n).address, b));

      foreach (bytes[j]) begin
        longint unsigned x;
        int              candidates[$];
        string           key;
        int              segment;
        byte unsigned    value;
        int              prior;
        candidates.delete();
        x     = bytes[j];
        prior = -1;
        if (node_type[n] == NODE_FINAL) begin
          value = final_bytes[x];
        end else begin
          value = op_of(n).load_byte(x);
          prior = prior_store[byte_key(n, x)];
        end

        if (location_stores.exists(x))
          for (int k = 0; k < location_stores[x].size(); k++) begin
            int s;
            s = location_stores[x][k];
            if (s == n) continue;
            if (node_type[n] == NODE_OP && op_of(s).hart == op_of(n).hart && s != prior) continue;
            if (op_of(s).store_byte(x) == value && consistent(n, s, x)) candidates.push_back(s);
          end
        if (prior < 0 && initial_byte(x) == value && consistent(n, INIT, x)) candidates.push_back(INIT);

        if (candidates.size() == 0) begin
          failure = $sformatf("no store wrote byte %0h = %0h read by %s", x, value, node_name(n));
          return;
        end

        key = "";
        foreach (candidates[k]) key = {key, $sformatf("%0d,", candidates[k])};
        segment = -1;
        foreach (group_keys[g]) if (group_keys[g] == key) segment = group_first[g];
        if (segment < 0) begin
          segment = segment_node.size();
          group_keys.push_back(key);
          group_first.push_back(segment);
          segment_node.push_back(n);
          segment_byte_first.push_back(-1);
          segment_byte_count.push_back(0);
          segment_candidate_first.push_back(segment_candidates.size());
          segment_candidate_count.push_back(candidates.size());
          foreach (candidates[k]) segment_candidates.push_back(candidates[k]);
          segment_choice.push_back(candidates[0]);
          segment_bound.push_back(candidates.size() == 1);
          if (candidates.size() > 1) open_segments.push_back(segment);
        end
        byte_segment[byte_key(n, x)] = segment;
      end
    end

    // Bytes of each segment, stored contiguously
    foreach (segment_node[s]) begin
      int n;
      n = segment_node[s];
      segment_byte_first[s] = segment_bytes.size();
      if (node_type[n] == NODE_FINAL) begin
        foreach (final_bytes[x])
          if (byte_segment[byte_key(n, x)] == s) segment_bytes.push_back(x);
      end else begin
        for (int b = 0; b < op_of(n).size; b++) begin
          longint unsigned x;
          x = byte_at(op_of(n).address, b);
          if (byte_segment[byte_key(n, x)] == s) segment_bytes.push_back(x);
        end
      end
      segment_byte_count[s] = segment_bytes.size() - segment_byte_first[s];
    end
  endfunction

  protected function bit reader_has(int n, longint unsigned y, output byte unsigned value);
    value = 8'h00;
    if (node_type[n] == NODE_FINAL) begin
      if (!final_bytes.exists(y)) return 1'b0;
      value = final_bytes[y];
      return 1'b1;
    end
    if (!op_of(n).covers(y)) return 1'b0;
    value = op_of(n).load_byte(y);
    return 1'b1;
  endfunction

  // A reader that takes byte x from s but differs from s on another shared
  // byte y must take y from a store that overwrote y and not x. Without such
  // a store, s cannot be the source of x, which keeps restored and chance
  // byte values out of the search.
  protected function bit consistent(int n, int s, longint unsigned x);
    longint unsigned start;
    int              span;
    if (s == INIT && node_type[n] == NODE_FINAL) return 1'b1;
    if (s == INIT) begin
      start = op_of(n).address;
      span  = op_of(n).size;
    end else begin
      start = op_of(s).address;
      span  = op_of(s).size;
    end
    for (int b = 0; b < span; b++) begin
      longint unsigned y;
      byte unsigned    value;
      byte unsigned    written;
      bit              found;
      y = byte_at(start, b);
      if (y == x || !reader_has(n, y, value)) continue;
      written = (s == INIT) ? initial_byte(y) : op_of(s).store_byte(y);
      if (written == value) continue;
      found = 1'b0;
      if (location_stores.exists(y))
        for (int k = 0; k < location_stores[y].size(); k++) begin
          int t;
          t = location_stores[y][k];
          if (t != s && t != n && !op_of(t).covers(x) && op_of(t).store_byte(y) == value) found = 1'b1;
        end
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  protected function int source_of(int node, longint unsigned byte_address);
    int segment;
    segment = byte_segment[byte_key(node, byte_address)];
    return segment_bound[segment] ? segment_choice[segment] : UNBOUND;
  endfunction

  // ==========================================================================
  // Binding search
  // ==========================================================================
  // Only bytes whose value more than one store could have written are open.
  // Each open segment is bound in turn, and a partial binding whose edges
  // already close a cycle is dropped, so the search stays small unless many
  // restored values meet.
  protected function bit bind_search(int depth);
    int segment;
    int first;
    int count;
    if (depth == open_segments.size()) begin
      bind_edges();
      return coherence_search();
    end

    segment = open_segments[depth];
    first   = segment_candidate_first[segment];
    count   = segment_candidate_count[segment];

    // Naive mode: the last store candidate only
    if (bind_latest) begin
      int choice;
      choice = segment_candidates[first];
      for (int k = 0; k < count; k++)
        if (segment_candidates[first + k] > choice) choice = segment_candidates[first + k];
      segment_choice[segment] = choice;
      segment_bound[segment]  = 1'b1;
      return bind_search(depth + 1);
    end

    for (int k = 0; k < count; k++) begin
      if (!spend()) return 1'b0;
      segment_choice[segment] = segment_candidates[first + k];
      segment_bound[segment]  = 1'b1;
      bind_edges();
      load_binding_coherence();
      if (rebuild() && bind_search(depth + 1)) return 1'b1;
    end
    segment_bound[segment] = 1'b0;
    return 1'b0;
  endfunction

  // Read-from, from-read of the initial value, RVWMO rules 2 and 3, and the
  // load value rule for a byte forwarded from the hart's own store
  protected function void bind_edges();
    truncate_edges(static_mark);
    readers_node.delete();
    readers_byte.delete();
    binding_co_a.delete();
    binding_co_b.delete();

    foreach (segment_node[s]) begin
      int L;
      int source;
      if (!segment_bound[s]) continue;
      L      = segment_node[s];
      source = segment_choice[s];

      if (source != INIT && needs_read_edge(source, L)) add_edge(source, L, EDGE_RF);

      for (int j = 0; j < segment_byte_count[s]; j++) begin
        longint unsigned x;
        x = segment_bytes[segment_byte_first[s] + j];
        if (source == INIT) begin
          if (location_stores.exists(x))
            for (int k = 0; k < location_stores[x].size(); k++) add_edge(L, location_stores[x][k], EDGE_FR);
        end else begin
          readers_node[source].push_back(L);
          readers_byte[source].push_back(x);
        end
        if (node_type[L] == NODE_OP) begin
          int prior;
          prior = prior_store[byte_key(L, x)];
          if (prior >= 0 && prior != source) begin
            binding_co_a.push_back(prior);
            binding_co_b.push_back(source);
          end
        end
      end
    end

    if (!tso) add_load_pairs();
    binding_mark = edge_from.size();
  endfunction

  // A forwarded byte from a plain store of the same hart adds no global edge
  protected function bit needs_read_edge(int source, int reader);
    nb_tb_graph_op store_op;
    if (node_type[reader] != NODE_OP) return 1'b1;
    store_op = op_of(source);
    if (store_op.hart != op_of(reader).hart) return 1'b1;
    return store_op.kind inside {NB_GRAPH_AMO, NB_GRAPH_SC};
  endfunction

  // RVWMO rule 2: loads of one byte with no own store between them that read
  // different stores. An edge is left out when two loads in between read two
  // other stores, because a path through them already orders the pair.
  protected function void add_load_pairs();
    foreach (hart_byte_ops[key]) begin
      longint unsigned x;
      int              recent[$];
      int              recent_source[$];
      recent.delete();
      recent_source.delete();
      x = longint'(key) & BYTE_MASK;
      for (int j = 0; j < hart_byte_ops[key].size(); j++) begin
        int n;
        int source;
        int others[$];
        others.delete();
        n = hart_byte_ops[key][j];
        if (op_of(n).writes()) begin
          recent.delete();
          recent_source.delete();
          continue;
        end
        source = source_of(n, x);
        if (source == UNBOUND) continue;
        for (int i = recent.size() - 1; i >= 0; i--) begin
          if (others.size() >= 2) break;
          if (recent_source[i] != source) begin
            bit known;
            add_edge(recent[i], n, EDGE_PPO);
            known = 1'b0;
            foreach (others[o]) if (others[o] == recent_source[i]) known = 1'b1;
            if (!known) others.push_back(recent_source[i]);
          end
        end
        recent.push_back(n);
        recent_source.push_back(source);
      end
    end
  endfunction

  protected function void load_binding_coherence();
    truncate_coherence(0);
    foreach (binding_co_a[i]) void'(add_coherence(binding_co_a[i], binding_co_b[i], 1'b0));
  endfunction

  // ==========================================================================
  // Coherence search
  // ==========================================================================
  // Coherence is first derived: a store that reaches another store, or a
  // reader of another store's value, comes first. Pairs still free then
  // follow one global memory order built greedily. Only when that order gets
  // stuck, or does not derive cleanly, is a pair split and both orders
  // searched, starting with the pair the greedy order stuck on.
  protected function bit coherence_search();
    load_binding_coherence();
    return coherence_branch();
  endfunction

  protected function void free_pairs(ref int free_a[$], ref int free_b[$]);
    free_a.delete();
    free_b.delete();
    foreach (store_pair_a[i])
      if (!co_known.exists(pair_key(store_pair_a[i], store_pair_b[i])) &&
          !co_known.exists(pair_key(store_pair_b[i], store_pair_a[i]))) begin
        free_a.push_back(store_pair_a[i]);
        free_b.push_back(store_pair_b[i]);
      end
  endfunction

  // Topological position of a store's last reader, or of the store itself
  protected function void last_reader_rank(ref int rank[]);
    rank = new[node_type.size()];
    foreach (rank[v]) rank[v] = position[v];
    foreach (readers_node[s])
      for (int j = 0; j < readers_node[s].size(); j++) begin
        int L;
        L = readers_node[s][j];
        if (node_type[L] == NODE_OP && position[L] > rank[s]) rank[s] = position[L];
      end
  endfunction

  protected function bit coherence_branch();
    int free_a[$];
    int free_b[$];
    int rank[];
    int mark;
    int a;
    int b;

    if (!spend()) return 1'b0;
    if (!saturate()) return 1'b0;
    free_pairs(free_a, free_b);
    if (free_a.size() == 0) return 1'b1;
    last_reader_rank(rank);

    mark           = co_a.size();
    conflict_first = -1;
    if (complete_greedy()) return 1'b1;
    truncate_coherence(mark);
    if (budget_hit) return 1'b0;

    // Split the pair the greedy order stuck on, or else the first free one
    last_splits++;
    a = free_a[0];
    b = free_b[0];
    if (rank[b] < rank[a]) begin
      a = free_b[0];
      b = free_a[0];
    end
    if (conflict_first >= 0 &&
        !co_known.exists(pair_key(conflict_first, conflict_second)) &&
        !co_known.exists(pair_key(conflict_second, conflict_first))) begin
      a = conflict_first;
      b = conflict_second;
    end
    void'(add_coherence(a, b, 1'b0));
    if (coherence_branch()) return 1'b1;
    truncate_coherence(mark);
    void'(add_coherence(b, a, 1'b0));
    if (coherence_branch()) return 1'b1;
    truncate_coherence(mark);
    return 1'b0;
  endfunction

  // Builds one global memory order by hand: every node goes as soon as it is
  // ready, except that a store waits while the value it would overwrite
  // still has a reader to come. Free pairs then follow that order.
  protected function bit complete_greedy();
    int          free_a[$];
    int          free_b[$];
    int          in_degree[];
    int          emitted[];
    int          ready[$];
    int          stores[$];
    int          count;
    int          head;

    count     = node_type.size();
    in_degree = new[count];
    emitted   = new[count];
    pending.delete();
    current.delete();
    foreach (csr_target[e]) in_degree[csr_target[e]]++;
    foreach (readers_node[s])
      for (int j = 0; j < readers_node[s].size(); j++) begin
        longint key;
        key = byte_key(s, readers_byte[s][j]);
        if (!pending.exists(key)) pending[key] = 0;
        pending[key]++;
      end
    for (int v = 0; v < count; v++)
      if (in_degree[v] == 0) begin
        if (node_store[v]) stores.push_back(v);
        else               ready.push_back(v);
      end

    head = 0;
    while (ready.size() > 0 || stores.size() > 0) begin
      int v;
      if (ready.size() > 0) begin
        v = ready.pop_front();
      end else begin
        int pick;
        int best;
        pick = 0;
        best = -1;
        foreach (stores[i])
          if (store_is_safe(stores[i])) begin
            int waiting;
            waiting = readers_left(stores[i]);
            if (best < 0 || waiting < best) begin
              pick = i;
              best = waiting;
            end
          end
        if (best < 0 && conflict_first < 0) note_conflict(stores[0]);
        v = stores[pick];
        stores.delete(pick);
      end
      emitted[v] = head;
      head++;

      // A store takes its bytes, a reader releases the value it read
      if (node_store[v])
        for (int b = 0; b < op_of(v).size; b++) current[byte_at(op_of(v).address, b)] = v;
      release_reads(v);

      for (int e = csr_start[v]; e < csr_start[v + 1]; e++) begin
        int w;
        w = csr_target[e];
        in_degree[w]--;
        if (in_degree[w] == 0) begin
          if (node_store[w]) stores.push_back(w);
          else               ready.push_back(w);
        end
      end
    end

    free_pairs(free_a, free_b);
    foreach (free_a[i]) begin
      if (emitted[free_a[i]] < emitted[free_b[i]]) void'(add_coherence(free_a[i], free_b[i], 1'b0));
      else                                         void'(add_coherence(free_b[i], free_a[i], 1'b0));
    end
    if (!spend()) return 1'b0;
    return saturate();
  endfunction

  protected function bit store_is_safe(int store);
    nb_tb_graph_op op;
    op = op_of(store);
    for (int b = 0; b < op.size; b++) begin
      longint unsigned x;
      longint          key;
      int              waiting;
      x = byte_at(op.address, b);
      if (!current.exists(x)) continue;
      key     = byte_key(current[x], x);
      waiting = pending.exists(key) ? pending[key] : 0;
      if (op.reads() && source_of(store, x) == current[x]) waiting--;
      if (waiting > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // When every ready store would overwrite a value that still has a reader
  // to come, the first of them probably belongs before that value's store
  protected function void note_conflict(int store);
    for (int b = 0; b < op_of(store).size; b++) begin
      longint unsigned x;
      longint          key;
      x = byte_at(op_of(store).address, b);
      if (!current.exists(x)) continue;
      key = byte_key(current[x], x);
      if (pending.exists(key) && pending[key] > 0) begin
        conflict_first  = store;
        conflict_second = current[x];
        return;
      end
    end
  endfunction

  // Readers still to come of the given store, on all its bytes
  protected function int readers_left(int store);
    int total;
    total = 0;
    for (int b = 0; b < op_of(store).size; b++) begin
      longint key;
      key = byte_key(store, byte_at(op_of(store).address, b));
      if (pending.exists(key)) total += pending[key];
    end
    return total;
  endfunction

  protected function void release_reads(int node);
    if (node_type[node] == NODE_OP && op_of(node).reads())
      for (int b = 0; b < op_of(node).size; b++) begin
        longint unsigned x;
        int              source;
        x      = byte_at(op_of(node).address, b);
        source = source_of(node, x);
        if (source >= 0) pending[byte_key(source, x)]--;
      end
  endfunction

  protected function bit add_coherence(int a, int b, bit lean);
    if (co_known.exists(pair_key(a, b))) return 1'b0;
    co_known[pair_key(a, b)] = 1'b1;
    co_a.push_back(a);
    co_b.push_back(b);
    co_lean.push_back(lean);
    return 1'b1;
  endfunction

  // A pair derived from reachability keeps only the edges that the graph
  // does not already imply, which holds the edge count near linear. The
  // paths it relies on belong to older facts, and facts are only ever
  // removed youngest first.
  protected function bit add_derived(int a, int b);
    int fact;
    if (!add_coherence(a, b, 1'b1)) return 1'b0;
    fact = co_a.size() - 1;
    if (!reaches(a, b)) add_fact_edge(fact, a, b, EDGE_CO);
    if (readers_node.exists(a))
      for (int j = 0; j < readers_node[a].size(); j++) begin
        int L;
        L = readers_node[a][j];
        if (L != b && op_of(b).covers(readers_byte[a][j]) && !reaches(L, b))
          add_fact_edge(fact, L, b, EDGE_FR);
      end
    return 1'b1;
  endfunction

  protected function void add_fact_edge(int fact, int from, int to, int kind);
    fact_edge_owner.push_back(fact);
    fact_edge_from.push_back(from);
    fact_edge_to.push_back(to);
    fact_edge_kind.push_back(kind);
  endfunction

  protected function void truncate_coherence(int mark);
    while (co_a.size() > mark) begin
      co_known.delete(pair_key(co_a[co_a.size() - 1], co_b[co_b.size() - 1]));
      void'(co_a.pop_back());
      void'(co_b.pop_back());
      void'(co_lean.pop_back());
    end
    while (fact_edge_owner.size() > 0 && fact_edge_owner[fact_edge_owner.size() - 1] >= mark) begin
      void'(fact_edge_owner.pop_back());
      void'(fact_edge_from.pop_back());
      void'(fact_edge_to.pop_back());
      void'(fact_edge_kind.pop_back());
    end
  endfunction

  protected function bit precedes(int a, int b);
    return co_known.exists(pair_key(a, b)) || reaches(a, b);
  endfunction

  // Derives every forced coherence pair, to a fixed point
  protected function bit saturate();
    bit added;
    forever begin
      if (!rebuild()) return 1'b0;
      compute_reach();
      added = 1'b0;

      foreach (store_pair_a[i]) begin
        int a;
        int b;
        a = store_pair_a[i];
        b = store_pair_b[i];
        if (co_known.exists(pair_key(a, b)) || co_known.exists(pair_key(b, a))) continue;
        if (reaches(a, b) || reaches_reader(a, b)) added |= add_derived(a, b);
        else if (reaches(b, a) || reaches_reader(b, a)) added |= add_derived(b, a);
      end

      if (!atomic_pairs(added)) return 1'b0;
      if (!added) return 1'b1;
    end
  endfunction

  // Store a reaches a reader of b's value on a byte that a writes
  protected function bit reaches_reader(int a, int b);
    if (!readers_node.exists(b)) return 1'b0;
    for (int j = 0; j < readers_node[b].size(); j++) begin
      int L;
      L = readers_node[b][j];
      if (L != a && op_of(a).covers(readers_byte[b][j]) && reaches(a, L)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // LR/SC atomicity: no store of another hart falls between the store the
  // LR read and the paired SC
  protected function bit atomic_pairs(inout bit added);
    foreach (pair_lr[p]) begin
      int              r;
      int              w;
      nb_tb_graph_op   sc_op;
      r     = pair_lr[p];
      w     = pair_sc[p];
      sc_op = op_of(w);
      for (int b = 0; b < op_of(r).size; b++) begin
        longint unsigned x;
        int              source;
        x = byte_at(op_of(r).address, b);
        if (!sc_op.covers(x)) continue;
        source = source_of(r, x);
        if (source == UNBOUND) continue;
        if (source != INIT && source != w) added |= add_coherence(source, w, 1'b0);
        for (int k = 0; k < location_stores[x].size(); k++) begin
          int t;
          t = location_stores[x][k];
          if (t == w || t == source || op_of(t).hart == sc_op.hart) continue;
          if (source == INIT) begin
            added |= add_coherence(w, t, 1'b0);
          end else begin
            if (precedes(source, t)) added |= add_coherence(w, t, 1'b0);
            if (precedes(t, w))      added |= add_coherence(t, source, 1'b0);
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Graph
  // ==========================================================================
  // Rebuilds the coherence and from-read edges on top of the binding, then
  // sorts. Reads of a store gain a from-read edge to every store known to
  // follow it, and paths carry the rest.
  protected function bit rebuild();
    truncate_edges(binding_mark);
    foreach (fact_edge_owner[i]) add_fact_edge_now(fact_edge_from[i], fact_edge_to[i], fact_edge_kind[i]);
    foreach (co_a[i]) begin
      int a;
      int b;
      int previous;
      if (co_lean[i]) continue;
      a        = co_a[i];
      b        = co_b[i];
      previous = -1;
      add_fact_edge_now(a, b, EDGE_CO);
      if (readers_node.exists(a))
        for (int j = 0; j < readers_node[a].size(); j++)
          if (readers_node[a][j] != b && readers_node[a][j] != previous &&
              op_of(b).covers(readers_byte[a][j])) begin
            add_fact_edge_now(readers_node[a][j], b, EDGE_FR);
            previous = readers_node[a][j];
          end
    end
    return sort();
  endfunction

  // Coherence edges skip the dedup table, which is rebuilt too often to pay
  // for itself. A repeated edge costs time only.
  protected function void add_fact_edge_now(int from, int to, int kind);
    edge_from.push_back(from);
    edge_to.push_back(to);
    edge_kind.push_back(kind);
  endfunction

  protected function bit sort();
    int count;
    int in_degree[];
    int fill[];
    int ready[$];
    int stores[$];
    int head;

    count      = node_type.size();
    csr_start  = new[count + 1];
    csr_target = new[edge_from.size()];
    in_degree  = new[count];
    fill       = new[count];
    foreach (edge_from[e]) begin
      csr_start[edge_from[e] + 1]++;
      in_degree[edge_to[e]]++;
    end
    for (int v = 0; v < count; v++) csr_start[v + 1] += csr_start[v];
    foreach (edge_from[e]) begin
      csr_target[csr_start[edge_from[e]] + fill[edge_from[e]]] = edge_to[e];
      fill[edge_from[e]]++;
    end

    // Stores wait until nothing else is ready
    order    = new[count];
    position = new[count];
    for (int v = 0; v < count; v++)
      if (in_degree[v] == 0) begin
        if (node_writes(v)) stores.push_back(v);
        else                ready.push_back(v);
      end
    head = 0;
    while (ready.size() > 0 || stores.size() > 0) begin
      int v;
      if (ready.size() > 0) v = ready.pop_front();
      else                  v = stores.pop_front();
      position[v] = head;
      order[head] = v;
      head++;
      for (int e = csr_start[v]; e < csr_start[v + 1]; e++) begin
        int w;
        w = csr_target[e];
        in_degree[w]--;
        if (in_degree[w] == 0) begin
          if (node_writes(w)) stores.push_back(w);
          else                ready.push_back(w);
        end
      end
    end
    if (head == count) return 1'b1;
    if (failure_cycle.size() == 0) record_cycle(in_degree);
    return 1'b0;
  endfunction

  // Walks predecessors inside the unsorted remainder until a node repeats
  protected function void record_cycle(int in_degree[]);
    int walk[$];
    int seen[int];
    int v;
    int start;
    v = -1;
    foreach (in_degree[i]) if (in_degree[i] > 0 && v < 0) v = i;
    while (!seen.exists(v)) begin
      seen[v] = walk.size();
      walk.push_back(v);
      foreach (edge_to[e])
        if (edge_to[e] == v && in_degree[edge_from[e]] > 0) begin
          v = edge_from[e];
          break;
        end
    end
    start = seen[v];
    for (int i = walk.size() - 1; i >= start; i--) begin
      int from;
      int to;
      from = walk[i];
      to   = (i == start) ? walk[walk.size() - 1] : walk[i - 1];
      failure_cycle.push_back({pad(node_name(from), 48), " -", edge_name(from, to), "->"});
    end
  endfunction

  protected function string edge_name(int from, int to);
    foreach (edge_from[e])
      if (edge_from[e] == from && edge_to[e] == to)
        case (edge_kind[e])
          EDGE_PPO: return "ppo";
          EDGE_RF:  return "rf";
          EDGE_CO:  return "co";
          default:  return "fr";
        endcase
    return "?";
  endfunction

  static function string pick(bit condition, string when_set, string when_clear);
    return nb_tb_graph_op::pick(condition, when_set, when_clear);
  endfunction

  static function string mode_name(nb_tb_graph_mode_e mode);
    return pick(mode == NB_GRAPH_TSO, "TSO", "RVWMO");
  endfunction

  static function string pad(string text, int width);
    string padded;
    padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  function string node_name(int node);
    if (node_type[node] == NODE_OP) return op_of(node).describe();
    return node_label[node];
  endfunction

  // Reachability as one bit row per node, filled in reverse topological order
  protected function void compute_reach();
    int count;
    count = node_type.size();
    words = (count + 63) / 64;
    reach = new[count * words];
    for (int i = count - 1; i >= 0; i--) begin
      int v;
      int row;
      v   = order[i];
      row = v * words;
      for (int e = csr_start[v]; e < csr_start[v + 1]; e++) begin
        int w;
        int source_row;
        w          = csr_target[e];
        source_row = w * words;
        for (int k = 0; k < words; k++) reach[row + k] |= reach[source_row + k];
        reach[row + w / 64] |= 64'd1 << (w % 64);
      end
    end
  endfunction

  protected function bit reaches(int from, int to);
    return reach[from * words + to / 64][to % 64];
  endfunction

endclass
