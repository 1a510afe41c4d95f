// =============================================================================
// chv_lsu_pkg.sv : load-store token types
// =============================================================================

package chv_lsu_pkg;
  import chv_pkg::*;

  localparam int unsigned LSU_WORD_W = ADDR_W - 2;
  localparam int unsigned CHECK_DEPTH = 4;
  localparam int unsigned CHECK_COUNT_W = $clog2(CHECK_DEPTH + 1);

  // Element checks of a word access after its range check
  typedef enum logic [1:0] {
    CHECK_CLEAN,
    CHECK_ELEMENT,
    CHECK_MISALIGN
  } check_mode_e;

  typedef enum logic [1:0] {
    TOKEN_WORD,
    TOKEN_END,
    TOKEN_TRAP,
    TOKEN_HALT
  } token_kind_e;

  // One token per word step or element, in order, plus one closing token for
  // accesses that end without a last word. first_elem is the lowest element
  // of the EG that a word step writes, or the element of an element step.
  typedef struct packed {
    token_kind_e           kind;
    logic [WIN_IDX_W-1:0]  entry;
    logic                  store;
    logic                  requested;
    logic                  first;
    logic                  last;
    logic                  elem;
    logic [1:0]            eew;
    logic [1:0]            eg_lane;
    logic [1:0]            mem_lane;
    logic [1:0]            rot;
    logic [3:0]            be;
    logic [EG_ADDR_W-1:0]  eg_addr;
    logic [LSU_WORD_W-1:0] word_addr;
    logic [VSTART_W-1:0]   first_elem;
  } step_token_t;

  // Fields of a strided or indexed access that its element addresses need
  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    logic                 store;
    logic                 indexed;
    logic                 masked;
    logic [1:0]           eew;
    logic [1:0]           index_eew;
    logic [4:0]           vs2;
    logic [XLEN-1:0]      base;
    logic [XLEN-1:0]      stride;
    logic [ADDR_W-1:0]    first_addr;
    logic [VSTART_W-1:0]  vstart;
    logic [VL_W-1:0]      vl;
    logic                 check_each;
  } elem_access_t;

  // Element of a strided or indexed access, with its check answered
  typedef struct packed {
    logic              active;
    logic              misaligned;
    logic              allowed;
    logic [ADDR_W-1:0] addr;
  } elem_check_t;

endpackage
