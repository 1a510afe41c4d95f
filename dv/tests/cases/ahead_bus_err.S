# =============================================================================
# ahead_bus_err.S : error responses on loads held behind a divide
# =============================================================================

#include "chv_test.h"

# The testbench answers 0xa100-0xa10f with error responses
#define AREA  0xa000

        .text
        .globl  main
main:
        # Pattern around the error words
        li      t0, AREA + 0xc0
        li      t1, AREA + 0x140
        li      t2, 0x5eed1e55
fill:
        sw      t2, 0(t0)
        add     t2, t2, t2
        addi    t2, t2, 0x2b
        addi    t0, t0, 4
        bltu    t0, t1, fill

        li      a2, AREA + 0xf0
        li      a3, AREA + 0xfe
        la_data a4, mask
        la_data a5, result
        li      a0, 16
        li      a1, 13
        vsetvli x0, a0, e32, m4, ta, ma
        vlm.v   v0, (a4)

        # Four error words under a load that writes once the divide is done
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v1, v2, v3
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v4, (a2)

        # Three of them under a byte load from an odd base
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v2, v3, v1
        vsetvli x0, a1, e8, m1, ta, ma
        vle8.v  v8, (a3)

        # None under a masked load whose elements on them are masked off
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v3, v1, v2
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v12, (a2), v0.t

        vs4r.v  v4, (a5)
        addi    t0, a5, 64
        vs1r.v  v8, (t0)
        addi    t0, a5, 80
        vs4r.v  v12, (t0)
        ecall

        .data
        .align  4
mask:
        .word   0x0000f00f
result:
        .space  144
