# =============================================================================
# stop_mask_war.S : stops while a new v0 waits on a masked load
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The masked load reads v0 until it completes, so the candidate, which
# overwrites v0, has read its sources and holds its results until then.

        .text
        .globl  main
main:
        la_data a1, source

        # All ones gave longer stops than the default series
        fixed_registers 0xffffffff, 1, 0

        # Permutation, integer and multiply candidates
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vle\sew\().v v4, (a1), v0.t", "vslideup.vi v0, v8, 1"
        reverse_indices \sew
        stop_sweep \sew, "vle\sew\().v v4, (a1), v0.t", "vrgather.vv v0, v8, v12"
        stop_sweep \sew, "vle\sew\().v v4, (a1), v0.t", "vadd.vv v0, v8, v12"
        stop_sweep \sew, "vle\sew\().v v4, (a1), v0.t", "vmul.vv v0, v8, v12"
        .endr

        # FP16 candidate
        stop_sweep 16, "vle16.v v4, (a1), v0.t", "vfadd.vv v0, v8, v12"

        # LMUL-4 groups, with a masked load of 16 EGs
        stop_sweep 8, "vle8.v v4, (a1), v0.t", "vmul.vv v0, v8, v12", 4
        stop_sweep 16, "vle16.v v4, (a1), v0.t", "vfadd.vv v0, v8, v12", 4

        ecall

        .data
        .align  4
source:
        .word   0x8c3e61f5, 0x0d972a4b, 0x7fe0c318, 0x55aa03fc
        .word   0xe4712b90, 0x3b06d85e, 0x9a1fc247, 0x26d8b00d
        .word   0x61f58c3e, 0x2a4b0d97, 0xc3187fe0, 0x03fc55aa
        .word   0x2b90e471, 0xd85e3b06, 0xc2479a1f, 0xb00d26d8
