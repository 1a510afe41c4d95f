// =============================================================================
// chv_tb_pkg.sv : top-level testbench classes
// =============================================================================

package chv_tb_pkg;

  import chv_ref_pkg::*;

  `include "chv_tb_cfg.svh"
  `include "chv_tb_meter.svh"
  `include "chv_tb_mem.svh"
  `include "chv_tb_pmp.svh"
  `include "chv_tb_scoreboard.svh"
  `include "chv_tb_core.svh"
  `include "chv_tb_cov.svh"
  `include "chv_tb_env.svh"

endpackage
