// =============================================================================
// nas_tb_pkg.sv : testbench models, reference model and tests
// =============================================================================

package nas_tb_pkg;

  `include "nas_tb_base.svh"
  `include "nas_tb_l1.svh"
  `include "nas_tb_ref.svh"
  `include "nas_tb_rob.svh"
  `include "nas_tb_regs.svh"
  `include "nas_tb_env.svh"
  `include "nas_tb_directed.svh"
  `include "nas_tb_atomics.svh"
  `include "nas_tb_threads.svh"
  `include "nas_tb_walk.svh"
  `include "nas_tb_model_cases.svh"
  `include "nas_tb_hint.svh"
  `include "nas_tb_cover.svh"
  `include "nas_tb_sit.svh"
  `include "nas_tb_filter.svh"

endpackage
