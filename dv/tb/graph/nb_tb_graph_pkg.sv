// ============================================================================
// nb_tb_graph_pkg.sv : package for the graph checker and litmus shapes
// ============================================================================
package nb_tb_graph_pkg;

  `include "nb_tb_graph.svh"
  `include "nb_tb_litmus.svh"

endpackage
