// =============================================================================
// nas_dc_tb_pkg.sv : cache testbench models, checks and tests
// =============================================================================

package nas_dc_tb_pkg;

  `include "nas_dc_tb_base.svh"
  `include "nas_dc_tb_model.svh"
  `include "nas_dc_tb_home.svh"
  `include "nas_dc_tb_core.svh"
  `include "nas_dc_tb_env.svh"
  `include "nas_dc_tb_directed.svh"
  `include "nas_dc_tb_model_cases.svh"

endpackage
