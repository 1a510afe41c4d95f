# =============================================================================
# stop_load_v0.S : stops while a load into v0 waits on a masked access
# =============================================================================

#include "chv_test.h"
#include "stop_sweep.inc"

# The masked store, load or multiply reads v0 until it completes, so the
# candidate, a load that overwrites v0, holds its data until then.

        .text
        .globl  main
main:
        la_data a1, source
        la_data a2, scratch
        fixed_registers

        # Unit-stride and indexed loads behind a masked store
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vse\sew\().v v4, (a2), v0.t", "vle\sew\().v v0, (a1)"
        .endr
        reverse_offsets 8, 0
        stop_sweep 8, "vse8.v v4, (a2), v0.t", "vluxei8.v v0, (a1), v20"
        reverse_offsets 16, 1
        stop_sweep 16, "vse16.v v4, (a2), v0.t", "vluxei16.v v0, (a1), v20"
        reverse_offsets 32, 2
        stop_sweep 32, "vse32.v v4, (a2), v0.t", "vluxei32.v v0, (a1), v20"

        # Unit-stride and indexed loads behind a masked load
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vle\sew\().v v4, (a1), v0.t", "vle\sew\().v v0, (a1)"
        .endr
        reverse_offsets 8, 0
        stop_sweep 8, "vle8.v v4, (a1), v0.t", "vloxei8.v v0, (a1), v20"
        reverse_offsets 16, 1
        stop_sweep 16, "vle16.v v4, (a1), v0.t", "vloxei16.v v0, (a1), v20"
        reverse_offsets 32, 2
        stop_sweep 32, "vle32.v v4, (a1), v0.t", "vloxei32.v v0, (a1), v20"

        # Unit-stride loads behind a masked multiply in another unit
        .irp    sew, 8, 16, 32
        stop_sweep \sew, "vmul.vv v4, v8, v12, v0.t", "vle\sew\().v v0, (a1)"
        .endr

        ecall

        .data
        .align  4
source:
        .word   0x8c3e61f5, 0x0d972a4b, 0x7fe0c318, 0x55aa03fc
        .word   0xe4712b90, 0x3b06d85e, 0x9a1fc247, 0x26d8b00d
scratch:
        .space  32
