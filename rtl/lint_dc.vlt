`verilator_config
// =============================================================================
// lint_dc.vlt : Verilator lint waivers of the data cache
// =============================================================================
//
// One waiver a line, narrowed by -file and -match to the construct it covers,
// with its reason in a comment on the same line.

// -----------------------------------------------------------------------------
// Names of the shared include file
// -----------------------------------------------------------------------------
// Every cache module includes nas_dc_params.vh and uses only some of its names.
// A module's own localparams do not start with DC_, so they still warn.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DC_*'"  // shared include name

// -----------------------------------------------------------------------------
// Observation nets
// -----------------------------------------------------------------------------
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_dc.v" -match "Signal is not used: 'dc_ld_cause'"   // observation net, read by the testbench through a hierarchical reference
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_dc.v" -match "Signal is not used: 'dc_dr_cause'"   // observation net, read by the testbench through a hierarchical reference
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_dc.v" -match "Signal is not used: 'dc_mshr_busy'"  // observation net, read by the testbench through a hierarchical reference
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_dc.v" -match "Signal is not used: 'dc_wq_busy'"    // observation net, read by the testbench through a hierarchical reference

// -----------------------------------------------------------------------------
// Bound checkers
// -----------------------------------------------------------------------------
lint_off -rule SYNCASYNCNET -file "*rtl/nas_rst_sync.v" -match "*u_rst_sync.stage2_q*"  // the bound checkers read the reset only in disable iff, which lint counts as a synchronous use

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
lint_off -rule UNDRIVEN -file "*dv/dc/nas_dc_if.sv"        // the testbench classes drive these signals through a virtual interface, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/dc/nas_dc_if.sv"    // the testbench classes read these signals through a virtual interface, which lint does not follow
lint_off -rule UNDRIVEN -file "*dv/dc/nas_dc_tb_*.svh"     // class members are written through object handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/dc/nas_dc_tb_*.svh" // class members are read through object handles, which lint does not follow
lint_off -rule DECLFILENAME -file "*dv/dc/nas_dc_tb_*.svh" // each testbench include file holds several small classes of one model, named by their role rather than by the file
