# =============================================================================
# stop_load_raw.S : stops while the candidate reads a committed load
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The candidate reads the destination of the load, so it waits for the data
# that the load writes. The last sweeps read a mask that a mask load writes.

        .text
        .globl  main
main:
        la_data a1, source
        fixed_registers

        # Permutation, integer and multiply candidates
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vle\sew\().v v4, (a1)", "vslidedown.vi v16, v4, 1"
        reverse_indices \sew
        stop_sweep \sew, "vle\sew\().v v4, (a1)", "vrgather.vv v16, v4, v12"
        stop_sweep \sew, "vle\sew\().v v4, (a1)", "vadd.vv v16, v4, v12"
        stop_sweep \sew, "vle\sew\().v v4, (a1)", "vmul.vv v16, v4, v12"
        .endr

        # FP16 candidate
        stop_sweep 16, "vle16.v v4, (a1)", "vfmul.vv v16, v4, v12"

        # Masked candidates behind a mask load
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vlm.v v0, (a1)", "vadd.vv v16, v8, v12, v0.t"
        .endr

        ecall

        .data
        .align  4
source:
        .word   0x8c3e61f5, 0x0d972a4b, 0x7fe0c318, 0x55aa03fc
        .word   0xe4712b90, 0x3b06d85e, 0x9a1fc247, 0x26d8b00d
