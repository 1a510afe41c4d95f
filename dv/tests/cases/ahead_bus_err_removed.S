# =============================================================================
# ahead_bus_err_removed.S : error words under loads removed by a trap or stop
# =============================================================================

#include "chv_test.h"

# The testbench answers 0xa100-0xa10f with error responses. The loads start at
# 0xa0fc, so that a load that reads ahead has two error words among its first
# three.
#define AREA  0xa000

        .text
        .globl  main
main:
        TRAP_SKIP_ON

        # Pattern around the error words
        li      t0, AREA + 0x80
        li      t1, AREA + 0x140
        li      t2, 0x0ddba11d
fill:
        sw      t2, 0(t0)
        add     t2, t2, t2
        addi    t2, t2, 0x47
        addi    t0, t0, 4
        bltu    t0, t1, fill

        li      a2, AREA + 0xfc
        li      a4, AREA + 0x82
        la_data a5, result
        li      a0, 16

        # A load over the error words behind an older misaligned load, removed
        # by its trap and run once more after the handler
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v2, v3, v1
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v8, (a4)
        vle32.v v12, (a2)

        # The same load behind a divide that a stop halts, removed by the stop
        # and run once more after the restart. The scalar add keeps the stop
        # hint from being fetched before the trap above.
        addi    s0, s0, 1
        vsetivli x0, 4, e32, m1, ta, ma
        TB_STOP(40)
        vdivu.vv v3, v1, v2
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v16, (a2)

        vs4r.v  v12, (a5)
        addi    t0, a5, 64
        vs4r.v  v16, (t0)
        ecall

        .data
        .align  4
result:
        .space  128
