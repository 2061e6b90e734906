// =============================================================================
// lint_slang.f : slang lint waivers, each with its reason
// =============================================================================
//
// One -Wno option a line, with its reason in a comment on the same line.
