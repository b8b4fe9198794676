// ============================================================================
// nb_tb_pkg.sv : testbench classes for the LSU top level
// ============================================================================
`include "nb_tb_defs.svh"

package nb_tb_pkg;

  int unsigned nb_tb_errors = 0;
  int unsigned nb_tb_kinds[string];

  // The message with its numbers, tags and addresses blanked out
  function automatic string nb_tb_kind(string text);
    string key;
    string word;
    bit    number;
    bit    digit;
    byte   c;
    key    = "";
    word   = "";
    number = 1'b1;
    digit  = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      c = (i < text.len()) ? text[i] : " ";
      if (c == " ") begin
        key    = {key, (digit || (number && word.len() > 1)) ? "#" : word, " "};
        word   = "";
        number = 1'b1;
        digit  = 1'b0;
      end else begin
        word = {word, string'(c)};
        if (c >= "0" && c <= "9") digit = 1'b1;
        if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || c == ":" || c == ","))
          number = 1'b0;
      end
    end
    return key;
  endfunction

  // Both arms stay strings, so that no simulator pads the shorter one
  function automatic string nb_tb_pick(bit condition, string when_true, string when_false);
    return condition ? when_true : when_false;
  endfunction

  function automatic void nb_tb_summary();
    foreach (nb_tb_kinds[kind]) $display("errors: %0d x %s", nb_tb_kinds[kind], kind);
  endfunction

  // A few of each kind are printed, so that one frequent fault does not hide the others
  function automatic void nb_tb_fail(string text);
    string kind;
    kind = nb_tb_kind(text);
    nb_tb_errors++;
    if (!nb_tb_kinds.exists(kind)) nb_tb_kinds[kind] = 0;
    nb_tb_kinds[kind]++;
    if (nb_tb_kinds[kind] <= 3) $error("%s", text);
    if (nb_tb_errors >= 5000 || nb_tb_kinds.num() >= 12) begin
      nb_tb_summary();
      $fatal(1, "stopping after %0d errors of %0d kinds", nb_tb_errors, nb_tb_kinds.num());
    end
  endfunction

  typedef class nb_tb_board;
  typedef class nb_tb_coherence;

  `include "nb_tb_graph.svh"
  `include "nb_tb_litmus.svh"
  `include "nb_tb_mem.svh"
  `include "nb_tb_prog.svh"
  `include "nb_tb_tlb.svh"
  `include "nb_tb_l1d.svh"
  `include "nb_tb_rob.svh"
  `include "nb_tb_hold.svh"
  `include "nb_tb_apb.svh"
  `include "nb_tb_env.svh"
  `include "nb_tb_coherence.svh"
  `include "nb_tb_board.svh"
  `include "nb_tb_system.svh"
  `include "directed/nb_tb_directed.svh"
  `include "nb_tb_trace.svh"
  `include "nb_tb_perf.svh"

endpackage
