// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// The fill's line address is not needed: fills wake loads and count the fill
// epoch by MSHR id, and the line is kept on the port for the L1D's own model.
lint_off -rule UNUSEDSIGNAL -file "*/nb_lsu.v" -match "*s_l1ev_fill_line*"
