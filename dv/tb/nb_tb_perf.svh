// ============================================================================
// nb_tb_perf.svh : performance targets and replay tests
// ============================================================================

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
class nb_tb_target_tests;

  static function bit owns(string test);
    return test inside {"prog", "prog_rate"};
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    case (test)
      "prog":      begin nb_tb_prog_run t = new(vif, 1'b0); return t; end
      default:     begin nb_tb_prog_run t = new(vif, 1'b1); return t; end
    endcase
  endfunction

endclass
