// ============================================================================
// nb_tb_litmus.svh : litmus shapes, outcome histogram and verdicts
// ============================================================================

// ----------------------------------------------------------------------------
// One instruction of a litmus thread
// ----------------------------------------------------------------------------
class nb_tb_litmus_op;

  int                thread;
  nb_tb_graph_kind_e kind;
  int                location;
  bit [63:0]         value;
  int                register_index;
  bit [3:0]          pred;
  bit [3:0]          succ;

  static function string location_name(int location);
    case (location)
      0:       return "x";
      1:       return "y";
      2:       return "z";
      default: return $sformatf("m%0d", location);
    endcase
  endfunction

  function string describe();
    case (kind)
      NB_GRAPH_LOAD:  return $sformatf("r%0d = %s", register_index, location_name(location));
      NB_GRAPH_STORE: return $sformatf("%s = %0d", location_name(location), value);
      default:        return $sformatf("fence %s,%s", nb_tb_graph_op::set_name(pred),
                                       nb_tb_graph_op::set_name(succ));
    endcase
  endfunction

endclass

// ----------------------------------------------------------------------------
// Shape, histogram and verdicts
// ----------------------------------------------------------------------------
// Every location is an aligned doubleword on a line of its own, starts at
// zero, and every store to it writes a value no other store writes, so each
// outcome names exactly one history.
class nb_tb_litmus;

  string             name;
  bit                fenced;
  int                threads;
  int                locations;
  int                registers;
  nb_tb_litmus_op    code[$];
  bit                final_observed[$];
  longint unsigned   base_address     = 64'h0001_0000;
  longint unsigned   location_stride  = 64;

  // Hand table: the one outcome each shape is written to catch
  string             target_outcome;
  bit                target_allowed_rvwmo;
  bit                target_allowed_tso;

  // Histogram and verdicts, from the graph checker
  int unsigned       histogram[string];
  bit                allowed_rvwmo[string];
  bit                allowed_tso[string];
  int unsigned       runs;
  int unsigned       mismatches;

  function new(string shape, bit fenced = 0);
    this.fenced = fenced;
    name        = shape;
    threads     = 0;
    locations   = 0;
    registers   = 0;
    runs        = 0;
    mismatches  = 0;
    if (!build(shape)) $fatal(1, "unknown litmus shape %s", shape);
    name = nb_tb_graph::pick(fenced, {shape, "+fences"}, shape);
  endfunction

  static function string location_name(int location);
    return nb_tb_litmus_op::location_name(location);
  endfunction

  function longint unsigned address_of(int location);
    return base_address + longint'(location) * location_stride;
  endfunction

  // ==========================================================================
  // Shapes
  // ==========================================================================
  protected function void add_store(int thread, int location, bit [63:0] value);
    nb_tb_litmus_op op;
    op          = new();
    op.thread   = thread;
    op.kind     = NB_GRAPH_STORE;
    op.location = location;
    op.value    = value;
    code.push_back(op);
    note_thread(thread, location);
  endfunction

  protected function void add_load(int thread, int location);
    nb_tb_litmus_op op;
    op                = new();
    op.thread         = thread;
    op.kind           = NB_GRAPH_LOAD;
    op.location       = location;
    op.register_index = registers++;
    code.push_back(op);
    note_thread(thread, location);
  endfunction

  protected function void add_fence(int thread, bit [3:0] pred, bit [3:0] succ);
    nb_tb_litmus_op op;
    if (!fenced) return;
    op        = new();
    op.thread = thread;
    op.kind   = NB_GRAPH_FENCE;
    op.pred   = pred;
    op.succ   = succ;
    code.push_back(op);
  endfunction

  protected function void note_thread(int thread, int location);
    if (thread >= threads) threads = thread + 1;
    if (location >= locations) locations = location + 1;
  endfunction

  protected function void target(string outcome, bit plain_rvwmo, bit plain_tso);
    target_outcome       = outcome;
    target_allowed_rvwmo = fenced ? 1'b0 : plain_rvwmo;
    target_allowed_tso   = fenced ? 1'b0 : plain_tso;
  endfunction

  protected function bit build(string shape);
    case (shape)
      "MP": begin
        add_store(0, 0, 1);
        add_fence(0, NB_GRAPH_SET_W, NB_GRAPH_SET_W);
        add_store(0, 1, 1);
        add_load(1, 1);
        add_fence(1, NB_GRAPH_SET_R, NB_GRAPH_SET_R);
        add_load(1, 0);
        target("r0=1 r1=0", 1, 0);
      end
      "SB": begin
        add_store(0, 0, 1);
        add_fence(0, NB_GRAPH_SET_RW, NB_GRAPH_SET_RW);
        add_load(0, 1);
        add_store(1, 1, 1);
        add_fence(1, NB_GRAPH_SET_RW, NB_GRAPH_SET_RW);
        add_load(1, 0);
        target("r0=0 r1=0", 1, 1);
      end
      "LB": begin
        add_load(0, 0);
        add_fence(0, NB_GRAPH_SET_R, NB_GRAPH_SET_W);
        add_store(0, 1, 1);
        add_load(1, 1);
        add_fence(1, NB_GRAPH_SET_R, NB_GRAPH_SET_W);
        add_store(1, 0, 1);
        target("r0=1 r1=1", 1, 0);
      end
      "CoRR": begin
        add_store(0, 0, 1);
        add_load(1, 0);
        add_fence(1, NB_GRAPH_SET_R, NB_GRAPH_SET_R);
        add_load(1, 0);
        target("r0=1 r1=0", 0, 0);
      end
      "2+2W": begin
        add_store(0, 0, 1);
        add_fence(0, NB_GRAPH_SET_W, NB_GRAPH_SET_W);
        add_store(0, 1, 2);
        add_store(1, 1, 1);
        add_fence(1, NB_GRAPH_SET_W, NB_GRAPH_SET_W);
        add_store(1, 0, 2);
        target("x=1 y=1", 1, 0);
      end
      "IRIW": begin
        add_store(0, 0, 1);
        add_store(1, 1, 1);
        add_load(2, 0);
        add_fence(2, NB_GRAPH_SET_R, NB_GRAPH_SET_R);
        add_load(2, 1);
        add_load(3, 1);
        add_fence(3, NB_GRAPH_SET_R, NB_GRAPH_SET_R);
        add_load(3, 0);
        target("r0=1 r1=0 r2=1 r3=0", 1, 0);
      end
      default: return 1'b0;
    endcase

    // A final value is part of the outcome only where two stores race
    for (int l = 0; l < locations; l++) final_observed.push_back(stores_to(l) > 1);
    return 1'b1;
  endfunction

  function int stores_to(int location);
    int count;
    count = 0;
    foreach (code[i]) if (code[i].kind == NB_GRAPH_STORE && code[i].location == location) count++;
    return count;
  endfunction

  function void thread_ops(int thread, ref nb_tb_litmus_op ops[$]);
    ops.delete();
    foreach (code[i]) if (code[i].thread == thread) ops.push_back(code[i]);
  endfunction

  function void print_code();
    $display("litmus %s", name);
    for (int t = 0; t < threads; t++) begin
      string text;
      text = "";
      foreach (code[i]) if (code[i].thread == t) text = append(text, code[i].describe(), "; ");
      $display("  thread %0d: %s", t, text);
    end
  endfunction

  // ==========================================================================
  // Outcomes
  // ==========================================================================
  function string outcome_of(bit [63:0] loaded[], bit [63:0] final_values[]);
    string text;
    text = "";
    for (int r = 0; r < registers; r++) text = append(text, $sformatf("r%0d=%0d", r, loaded[r]), " ");
    for (int l = 0; l < locations; l++)
      if (final_observed[l])
        text = append(text, $sformatf("%s=%0d", location_name(l), final_values[l]), " ");
    return text;
  endfunction

  // The run as committed operations, one hart per thread
  function nb_tb_graph history(bit [63:0] loaded[], bit [63:0] final_values[]);
    nb_tb_graph graph;
    graph = new();
    foreach (code[i]) begin
      nb_tb_litmus_op op;
      op = code[i];
      case (op.kind)
        NB_GRAPH_LOAD:  void'(graph.load(op.thread, address_of(op.location), 8, loaded[op.register_index]));
        NB_GRAPH_STORE: void'(graph.store(op.thread, address_of(op.location), 8, op.value));
        default:        void'(graph.fence(op.thread, op.pred, op.succ));
      endcase
    end
    for (int l = 0; l < locations; l++) graph.set_final(address_of(l), 8, final_values[l]);
    return graph;
  endfunction

  // Verdicts are cached per outcome, because the outcome fixes the history
  function void classify(bit [63:0] loaded[], bit [63:0] final_values[], output bit legal_rvwmo,
                         output bit legal_tso);
    string      outcome;
    nb_tb_graph graph;
    outcome = outcome_of(loaded, final_values);
    if (!allowed_rvwmo.exists(outcome)) begin
      graph       = history(loaded, final_values);
      graph.quiet = 1'b1;
      allowed_rvwmo[outcome] = graph.check(NB_GRAPH_RVWMO, {name, " ", outcome});
      allowed_tso[outcome]   = graph.check(NB_GRAPH_TSO, {name, " ", outcome});
      if (allowed_rvwmo[outcome] != expected_allowed(outcome, NB_GRAPH_RVWMO) ||
          allowed_tso[outcome] != expected_allowed(outcome, NB_GRAPH_TSO)) begin
        mismatches++;
        $error("litmus %s %s: graph says RVWMO %s TSO %s, hand table disagrees", name, outcome,
               verdict_name(allowed_rvwmo[outcome]), verdict_name(allowed_tso[outcome]));
      end
    end
    legal_rvwmo = allowed_rvwmo[outcome];
    legal_tso   = allowed_tso[outcome];
  endfunction

  function bit expected_allowed(string outcome, nb_tb_graph_mode_e mode);
    if (outcome != target_outcome) return 1'b1;
    return mode == NB_GRAPH_TSO ? target_allowed_tso : target_allowed_rvwmo;
  endfunction

  function bit allowed_in(string outcome, nb_tb_graph_mode_e mode);
    return mode == NB_GRAPH_TSO ? allowed_tso[outcome] : allowed_rvwmo[outcome];
  endfunction

  static function string append(string text, string part, string separator);
    if (text == "") return part;
    return {text, separator, part};
  endfunction

  static function string verdict_name(bit allowed);
    return nb_tb_graph::pick(allowed, "allowed", "forbidden");
  endfunction

  // Counts one run and returns its outcome
  function string record(bit [63:0] loaded[], bit [63:0] final_values[]);
    string outcome;
    bit    legal_rvwmo;
    bit    legal_tso;
    outcome = outcome_of(loaded, final_values);
    classify(loaded, final_values, legal_rvwmo, legal_tso);
    if (!histogram.exists(outcome)) histogram[outcome] = 0;
    histogram[outcome]++;
    runs++;
    return outcome;
  endfunction

  function int unsigned forbidden_runs(nb_tb_graph_mode_e mode);
    int unsigned count;
    count = 0;
    foreach (histogram[outcome])
      if (!allowed_in(outcome, mode)) count += histogram[outcome];
    return count;
  endfunction

  function void print(nb_tb_graph_mode_e mode);
    $display("litmus %s: %0d runs in %s mode", name, runs, nb_tb_graph::mode_name(mode));
    $display("  %s %s %s %s", nb_tb_graph::pad("outcome", 26), nb_tb_graph::pad("runs", 8),
             nb_tb_graph::pad("RVWMO", 10), "TSO");
    foreach (histogram[outcome])
      $display("  %s %s %s %s%s", nb_tb_graph::pad(outcome, 26),
               nb_tb_graph::pad($sformatf("%0d", histogram[outcome]), 8),
               nb_tb_graph::pad(verdict_name(allowed_rvwmo[outcome]), 10), verdict_name(allowed_tso[outcome]),
               nb_tb_graph::pick(allowed_in(outcome, mode), "", "  <- forbidden here"));
  endfunction

  // Every combination of values each load and raced location could show
  function void all_outcomes(ref bit [63:0] loaded_list[$], ref bit [63:0] final_list[$], ref int count);
    bit [63:0] choices[$];
    int        slots;
    int        slot_location[$];
    int        radix[$];
    int        total;
    loaded_list.delete();
    final_list.delete();
    slot_location.delete();
    foreach (code[i]) if (code[i].kind == NB_GRAPH_LOAD) slot_location.push_back(code[i].location);
    for (int l = 0; l < locations; l++) if (final_observed[l]) slot_location.push_back(l);
    slots = slot_location.size();
    total = 1;
    foreach (slot_location[s]) begin
      radix.push_back(stores_to(slot_location[s]) + (s < registers ? 1 : 0));
      total *= radix[s];
    end
    count = total;

    for (int n = 0; n < total; n++) begin
      int        rest;
      bit [63:0] finals[];
      rest   = n;
      finals = new[locations];
      for (int l = 0; l < locations; l++) finals[l] = last_value(l);
      foreach (slot_location[s]) begin
        int pick;
        choices.delete();
        if (s < registers) choices.push_back(0);
        foreach (code[i])
          if (code[i].kind == NB_GRAPH_STORE && code[i].location == slot_location[s])
            choices.push_back(code[i].value);
        pick = rest % radix[s];
        rest = rest / radix[s];
        if (s < registers) loaded_list.push_back(choices[pick]);
        else               finals[slot_location[s]] = choices[pick];
      end
      for (int l = 0; l < locations; l++) final_list.push_back(finals[l]);
    end
  endfunction

  // Final value of a location without a race
  function bit [63:0] last_value(int location);
    bit [63:0] value;
    value = 0;
    foreach (code[i])
      if (code[i].kind == NB_GRAPH_STORE && code[i].location == location) value = code[i].value;
    return value;
  endfunction

  // ==========================================================================
  // Operational reference runs
  // ==========================================================================
  // Runs the shape on an abstract machine: sequentially consistent, or with
  // one FIFO store buffer per thread drained at random, which is TSO. A fence
  // that orders stores before loads waits for an empty buffer.
  function void run_machine(bit store_buffers, output bit [63:0] loaded[], output bit [63:0] final_values[]);
    int        pc[];
    int        buffer_location[int][$];
    bit [63:0] buffer_value[int][$];
    bit [63:0] memory[];
    nb_tb_litmus_op program_of[int][$];
    int        live;

    loaded       = new[registers];
    final_values = new[locations];
    memory       = new[locations];
    pc           = new[threads];
    for (int t = 0; t < threads; t++) begin
      buffer_location[t].delete();
      buffer_value[t].delete();
      program_of[t].delete();
    end
    foreach (code[i]) program_of[code[i].thread].push_back(code[i]);

    forever begin
      int t;
      live = 0;
      for (int k = 0; k < threads; k++)
        if (pc[k] < program_of[k].size() || buffer_location[k].size() > 0) live++;
      if (live == 0) break;
      t = $urandom_range(threads - 1);

      if (buffer_location[t].size() > 0 && (pc[t] >= program_of[t].size() || $urandom_range(1) == 0)) begin
        memory[buffer_location[t][0]] = buffer_value[t][0];
        void'(buffer_location[t].pop_front());
        void'(buffer_value[t].pop_front());
      end else if (pc[t] < program_of[t].size()) begin
        nb_tb_litmus_op op;
        op = program_of[t][pc[t]];
        case (op.kind)
          NB_GRAPH_LOAD: begin
            loaded[op.register_index] = memory[op.location];
            for (int e = 0; e < buffer_location[t].size(); e++)
              if (buffer_location[t][e] == op.location) loaded[op.register_index] = buffer_value[t][e];
            pc[t]++;
          end
          NB_GRAPH_STORE: begin
            if (store_buffers) begin
              buffer_location[t].push_back(op.location);
              buffer_value[t].push_back(op.value);
            end else begin
              memory[op.location] = op.value;
            end
            pc[t]++;
          end
          default: begin
            if (!(op.pred[0] && op.succ[1]) || buffer_location[t].size() == 0) pc[t]++;
          end
        endcase
      end
    end
    foreach (memory[l]) final_values[l] = memory[l];
  endfunction

endclass
