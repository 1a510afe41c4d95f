# =============================================================================
# ahead_order.S : stores around a load held behind a divide
# =============================================================================

#include "chv_test.h"

# Only masked-off elements lie here, so the testbench allows no request to it
#define QUIET_WORD  0xa0c0

        .text
        .globl  main
main:
        la_data a1, words
        la_data a2, bytes
        la_data a5, result
        li      a0, 16
        li      a3, QUIET_WORD - 12
        li      s0, 3

repeat:
        # Older store, then the load behind an unfinished divide, then a
        # younger store, all to the same words
        vsetvli x0, a0, e32, m4, ta, ma
        vse32.v v8, (a1)
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v1, v2, v3
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v12, (a1)
        vse32.v v16, (a1)
        vs4r.v  v12, (a5)

        # The older store waits for the divide as well
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v2, v3, v1
        vsetvli x0, a0, e32, m4, ta, ma
        vse32.v v20, (a1)
        vle32.v v24, (a1)
        vse32.v v12, (a1)
        addi    t0, a5, 64
        vs4r.v  v24, (t0)

        # Stores of parts of words around a load of whole words
        li      t1, 13
        vsetvli x0, t1, e8, m1, ta, ma
        addi    t2, a2, 1
        vse8.v  v4, (t2)
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v1, v3, v2
        vle32.v v5, (a2)
        li      t1, 6
        vsetvli x0, t1, e16, m1, ta, ma
        addi    t2, a2, 2
        vse16.v v6, (t2)
        addi    t0, a5, 128
        vs1r.v  v5, (t0)

        # Mask written behind the divide and read by the masked load, whose
        # masked-off element 3 lies on the quiet word
        vsetivli x0, 4, e32, m1, ta, ma
        vmv.v.i v0, -1
        vdivu.vv v2, v1, v3
        vmv.v.i v0, 7
        vle32.v v7, (a3), v0.t
        vadd.vi v7, v7, 1, v0.t
        addi    t0, a5, 144
        vs1r.v  v7, (t0)

        # Scalar reads of the same words
        lw      t3, 0(a1)
        lw      t4, 60(a1)
        lw      t5, 0(a2)
        lw      t6, 12(a2)

        vsetvli x0, a0, e32, m4, ta, ma
        vadd.vi v8, v8, 3
        vadd.vi v16, v16, 5
        vadd.vi v20, v20, 7
        addi    s0, s0, -1
        bnez    s0, repeat
        ecall

        .data
        .align  4
words:
        .space  64
bytes:
        .space  16
result:
        .space  160
