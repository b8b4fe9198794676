// ============================================================================
// tb_graph.sv : self-test of the graph checker and litmus shapes
// ============================================================================
module tb_graph;

  import nb_tb_graph_pkg::*;

  localparam longint unsigned X = 64'h1000;
  localparam longint unsigned Y = 64'h1040;
  localparam longint unsigned Z = 64'h1080;

  localparam bit [3:0] R  = NB_GRAPH_SET_R;
  localparam bit [3:0] W  = NB_GRAPH_SET_W;
  localparam bit [3:0] RW = NB_GRAPH_SET_RW;

  int errors;
  int cases;

  // ==========================================================================
  // Verdict helpers
  // ==========================================================================
  function automatic void expect_mode(nb_tb_graph graph, string name, nb_tb_graph_mode_e mode,
                                      bit legal);
    bit verdict;
    graph.quiet = 1'b1;
    verdict     = graph.check(mode, name);
    cases++;
    if (verdict != legal) begin
      errors++;
      $error("%s (%s): checker says %s, expected %s", name, nb_tb_graph::mode_name(mode),
             nb_tb_graph::pick(verdict, "legal", "illegal"), nb_tb_graph::pick(legal, "legal", "illegal"));
      graph.report(mode, name);
    end
  endfunction

  function automatic void expect_both(nb_tb_graph graph, string name, bit legal_rvwmo, bit legal_tso);
    expect_mode(graph, name, NB_GRAPH_RVWMO, legal_rvwmo);
    expect_mode(graph, name, NB_GRAPH_TSO, legal_tso);
    $display("%s RVWMO %s TSO %s", nb_tb_graph::pad(name, 34),
             nb_tb_graph::pad(nb_tb_litmus::verdict_name(legal_rvwmo), 10), nb_tb_litmus::verdict_name(legal_tso));
  endfunction

  // ==========================================================================
  // Classic shapes
  // ==========================================================================
  function automatic nb_tb_graph mp(bit fenced, bit [63:0] r0, bit [63:0] r1);
    nb_tb_graph g;
    g = new();
    void'(g.store(0, X, 8, 1));
    if (fenced) void'(g.fence(0, W, W));
    void'(g.store(0, Y, 8, 1));
    void'(g.load(1, Y, 8, r0));
    if (fenced) void'(g.fence(1, R, R));
    void'(g.load(1, X, 8, r1));
    return g;
  endfunction

  function automatic nb_tb_graph sb(int fenced, bit [63:0] r0, bit [63:0] r1);
    nb_tb_graph g;
    g = new();
    void'(g.store(0, X, 8, 1));
    if (fenced == 1) void'(g.fence(0, RW, RW));
    if (fenced == 2) void'(g.fence_tso(0));
    void'(g.load(0, Y, 8, r0));
    void'(g.store(1, Y, 8, 1));
    if (fenced == 1) void'(g.fence(1, RW, RW));
    if (fenced == 2) void'(g.fence_tso(1));
    void'(g.load(1, X, 8, r1));
    return g;
  endfunction

  function automatic nb_tb_graph lb(bit fenced, bit [63:0] r0, bit [63:0] r1);
    nb_tb_graph g;
    g = new();
    void'(g.load(0, X, 8, r0));
    if (fenced) void'(g.fence(0, R, W));
    void'(g.store(0, Y, 8, 1));
    void'(g.load(1, Y, 8, r1));
    if (fenced) void'(g.fence(1, R, W));
    void'(g.store(1, X, 8, 1));
    return g;
  endfunction

  function automatic nb_tb_graph corr(bit [63:0] r0, bit [63:0] r1);
    nb_tb_graph g;
    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.load(1, X, 8, r0));
    void'(g.load(1, X, 8, r1));
    return g;
  endfunction

  function automatic nb_tb_graph two_plus_two_w(bit fenced, bit [63:0] final_x, bit [63:0] final_y);
    nb_tb_graph g;
    g = new();
    void'(g.store(0, X, 8, 1));
    if (fenced) void'(g.fence(0, W, W));
    void'(g.store(0, Y, 8, 2));
    void'(g.store(1, Y, 8, 1));
    if (fenced) void'(g.fence(1, W, W));
    void'(g.store(1, X, 8, 2));
    g.set_final(X, 8, final_x);
    g.set_final(Y, 8, final_y);
    return g;
  endfunction

  function automatic nb_tb_graph iriw(bit fenced, bit [63:0] r0, bit [63:0] r1, bit [63:0] r2,
                                     bit [63:0] r3);
    nb_tb_graph g;
    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.store(1, Y, 8, 1));
    void'(g.load(2, X, 8, r0));
    if (fenced) void'(g.fence(2, R, R));
    void'(g.load(2, Y, 8, r1));
    void'(g.load(3, Y, 8, r2));
    if (fenced) void'(g.fence(3, R, R));
    void'(g.load(3, X, 8, r3));
    return g;
  endfunction

  task automatic classic_shapes();
    nb_tb_graph g;

    expect_both(mp(0, 1, 1),   "MP 1,1",                    1, 1);
    expect_both(mp(0, 1, 0),   "MP 1,0",                    1, 0);
    expect_both(mp(1, 1, 0),   "MP+fences 1,0",             0, 0);
    expect_both(mp(1, 0, 1),   "MP+fences 0,1",             1, 1);

    expect_both(sb(0, 0, 0),   "SB 0,0",                    1, 1);
    expect_both(sb(1, 0, 0),   "SB+fence.rw.rw 0,0",        0, 0);
    expect_both(sb(2, 0, 0),   "SB+fence.tso 0,0",          1, 1);
    expect_both(sb(1, 1, 0),   "SB+fence.rw.rw 1,0",        1, 1);

    expect_both(lb(0, 1, 1),   "LB 1,1",                    1, 0);
    expect_both(lb(1, 1, 1),   "LB+fences 1,1",             0, 0);
    expect_both(lb(0, 0, 0),   "LB 0,0",                    1, 1);

    expect_both(corr(1, 0),    "CoRR 1,0",                  0, 0);
    expect_both(corr(0, 1),    "CoRR 0,1",                  1, 1);
    expect_both(corr(1, 1),    "CoRR 1,1",                  1, 1);

    expect_both(two_plus_two_w(0, 1, 1), "2+2W x=1 y=1",          1, 0);
    expect_both(two_plus_two_w(1, 1, 1), "2+2W+fences x=1 y=1",   0, 0);
    expect_both(two_plus_two_w(1, 2, 1), "2+2W+fences x=2 y=1",   1, 1);

    expect_both(iriw(0, 1, 0, 1, 0), "IRIW 1,0,1,0",            1, 0);
    expect_both(iriw(1, 1, 0, 1, 0), "IRIW+fences 1,0,1,0",     0, 0);
    expect_both(iriw(1, 1, 1, 1, 0), "IRIW+fences 1,1,1,0",     1, 1);

    // Own store read early, then the other location read stale
    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.load(0, X, 8, 1));
    void'(g.load(0, Y, 8, 0));
    void'(g.store(1, Y, 8, 1));
    void'(g.load(1, Y, 8, 1));
    void'(g.load(1, X, 8, 0));
    expect_both(g, "SB with own-store forwarding",  1, 1);

    // Load reads behind its own store
    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.load(0, X, 8, 0));
    expect_both(g, "CoWR stale after own store",    0, 0);

    // Remote value older than the own store before it
    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.store(1, X, 8, 2));
    void'(g.load(1, X, 8, 1));
    g.set_final(X, 8, 2);
    expect_both(g, "CoWR remote value behind own",  0, 0);

    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.store(1, X, 8, 2));
    void'(g.load(1, X, 8, 1));
    g.set_final(X, 8, 1);
    expect_both(g, "CoWR remote value after own",   1, 1);

    // Load reads a store that its own later store precedes
    g = new();
    void'(g.load(0, X, 8, 2));
    void'(g.store(0, X, 8, 1));
    void'(g.store(1, X, 8, 2));
    g.set_final(X, 8, 2);
    expect_both(g, "CoRW read of a later value",    0, 0);
  endtask

  // ==========================================================================
  // Atomics
  // ==========================================================================
  task automatic atomics();
    nb_tb_graph g;

    g = new();
    void'(g.amo(0, X, 8, 0, 1));
    void'(g.amo(1, X, 8, 0, 2));
    expect_both(g, "two AMOs read the same value",  0, 0);

    g = new();
    void'(g.amo(0, X, 8, 0, 1));
    void'(g.amo(1, X, 8, 1, 2));
    g.set_final(X, 8, 2);
    expect_both(g, "two AMOs in a chain",           1, 1);

    g = new();
    void'(g.amo(0, X, 8, 0, 1));
    void'(g.amo(1, X, 8, 1, 2));
    g.set_final(X, 8, 1);
    expect_both(g, "AMO chain ending on the first", 0, 0);

    // LR/SC with a remote store in between
    g = new();
    void'(g.lr(0, X, 8, 0));
    void'(g.sc(0, X, 8, 5, 1));
    void'(g.store(1, X, 8, 3));
    g.set_final(X, 8, 5);
    expect_both(g, "LR/SC around a remote store",   0, 0);

    g = new();
    void'(g.lr(0, X, 8, 0));
    void'(g.sc(0, X, 8, 5, 1));
    void'(g.store(1, X, 8, 3));
    g.set_final(X, 8, 3);
    expect_both(g, "LR/SC before a remote store",   1, 1);

    g = new();
    void'(g.lr(0, X, 8, 0));
    void'(g.store(1, X, 8, 3));
    void'(g.sc(0, X, 8, 5, 0));
    g.set_final(X, 8, 3);
    expect_both(g, "LR and failed SC",              1, 1);

    g = new();
    void'(g.sc(0, X, 8, 5, 1));
    expect_both(g, "SC without LR",                 0, 0);

    // AMO as a barrier in TSO only
    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.amo(0, Z, 8, 0, 1));
    void'(g.load(0, Y, 8, 0));
    void'(g.store(1, Y, 8, 1));
    void'(g.amo(1, Z, 8, 1, 2));
    void'(g.load(1, X, 8, 0));
    expect_both(g, "SB with AMOs between",          1, 0);

    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.amo(0, Z, 8, 0, 1, 1, 1));
    void'(g.load(0, Y, 8, 0));
    void'(g.store(1, Y, 8, 1));
    void'(g.amo(1, Z, 8, 1, 2, 1, 1));
    void'(g.load(1, X, 8, 0));
    expect_both(g, "SB with AMO.aqrl between",      0, 0);

    // Release store and acquire load via AMOs
    g = new();
    void'(g.store(0, X, 8, 1));
    void'(g.amo(0, Y, 8, 0, 1, 0, 1));
    void'(g.amo(1, Y, 8, 1, 2, 1, 0));
    void'(g.load(1, X, 8, 0));
    expect_both(g, "MP with release and acquire",   0, 0);
  endtask

  // ==========================================================================
  // Mixed sizes
  // ==========================================================================
  task automatic mixed_sizes();
    nb_tb_graph g;

    g = new();
    void'(g.store(0, X, 4, 64'hAAAA_0001));
    void'(g.store(0, X + 4, 4, 64'hBBBB_0002));
    void'(g.load(0, X, 8, 64'hBBBB_0002_AAAA_0001));
    expect_both(g, "load over two own word stores", 1, 1);

    g = new();
    void'(g.store(0, X, 4, 64'hAAAA_0001));
    void'(g.store(1, X + 4, 4, 64'hBBBB_0002));
    void'(g.load(2, X, 8, 64'hBBBB_0002_AAAA_0001));
    void'(g.load(2, X, 8, 64'h0000_0000_AAAA_0001));
    expect_both(g, "halves lost after both seen",   0, 0);

    // Torn read of two doubleword stores
    g = new();
    void'(g.store(0, X, 8, 64'h1111_2222_3333_4444));
    void'(g.store(0, X, 8, 64'h5555_6666_7777_8888));
    void'(g.load(1, X, 4, 64'h7777_8888));
    void'(g.load(1, X + 4, 4, 64'h1111_2222));
    expect_both(g, "halves newer then older",       1, 0);

    g = new();
    void'(g.store(0, X, 8, 64'h1111_2222_3333_4444));
    void'(g.store(0, X, 8, 64'h5555_6666_7777_8888));
    void'(g.load(1, X, 4, 64'h7777_8888));
    void'(g.fence(1, R, R));
    void'(g.load(1, X + 4, 4, 64'h1111_2222));
    expect_both(g, "halves newer then older+fence", 0, 0);

    g = new();
    void'(g.store(0, X, 8, 64'h1111_2222_3333_4444));
    void'(g.store(1, X + 2, 2, 64'h9999));
    void'(g.load(2, X, 8, 64'h1111_2222_9999_4444));
    g.set_final(X, 8, 64'h1111_2222_9999_4444);
    expect_both(g, "halfword inside a doubleword",  1, 1);

    g = new();
    void'(g.store(0, X, 8, 64'h1111_2222_3333_4444));
    void'(g.store(1, X + 2, 2, 64'h9999));
    void'(g.load(2, X, 8, 64'h1111_2222_9999_4444));
    g.set_final(X, 8, 64'h1111_2222_3333_4444);
    expect_both(g, "halfword read, then lost",      0, 0);
  endtask

  // ==========================================================================
  // Write and restore
  // ==========================================================================
  // The restore writes the initial value back. In the legal history the load
  // of x took the initial value before any store, and binding it to the
  // restore closes a false cycle through y.
  function automatic nb_tb_graph restore_legal();
    nb_tb_graph g;
    g = new();
    void'(g.store(1, X, 8, 1));
    void'(g.fence(1, W, W));
    void'(g.store(1, Y, 8, 1));
    void'(g.fence(1, W, W));
    void'(g.store(1, X, 8, 0));
    void'(g.load(0, X, 8, 0));
    void'(g.fence(0, R, R));
    void'(g.load(0, Y, 8, 0));
    return g;
  endfunction

  // Here neither the initial value nor the restore fits the middle load
  function automatic nb_tb_graph restore_illegal();
    nb_tb_graph g;
    g = new();
    void'(g.store(1, X, 8, 1));
    void'(g.fence(1, W, W));
    void'(g.store(1, Y, 8, 1));
    void'(g.fence(1, W, W));
    void'(g.store(1, X, 8, 0));
    void'(g.load(0, Y, 8, 1));
    void'(g.fence(0, R, R));
    void'(g.load(0, X, 8, 0));
    void'(g.fence(0, R, R));
    void'(g.load(0, X, 8, 1));
    return g;
  endfunction

  task automatic write_and_restore();
    nb_tb_graph g;

    expect_both(restore_legal(),   "restore, legal",               1, 1);
    expect_both(restore_illegal(), "restore, illegal",             0, 0);

    g = restore_legal();
    g.bind_latest = 1'b1;
    expect_both(g,                 "restore, legal, naive binding", 0, 0);

    // A search cut short is a failure, never a pass
    g = restore_legal();
    g.search_budget = 1;
    expect_both(g,                 "restore, legal, no budget",     0, 0);
    if (g.failure.substr(0, 12) != "search budget") begin
      errors++;
      $error("budget exhaustion reported as '%s'", g.failure);
    end

    // Final value equal to the initial value after a restore
    g = new();
    void'(g.store(0, X, 8, 7));
    void'(g.load(1, X, 8, 7));
    void'(g.store(1, X, 8, 0));
    g.set_final(X, 8, 0);
    expect_both(g, "restore as the final value",   1, 1);

    g = new();
    void'(g.store(0, X, 8, 7));
    void'(g.load(1, X, 8, 7));
    void'(g.store(1, X, 8, 0));
    g.set_final(X, 8, 7);
    expect_both(g, "restore lost to an older store", 0, 0);
  endtask

  // ==========================================================================
  // Operations taken back, as a reset takes back stores that never left a hart
  // ==========================================================================
  task automatic removed_ops();
    nb_tb_graph    g;
    nb_tb_graph_op lost;
    nb_tb_graph_op reader;

    g      = new();
    lost   = g.store(0, X, 8, 5);
    reader = g.load(0, X, 8, 5);
    void'(g.store(0, Y, 8, 1));
    void'(g.load(1, Y, 8, 1));
    void'(g.load(1, X, 8, 0));
    g.set_final(X, 8, 0);
    g.set_final(Y, 8, 1);
    expect_both(g, "lost store kept",                0, 0);
    if (!g.remove(lost)) begin
      errors++;
      $error("remove did not find the store");
    end
    expect_both(g, "lost store, its reader kept",    0, 0);
    void'(g.remove(reader));
    expect_both(g, "lost store and its reader gone", 1, 1);
    if (g.remove(lost)) begin
      errors++;
      $error("remove found a store taken back already");
    end
  endtask

  // ==========================================================================
  // Random histories from an operational TSO machine
  // ==========================================================================
  // Every history it emits is legal in both modes. A second copy of each
  // has one load turned into a read of the initial value after the same hart
  // saw a remote store there, which no coherence order can explain.
  function automatic longint hart_byte(int hart, longint unsigned address, int offset);
    return (longint'(hart) << 48) | longint'(nb_tb_graph::byte_at(address, offset));
  endfunction

  function automatic bit [63:0] unique_value(int serial);
    bit [63:0] value;
    value = (64'(serial) + 1) * 64'h9E37_79B9_7F4A_7C15;
    return value ^ (value >> 29);
  endfunction

  task automatic random_histories(int runs, int harts, int ops_per_hart, int locations, bit mixed);
    for (int run = 0; run < runs; run++) begin
      nb_tb_graph          g;
      nb_tb_graph          broken;
      byte unsigned        memory[longint unsigned];
      longint unsigned     buffer_address[int][$];
      int                  buffer_size[int][$];
      bit [63:0]           buffer_value[int][$];
      int                  remaining[int];
      bit                  stored_to[longint];
      bit [63:0]           seen_remote[longint];
      int                  serial;
      int                  target_hart;
      int                  target_index;
      longint unsigned     target_address;
      int                  target_size;
      int                  active;

      g           = new();
      broken      = new();
      serial      = 0;
      target_hart = -1;
      for (int h = 0; h < harts; h++) begin
        remaining[h] = ops_per_hart;
        buffer_address[h].delete();
        buffer_size[h].delete();
        buffer_value[h].delete();
      end

      forever begin
        int h;
        bit drain;
        active = 0;
        for (int k = 0; k < harts; k++) if (remaining[k] > 0 || buffer_address[k].size() > 0) active++;
        if (active == 0) break;
        h = $urandom_range(harts - 1);
        if (remaining[h] == 0 && buffer_address[h].size() == 0) continue;
        drain = buffer_address[h].size() > 0 && (remaining[h] == 0 || $urandom_range(99) < 40);

        if (drain) begin
          for (int b = 0; b < buffer_size[h][0]; b++)
            memory[nb_tb_graph::byte_at(buffer_address[h][0], b)] = buffer_value[h][0][8 * b +: 8];
          void'(buffer_address[h].pop_front());
          void'(buffer_size[h].pop_front());
          void'(buffer_value[h].pop_front());
        end else begin
          int              choice;
          longint unsigned address;
          int              size;
          bit [63:0]       value;
          choice  = $urandom_range(99);
          size    = 8;
          address = 64'h2000 + 64'($urandom_range(locations - 1)) * 8;
          if (mixed && $urandom_range(2) == 0) begin
            size    = 4;
            address = address + 64'($urandom_range(1)) * 4;
          end

          if (choice < 8) begin
            // Full fence waits for an empty buffer
            if (buffer_address[h].size() > 0) continue;
            void'(g.fence(h, RW, RW));
            void'(broken.fence(h, RW, RW));
          end else if (choice < 14) begin
            bit [63:0] old_value;
            if (buffer_address[h].size() > 0) continue;
            old_value = '0;
            for (int b = 0; b < size; b++)
              old_value[8 * b +: 8] = memory.exists(nb_tb_graph::byte_at(address, b)) ?
                                     memory[nb_tb_graph::byte_at(address, b)] : 8'h00;
            value = unique_value(serial++);
            for (int b = 0; b < size; b++) memory[nb_tb_graph::byte_at(address, b)] = value[8 * b +: 8];
            void'(g.amo(h, address, size, old_value, value));
            void'(broken.amo(h, address, size, old_value, value));
            for (int b = 0; b < size; b++) stored_to[hart_byte(h, address, b)] = 1'b1;
          end else if (choice < 55) begin
            value = unique_value(serial++);
            buffer_address[h].push_back(address);
            buffer_size[h].push_back(size);
            buffer_value[h].push_back(value);
            void'(g.store(h, address, size, value));
            void'(broken.store(h, address, size, value));
            for (int b = 0; b < size; b++) stored_to[(longint'(h) << 48) | longint'(nb_tb_graph::byte_at(address, b))] = 1'b1;
          end else begin
            bit [63:0] broken_value;
            bit        clean;
            value = '0;
            for (int b = 0; b < size; b++) begin
              byte unsigned    byte_value;
              longint unsigned this_byte;
              this_byte  = nb_tb_graph::byte_at(address, b);
              byte_value = memory.exists(this_byte) ? memory[this_byte] : 8'h00;
              for (int e = 0; e < buffer_address[h].size(); e++)
                if (this_byte >= buffer_address[h][e] &&
                    this_byte < nb_tb_graph::byte_at(buffer_address[h][e], buffer_size[h][e]))
                  byte_value = buffer_value[h][e][8 * int'(this_byte - buffer_address[h][e]) +: 8];
              value[8 * b +: 8] = byte_value;
            end
            void'(g.load(h, address, size, value));

            // Candidate for the broken copy: a hart that never stored here and
            // already read a nonzero value of this location
            clean = 1'b1;
            for (int b = 0; b < size; b++)
              if (stored_to.exists(hart_byte(h, address, b))) clean = 1'b0;
            broken_value = value;
            if (clean && target_hart < 0 && seen_remote.exists(hart_byte(h, address, 0)) &&
                size == 8 && $urandom_range(3) == 0) begin
              broken_value   = '0;
              target_hart    = h;
              target_address = address;
              target_size    = size;
            end
            void'(broken.load(h, address, size, broken_value));
            if (clean && size == 8 && value != 0) seen_remote[hart_byte(h, address, 0)] = value;
          end
          remaining[h]--;
        end
      end

      foreach (memory[a]) begin
        g.set_final(a, 1, 64'(memory[a]));
        broken.set_final(a, 1, 64'(memory[a]));
      end

      expect_mode(g, $sformatf("random run %0d", run), NB_GRAPH_TSO, 1'b1);
      expect_mode(g, $sformatf("random run %0d", run), NB_GRAPH_RVWMO, 1'b1);
      $display("random run %0d: %0d harts, %0d ops, %0d nodes, %0d edges, %0d open reads, %0d splits, %0d steps",
               run, harts, g.history.size(), g.last_nodes, g.last_edges, g.last_open, g.last_splits, g.last_steps);
      if (target_hart >= 0) begin
        expect_mode(broken, $sformatf("broken run %0d", run), NB_GRAPH_TSO, 1'b0);
        expect_mode(broken, $sformatf("broken run %0d", run), NB_GRAPH_RVWMO, 1'b0);
        $display("broken run %0d: initial value read on hart %0d at %0h: %s", run, target_hart,
                 target_address, broken.failure);
      end
    end
  endtask

  // ==========================================================================
  // Litmus shapes
  // ==========================================================================
  // Every outcome of every shape is classified by the checker and compared
  // with the hand table. Runs of the TSO machine must all be allowed in both
  // modes, and the shape's target outcome, recorded once by hand, must be
  // flagged exactly where the table forbids it.
  task automatic litmus_shapes(int runs_per_shape);
    string shapes[6];
    shapes = '{"MP", "SB", "LB", "CoRR", "2+2W", "IRIW"};
    foreach (shapes[i])
      for (int fenced = 0; fenced < 2; fenced++) begin
        nb_tb_litmus litmus;
        bit [63:0]   loaded_list[$];
        bit [63:0]   final_list[$];
        bit [63:0]   loaded[];
        bit [63:0]   final_values[];
        bit [63:0]   target_loaded[];
        bit [63:0]   target_finals[];
        int          count;
        int unsigned expected_tso;
        int unsigned expected_rvwmo;

        litmus = new(shapes[i], fenced[0]);
        litmus.print_code();

        litmus.all_outcomes(loaded_list, final_list, count);
        for (int n = 0; n < count; n++) begin
          bit legal_rvwmo;
          bit legal_tso;
          loaded       = new[litmus.registers];
          final_values = new[litmus.locations];
          foreach (loaded[r])       loaded[r]       = loaded_list[n * litmus.registers + r];
          foreach (final_values[l]) final_values[l] = final_list[n * litmus.locations + l];
          litmus.classify(loaded, final_values, legal_rvwmo, legal_tso);
          cases += 2;
          if (litmus.outcome_of(loaded, final_values) == litmus.target_outcome) begin
            target_loaded = loaded;
            target_finals = final_values;
          end
        end

        for (int run = 0; run < runs_per_shape; run++) begin
          litmus.run_machine(1'b1, loaded, final_values);
          void'(litmus.record(loaded, final_values));
        end
        if (litmus.forbidden_runs(NB_GRAPH_TSO) != 0 || litmus.forbidden_runs(NB_GRAPH_RVWMO) != 0) begin
          errors++;
          $error("litmus %s: the TSO machine produced a forbidden outcome", litmus.name);
        end

        // One run of the target outcome, added by hand
        void'(litmus.record(target_loaded, target_finals));
        litmus.print(NB_GRAPH_TSO);
        expected_tso   = litmus.target_allowed_tso ? 0 : 1;
        expected_rvwmo = litmus.target_allowed_rvwmo ? 0 : 1;
        if (litmus.forbidden_runs(NB_GRAPH_TSO) != expected_tso ||
            litmus.forbidden_runs(NB_GRAPH_RVWMO) != expected_rvwmo) begin
          errors++;
          $error("litmus %s: target outcome %s flagged wrongly", litmus.name, litmus.target_outcome);
        end
        $display("litmus %s: %0d outcomes checked, target %s is RVWMO %s, TSO %s", litmus.name, count,
                 litmus.target_outcome, nb_tb_litmus::verdict_name(litmus.target_allowed_rvwmo),
                 nb_tb_litmus::verdict_name(litmus.target_allowed_tso));
        errors += litmus.mismatches;
      end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors = 0;
    cases  = 0;

    classic_shapes();
    atomics();
    mixed_sizes();
    write_and_restore();
    removed_ops();
    random_histories(4, 2, 60, 3, 0);
    random_histories(3, 3, 80, 4, 1);
    random_histories(1, 2, 1500, 16, 1);
    random_histories(1, 4, 600, 8, 1);
    litmus_shapes(500);

    $display("%0d verdicts, %0d wrong", cases, errors);
    if (errors != 0) $fatal(1, "tb_graph: %0d wrong verdicts", errors);
    $display("PASS tb_graph");
    $finish;
  end

endmodule
