`verilator_config
// =============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
//
// One waiver a line, narrowed by -file and -lines to the construct it covers,
// with its reason in a comment on the same line.
