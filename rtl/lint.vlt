`verilator_config
// =============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
//
// One waiver a line, narrowed by -file and -lines to the construct it covers,
// with its reason in a comment on the same line.

// -----------------------------------------------------------------------------
// Names of the shared include files
// -----------------------------------------------------------------------------
// Every module includes nas_params.vh and nas_defs.vh and uses only some of
// their names. Lint files these warnings under the including module, so each
// name is waived by itself and an unused localparam of a module still warns.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'KIND_*'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SIZE_*'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'CAUSE_*'"                    // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LD_*'"                       // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DRAIN_STORE'"                // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DRAIN_SC'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DRAIN_UNLOCK'"               // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DRAIN_KIND_W'"               // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DR_*'"                       // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'AMO_*'"                      // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'FENCE_*'"                    // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'REG_*'"                      // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'RES_*'"                      // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'ROOM_*'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'NAS_THREADS'"                // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'TID_W'"                      // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LQ_ENTRIES'"                 // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LQ_IDX_W'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LQ_MIN'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LQ_POOL'"                    // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LQ_CNT_W'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SQ_ENTRIES'"                 // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SQ_IDX_W'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SQ_MIN'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SQ_POOL'"                    // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SQ_CNT_W'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'CONTEND_*'"                  // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'TAG_IDX_W'"                  // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'TAG_W'"                      // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'TAG_SPAN'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'VEC_W'"                      // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DIST_W'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PRED_*'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PC_W'"                       // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'VA_W'"                       // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'IMM_W'"                      // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PA_W'"                       // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'WORD_OFS_W'"                 // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'WORD_ADDR_W'"                // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LINE_*'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DATA_W'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MASK_W'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MSHR_W'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'ROB_TAG_W'"                  // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DISP_SLOTS'"                 // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'L1_STATUS_W'"                // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'EPOCH_CNT_W'"                // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SEARCH_AHEAD'"               // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PSEARCH_DONE_LAT'"           // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'FILTER_*'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'REPLAY_*'"                   // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HOLD_*'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'EXEC_*'"                     // shared include name
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SIT_*'"                      // shared include name

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
lint_off -rule UNDRIVEN -file "*dv/nas_lsu_if.sv"  // the testbench classes drive these signals through a virtual interface, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/nas_lsu_if.sv"  // the testbench classes read these signals through a virtual interface, which lint does not follow
lint_off -rule UNDRIVEN -file "*dv/nas_tb_*.svh"  // class members are written through object handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/nas_tb_*.svh"  // class members are read through object handles, which lint does not follow
lint_off -rule SYNCASYNCNET -file "*rtl/nas_rst_sync.v" -match "*u_rst_sync.stage2_q*"  // the bound checkers read the reset only in disable iff, which lint counts as a synchronous use

// -----------------------------------------------------------------------------
// Names read only by checkers
// -----------------------------------------------------------------------------
lint_off -rule UNUSEDPARAM -file "*rtl/nas_ldpipe.v" -match "Parameter is not used: 'PIPE_ID'"     // read only by the bound checker, which checks the grant parity of its pipe
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_amo.v" -match "Signal is not used: 'exec_active'"      // read only by the bound checker, which checks that no flush removes a started SC or AMO
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_sq.v" -match "Signal is not used: 'drain_skip'"        // read only by the bound checker, which keeps the drain order across the turn of a performed SC or AMO
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_sq.v" -match "Signal is not used: 'sit_*'"            // the store index table's ways and update, read only by the bound checker of the table invariant
lint_off -rule UNUSEDSIGNAL -file "*rtl/nas_lsu.v" -match "Signal is not used: 'ldp_hint_event'"  // observation net, read by the testbench through a hierarchical reference
lint_off -rule DECLFILENAME -file "*dv/nas_tb_*.svh"  // each testbench include file holds several small classes of one model, named by their role rather than by the file
