// =============================================================================
// chv_unit_pkg.sv : types and helpers shared by the execution units
// =============================================================================

package chv_unit_pkg;

  import chv_pkg::*;

  // Write-back queue entry. An entry without a write carries the done event
  // and, in the permutation unit, the scalar result.
  typedef struct packed {
    logic                 valid;
    logic                 wr;
    logic                 done;
    logic [WIN_IDX_W-1:0] entry;
    logic [EG_ADDR_W-1:0] addr;
    logic [EG_W-1:0]      data;
    logic [EG_W-1:0]      bit_en;
    logic                 vxsat;
  } unit_out_t;

  // Low element of a word copied to every element, for elements of 8 << lg bits
  function automatic logic [EG_W-1:0] replicate(logic [EG_W-1:0] value, logic [1:0] lg);
    case (lg)
      2'd0:    return {4{value[7:0]}};
      2'd1:    return {2{value[15:0]}};
      default: return value;
    endcase
  endfunction

  // Rounding increment of a right shift under vxrm, from the kept LSB, the
  // first bit shifted out and the OR of the bits below it
  function automatic logic round_increment(vxrm_e vxrm, logic lsb, logic half, logic sticky);
    if (vxrm == VXRM_RNU) begin
      return half;
    end else if (vxrm == VXRM_RNE) begin
      return half & (sticky | lsb);
    end else if (vxrm == VXRM_RDN) begin
      return 1'b0;
    end
    return !lsb & (half | sticky);
  endfunction

endpackage
