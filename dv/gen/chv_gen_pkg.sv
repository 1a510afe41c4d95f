// =============================================================================
// chv_gen_pkg.sv : random program generator and commit log
// =============================================================================

package chv_gen_pkg;

  import chv_ref_pkg::*;

  // ===========================================================================
  // Memory map of a test program
  // ===========================================================================

  localparam int unsigned GEN_CODE_BASE  = 32'h0000_0000;
  localparam int unsigned GEN_CODE_LIMIT = 32'h0000_7000;
  localparam int unsigned GEN_DATA_BASE  = 32'h0000_8000;
  localparam int unsigned GEN_INIT_BASE  = 32'h0000_E000;
  localparam int unsigned GEN_INIT_LIMIT = 32'h0000_E200;
  localparam int unsigned GEN_DATA_LIMIT = 32'h0000_F000;
  localparam int unsigned GEN_MASK_LINE  = 32'h0000_DFF0;

  // ===========================================================================
  // Scalar registers with a fixed use
  // ===========================================================================

  localparam int unsigned REG_TRAP = 31;
  localparam int unsigned REG_ADDR = 30;
  localparam int unsigned REG_TEMP = 29;
  localparam int unsigned REG_LAST = 28;

  `include "chv_rand_prog.svh"
  `include "chv_commit_log.svh"

endpackage
