# =============================================================================
# stop_mul_wait.S : stops while the candidate waits on a long multiply
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The multiply reads v8 and v12 and writes v4. A candidate that writes v8
# waits for its reads, and one that reads v4 waits for its results. Behind
# the leader the multiply has not started when the candidate issues.

        .text
        .globl  main
main:
        fixed_registers

        # Permutation, integer and multiply candidates
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vmul.vv v4, v8, v12", "vslideup.vi v8, v16, 1"
        reverse_indices \sew
        stop_sweep \sew, "vmul.vv v4, v8, v12", "vrgather.vv v16, v4, v12"
        stop_sweep \sew, "vmul.vv v4, v8, v12", "vadd.vv v8, v20, v12"
        stop_sweep \sew, "vmul.vv v4, v8, v12", "vmacc.vv v8, v20, v12"
        .endr

        # Integer candidate reading the product, where the multiply is slowest
        stop_sweep 32, "vmul.vv v4, v8, v12", "vadd.vv v16, v4, v12"

        # FP16 candidates
        stop_sweep 16, "vmul.vv v4, v8, v12", "vfadd.vv v8, v20, v12"
        stop_sweep 16, "vmul.vv v4, v8, v12", "vfadd.vv v16, v4, v12"

        ecall
