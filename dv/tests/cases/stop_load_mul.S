# =============================================================================
# stop_load_mul.S : stops while a load waits on a long multiply
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The multiply reads v8 and v12, and the candidate, a load into v8, holds its
# data until the multiply has read v8. Behind the leader the multiply has not
# started when the load issues.

        .text
        .globl  main
main:
        la_data a1, source
        fixed_registers

        # Unit-stride loads
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vmul.vv v4, v8, v12", "vle\sew\().v v8, (a1)"
        .endr

        # Unordered and ordered indexed loads
        reverse_offsets 8, 0
        stop_sweep 8, "vmul.vv v4, v8, v12", "vluxei8.v v8, (a1), v20"
        stop_sweep 8, "vmul.vv v4, v8, v12", "vloxei8.v v8, (a1), v20"
        reverse_offsets 16, 1
        stop_sweep 16, "vmul.vv v4, v8, v12", "vluxei16.v v8, (a1), v20"
        stop_sweep 16, "vmul.vv v4, v8, v12", "vloxei16.v v8, (a1), v20"
        reverse_offsets 32, 2
        stop_sweep 32, "vmul.vv v4, v8, v12", "vluxei32.v v8, (a1), v20"
        stop_sweep 32, "vmul.vv v4, v8, v12", "vloxei32.v v8, (a1), v20"

        ecall

        .data
        .align  4
source:
        .word   0x8c3e61f5, 0x0d972a4b, 0x7fe0c318, 0x55aa03fc
        .word   0xe4712b90, 0x3b06d85e, 0x9a1fc247, 0x26d8b00d
